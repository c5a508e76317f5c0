// fv_rc_if: signals of fv_rc (doc/interfaces.rst: rate control, frame-parameter table lookup,
// CAVLC row staging for vlc_rc_sz; doc/sched_regs.rst: the rate-control register outputs) for
// the rate-control testbench classes.
interface fv_rc_if (
  input logic clk,
  input logic rst_n
);
  import fv_rc_ut_defs_pkg::*;
  // Frame-parameter table
  logic [FV_TAG_N*FV_FTB_W-1:0] ftab;
  // Rate-control registers, channel n at [n * W +: W]
  logic [     CFG_NUM_CH*2-1:0] rcm;
  logic [     CFG_NUM_CH*6-1:0] qp_i;
  logic [     CFG_NUM_CH*6-1:0] qp_p;
  logic [     CFG_NUM_CH*6-1:0] qp_b;
  logic [     CFG_NUM_CH*6-1:0] qp_min;
  logic [     CFG_NUM_CH*6-1:0] qp_max;
  logic [     CFG_NUM_CH*4-1:0] dqp_row;
  logic [    CFG_NUM_CH*24-1:0] tgt_i;
  logic [    CFG_NUM_CH*24-1:0] tgt_p;
  logic [    CFG_NUM_CH*24-1:0] tgt_b;
  logic [    CFG_NUM_CH*24-1:0] gain;
  // Row QP requests and responses
  logic                         rq_valid;
  logic                         rq_ready;
  logic [         FV_RCQ_W-1:0] rq_data;
  logic                         qp_valid;
  logic                         qp_ready;
  logic [          FV_QP_W-1:0] qp_data;
  // Coded sizes
  logic                         sz_valid;
  logic [         FV_RCS_W-1:0] sz_data;
endinterface
