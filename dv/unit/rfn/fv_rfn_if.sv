// fv_rfn_if: signals of fv_rfn (doc/interfaces.rst: coarse search to refinement, source queue
// outputs, belt block reads, refinement to fractional with the region buffer of doc/fme.rst)
// for the refinement testbench classes.
interface fv_rfn_if (
  input logic clk,
  input logic rst_n
);
  import fv_rfn_ut_defs_pkg::*;
  // Coarse search to refinement
  logic                     rec_valid;
  logic                     rec_ready;
  logic [     FV_IRC_W-1:0] rec_data;
  // Source queue read port and release
  logic                     src_rd_en;
  logic [FV_SRC_SLOT_W-1:0] src_rd_slot;
  logic [   FV_SRCW_AW-1:0] src_rd_addr;
  logic [     FV_BUF_W-1:0] src_rd_data;
  logic                     src_rel_valid;
  logic [FV_SRC_SLOT_W-1:0] src_rel_slot;
  // Belt block reads
  logic                     brd_valid;
  logic                     brd_ready;
  logic [     FV_BRQ_W-1:0] brd_data;
  logic                     brd_rvalid;
  logic [     FV_BRD_W-1:0] brd_rdata;
  // Handoff to fme: source buffer, region buffer, result RAM, header, release
  logic                     wr_en;
  logic                     wr_half;
  logic [    FV_RFB_AW-1:0] wr_addr;
  logic [     FV_BUF_W-1:0] wr_data;
  logic                     bw_en;
  logic                     bw_half;
  logic [    FV_RFG_AW-1:0] bw_addr;
  logic [     FV_BRD_W-1:0] bw_data;
  logic                     rw_en;
  logic                     rw_half;
  logic [    FV_RFR_AW-1:0] rw_addr;
  logic [     FV_RFR_W-1:0] rw_data;
  logic                     hdr_valid;
  logic                     hdr_ready;
  logic [     FV_RFH_W-1:0] hdr_data;
  logic                     rel;
endinterface
