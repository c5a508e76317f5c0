// fv_tq_mb_if: signals of fv_tq_mb (doc/interfaces.rst: mode decision to reconstruction,
// reconstruction to CAVLC and to deblocking, the neighbor interface, the frame-parameter
// table and the coding-final scoreboard) for the MB testbench classes.
interface fv_tq_mb_if (
  input logic clk,
  input logic rst_n
);
  import fv_tq_mb_defs_pkg::*;
  // md to tq
  logic                             md_wr_en;
  logic                             md_wr_half;
  logic [            FV_MDB_AW-1:0] md_wr_addr;
  logic [             FV_BUF_W-1:0] md_wr_data;
  logic                             md_hdr_valid;
  logic                             md_hdr_ready;
  logic [             FV_MDR_W-1:0] md_hdr_data;
  logic                             md_rel;
  // mc to tq
  logic                             mc_wr_en;
  logic                             mc_wr_half;
  logic [           FV_SRCW_AW-1:0] mc_wr_addr;
  logic [             FV_BUF_W-1:0] mc_wr_data;
  logic                             mc_hdr_valid;
  logic                             mc_hdr_ready;
  logic [             FV_MBH_W-1:0] mc_hdr_data;
  logic                             mc_rel;
  // Frame-parameter table and coding-final scoreboard
  logic [    FV_TAG_N*FV_FTB_W-1:0] ftab;
  logic [             FV_TAG_N-1:0] ftab_vld;
  logic [FV_TAG_N*(FV_POS_W+1)-1:0] cf_nxt;
  // nbr
  logic                             nq_valid;
  logic                             nq_ready;
  logic [             FV_MBH_W-1:0] nq_data;
  logic                             nr_valid;
  logic                             nr_ready;
  logic [             FV_NNR_W-1:0] nr_data;
  logic                             wc_valid;
  logic                             wc_ready;
  logic [             FV_NWC_W-1:0] wc_data;
  // tq to vlc
  logic                             vlc_wr_en;
  logic                             vlc_wr_half;
  logic [            FV_TVB_AW-1:0] vlc_wr_addr;
  logic [             FV_BUF_W-1:0] vlc_wr_data;
  logic                             vlc_hdr_valid;
  logic                             vlc_hdr_ready;
  logic [             FV_TVH_W-1:0] vlc_hdr_data;
  logic                             vlc_rel;
  // tq to dbf
  logic                             dbf_wr_en;
  logic                             dbf_wr_half;
  logic [            FV_TDB_AW-1:0] dbf_wr_addr;
  logic [             FV_BUF_W-1:0] dbf_wr_data;
  logic                             dbf_hdr_valid;
  logic                             dbf_hdr_ready;
  logic [             FV_TDH_W-1:0] dbf_hdr_data;
  logic                             dbf_rel;
endinterface
