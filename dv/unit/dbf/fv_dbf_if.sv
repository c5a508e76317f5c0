// fv_dbf_if: signals of fv_dbf, the deblocking filter (doc/interfaces.rst: reconstruction to
// deblocking; deblocking to the memory port; memory-port client interface), multi-camera
// configuration, for the deblocking testbench classes.
interface fv_dbf_if (
  input logic clk,
  input logic rst_n
);
  import fv_dbf_defs_pkg::*;
  // tq to dbf handoff
  logic                         wr_en;
  logic                         wr_half;
  logic [        FV_TDB_AW-1:0] wr_addr;
  logic [         FV_BUF_W-1:0] wr_data;
  logic                         hdr_valid;
  logic                         hdr_ready;
  logic [         FV_TDH_W-1:0] hdr_data;
  logic                         rel;
  // Frame-parameter table
  logic [FV_TAG_N*FV_FTB_W-1:0] ftab;
  logic [         FV_TAG_N-1:0] ftab_vld;
  // Client RECW (write)
  logic                         recw_aw_valid;
  logic                         recw_aw_ready;
  logic [         FV_MRQ_W-1:0] recw_aw_data;
  logic                         recw_w_valid;
  logic                         recw_w_ready;
  logic [    FV_MEM_DATA_W-1:0] recw_w_data;
  logic [    FV_MEM_STRB_W-1:0] recw_w_strb;
  logic                         recw_w_last;
  logic                         recw_b_valid;
  logic [        FV_MRSP_W-1:0] recw_b_resp;
  // Client DBSV (read and write)
  logic                         dbsv_ar_valid;
  logic                         dbsv_ar_ready;
  logic [         FV_MRQ_W-1:0] dbsv_ar_data;
  logic                         dbsv_r_valid;
  logic                         dbsv_r_ready;
  logic [    FV_MEM_DATA_W-1:0] dbsv_r_data;
  logic                         dbsv_r_last;
  logic [        FV_MRSP_W-1:0] dbsv_r_resp;
  logic                         dbsv_aw_valid;
  logic                         dbsv_aw_ready;
  logic [         FV_MRQ_W-1:0] dbsv_aw_data;
  logic                         dbsv_w_valid;
  logic                         dbsv_w_ready;
  logic [    FV_MEM_DATA_W-1:0] dbsv_w_data;
  logic [    FV_MEM_STRB_W-1:0] dbsv_w_strb;
  logic                         dbsv_w_last;
  logic                         dbsv_b_valid;
  logic [        FV_MRSP_W-1:0] dbsv_b_resp;
  // Run done
  logic                         done_valid;
  logic [         FV_TAG_W-1:0] done_tag;
endinterface
