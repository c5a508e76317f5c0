// fv_mem_ut_sch_if: the memory port's scheduler-side signals in the core domain: sch_abort,
// the tags in use (sch_tag_vld), the soft-reset drain (sch_drain), the channel register copies
// (CH_QOS, CH_REG_RATE, CH_REG_DEPTH and its write pulse), the bus-error report stream
// mem_sch_err_* with its merged-event count, and the memory port's idle.
// The testbench's scheduler model drives the inputs after a rising edge and samples at the edge.
interface fv_mem_ut_sch_if (
  input logic clk,
  input logic rst_n
);
  import fv_mem_ut_params_pkg::*;
  logic [     FV_TAG_N-1:0] sch_abort;
  logic [     FV_TAG_N-1:0] sch_tag_vld;
  logic                     sch_drain;
  logic [ CFG_NUM_CH*4-1:0] sch_reg_qos;
  logic [CFG_NUM_CH*16-1:0] sch_reg_rate;
  logic [CFG_NUM_CH*24-1:0] sch_reg_depth;
  logic [   CFG_NUM_CH-1:0] sch_reg_depth_wr;
  logic                     err_valid;
  logic                     err_ready;
  logic [    FV_MERR_W-1:0] err_data;
  logic [              7:0] err_merged;
  logic                     mem_idle;
endinterface
