// fv_ime_if: signals of fv_ime (doc/interfaces.rst: frame-parameter table lookup, source queue
// outputs, neighbor scoreboard and predictor query, lease interface, coarse-search subsampled
// reads, coarse search to refinement) for the coarse-search testbench classes.
interface fv_ime_if (
  input logic clk,
  input logic rst_n
);
  import fv_ime_ut_defs_pkg::*;
  // Frame-parameter table
  logic [    FV_TAG_N*FV_FTB_W-1:0] ftab;
  logic [             FV_TAG_N-1:0] ftab_vld;
  // Source queue: subsampled current MB
  logic                             mb_valid;
  logic                             mb_ready;
  logic [           FV_SUBMB_W-1:0] mb_data;
  // Neighbor scoreboard, predictor query and response
  logic [FV_TAG_N*(FV_POS_W+1)-1:0] sb_me_nxt;
  logic                             pq_valid;
  logic                             pq_ready;
  logic [             FV_MBH_W-1:0] pq_data;
  logic                             pr_valid;
  logic                             pr_ready;
  logic [             FV_NPR_W-1:0] pr_data;
  // Lease acquire
  logic                             lease_valid;
  logic                             lease_ready;
  logic [             FV_LSQ_W-1:0] lease_data;
  // Subsampled store read port
  logic                             srd_valid;
  logic                             srd_ready;
  logic [             FV_SRQ_W-1:0] srd_data;
  logic                             srd_rvalid;
  logic [             FV_SRD_W-1:0] srd_rdata;
  // Coarse search to refinement
  logic                             rec_valid;
  logic                             rec_ready;
  logic [             FV_IRC_W-1:0] rec_data;
endinterface
