// fv_mem_ut_rd_if: one read port of the memory port (doc/interfaces.rst, memory-port client
// interface): the request stream <c>_mem_ar_* from the client and the data beats mem_<c>_r_*
// back. The testbench's read driver is the client; it drives with nonblocking assignments
// after a rising core-clock edge and samples at the edge.
interface fv_mem_ut_rd_if (
  input logic clk,
  input logic rst_n
);
  import fv_mem_ut_params_pkg::*;
  logic                     ar_valid;
  logic                     ar_ready;
  logic [     FV_MRQ_W-1:0] ar_data;
  logic                     r_valid;
  logic                     r_ready;
  logic [FV_MEM_DATA_W-1:0] r_data;
  logic                     r_last;
  logic [    FV_MRSP_W-1:0] r_resp;
endinterface
