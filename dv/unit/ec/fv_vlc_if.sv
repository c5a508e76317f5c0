// fv_vlc_if: signals of fv_vlc, the CAVLC coder (doc/interfaces.rst: reconstruction to CAVLC;
// CAVLC, row staging and the NAL packer; memory-port client interface), multi-camera
// configuration, for the coder testbench classes.
interface fv_vlc_if (
  input logic clk,
  input logic rst_n
);
  import fv_tq_mb_defs_pkg::*;
  // tq to vlc handoff
  logic                         wr_en;
  logic                         wr_half;
  logic [        FV_TVB_AW-1:0] wr_addr;
  logic [         FV_BUF_W-1:0] wr_data;
  logic                         hdr_valid;
  logic                         hdr_ready;
  logic [         FV_TVH_W-1:0] hdr_data;
  logic                         rel;
  // Frame-parameter table
  logic [FV_TAG_N*FV_FTB_W-1:0] ftab;
  logic [         FV_TAG_N-1:0] ftab_vld;
  // Memory-port client STGW
  logic                         aw_valid;
  logic                         aw_ready;
  logic [         FV_MRQ_W-1:0] aw_data;
  logic                         w_valid;
  logic                         w_ready;
  logic [    FV_MEM_DATA_W-1:0] w_data;
  logic [    FV_MEM_STRB_W-1:0] w_strb;
  logic                         w_last;
  logic                         b_valid;
  logic [        FV_MRSP_W-1:0] b_resp;
  // Row records, MB sizes, overflow events
  logic                         row_valid;
  logic                         row_ready;
  logic [        FV_ROWR_W-1:0] row_data;
  logic                         sz_valid;
  logic [         FV_RCS_W-1:0] sz_data;
  logic                         ovf_valid;
  logic [         FV_TAG_W-1:0] ovf_tag;
endinterface
