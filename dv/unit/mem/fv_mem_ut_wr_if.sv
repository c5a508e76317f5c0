// fv_mem_ut_wr_if: one write port of the memory port (doc/interfaces.rst, memory-port client
// interface): the request stream <c>_mem_aw_*, the data beats <c>_mem_w_* and the response
// event mem_<c>_b_*. The testbench's write driver is the client; it drives with nonblocking
// assignments after a rising core-clock edge and samples at the edge.
interface fv_mem_ut_wr_if (
  input logic clk,
  input logic rst_n
);
  import fv_mem_ut_params_pkg::*;
  logic                     aw_valid;
  logic                     aw_ready;
  logic [     FV_MRQ_W-1:0] aw_data;
  logic                     w_valid;
  logic                     w_ready;
  logic [FV_MEM_DATA_W-1:0] w_data;
  logic [FV_MEM_STRB_W-1:0] w_strb;
  logic                     w_last;
  logic                     b_valid;
  logic [    FV_MRSP_W-1:0] b_resp;
endinterface
