// fv_fme_if: signals of fv_fme (doc/interfaces.rst: frame-parameter table, refinement to
// fractional, fractional to mode decision, stage handoff; doc/fme.rst, fractional interfaces)
// for the fractional-search testbench classes.
interface fv_fme_if (
  input logic clk,
  input logic rst_n
);
  import fv_fme_ut_defs_pkg::*;
  // Reset request of the tests, driving rst_n in the test bench module
  logic                         rst_req_n;
  // Frame-parameter table
  logic [FV_TAG_N*FV_FTB_W-1:0] ftab;
  logic [         FV_TAG_N-1:0] ftab_vld;
  // Refinement to fractional: region buffer, source buffer, result RAM, header, release
  logic                         bw_en;
  logic                         bw_half;
  logic [        FV_RFG_AW-1:0] bw_addr;
  logic [         FV_BRD_W-1:0] bw_data;
  logic                         wr_en;
  logic                         wr_half;
  logic [        FV_RFB_AW-1:0] wr_addr;
  logic [         FV_BUF_W-1:0] wr_data;
  logic                         rw_en;
  logic                         rw_half;
  logic [        FV_RFR_AW-1:0] rw_addr;
  logic [         FV_RFR_W-1:0] rw_data;
  logic                         hdr_valid;
  logic                         hdr_ready;
  logic [         FV_RFH_W-1:0] hdr_data;
  logic                         rel;
  // Fractional to mode decision: source buffer, result RAM, header, release
  logic                         md_wr_en;
  logic                         md_wr_half;
  logic [        FV_FMB_AW-1:0] md_wr_addr;
  logic [         FV_BUF_W-1:0] md_wr_data;
  logic                         md_rw_en;
  logic                         md_rw_half;
  logic [        FV_FMR_AW-1:0] md_rw_addr;
  logic [         FV_FMR_W-1:0] md_rw_data;
  logic                         md_hdr_valid;
  logic                         md_hdr_ready;
  logic [         FV_FMH_W-1:0] md_hdr_data;
  logic                         md_rel;
endinterface
