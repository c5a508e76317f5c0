// fv_fifo_async_chk: bound checker of fv_fifo_async, with properties on each side's clock.
// Write side: producer rule, no overflow, Gray pointer changes one bit per write-clock cycle
// (the synchronized copy may skip codes when the source clock is faster), level range.
// Read side: output held until ready, no underflow, Gray pointer, level range.
// The occupancy wr_bin_q - rd_bin_q combines both domains; sampled at either clock it must lie
// in 0..DEPTH (it is checked in simulation only, where the pointers have no metastability).
module fv_fifo_async_chk #(
  parameter int WIDTH       = 8,
  parameter int DEPTH       = 8,
  parameter int SYNC_STAGES = 2,
  parameter int LEVEL_W     = 4,
  parameter int PW          = 4
) (
  input logic               wr_clk,
  input logic               wr_rst_n,
  input logic               wr_valid,
  input logic               wr_ready,
  input logic [  WIDTH-1:0] wr_data,
  input logic [LEVEL_W-1:0] wr_level,
  input logic [     PW-1:0] wr_bin_q,
  input logic [     PW-1:0] wr_gray_q,
  input logic [     PW-1:0] rd_wr_gray_s2,
  input logic               rd_clk,
  input logic               rd_rst_n,
  input logic               rd_valid,
  input logic               rd_ready,
  input logic [  WIDTH-1:0] rd_data,
  input logic [LEVEL_W-1:0] rd_level,
  input logic [     PW-1:0] rd_bin_q,
  input logic [     PW-1:0] rd_gray_q,
  input logic [     PW-1:0] wr_rd_gray_s2
);

  wire [PW-1:0] occupancy = wr_bin_q - rd_bin_q;
  wire          both_out_of_reset = wr_rst_n && rd_rst_n;

  // ---------------------------------------------------------------- write side
  a_wr_known :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n) !$isunknown(
    {wr_valid, wr_ready, wr_level}
  ));
  a_wr_hold :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n)
    wr_valid && !wr_ready |=> wr_valid && $stable(
    wr_data
  ));
  a_wr_no_overflow :
  assert property (@(posedge wr_clk) disable iff (!both_out_of_reset)
    wr_valid && wr_ready |-> int'(occupancy) < DEPTH);
  a_wr_occupancy :
  assert property (@(posedge wr_clk) disable iff (!both_out_of_reset) int'(occupancy) <= DEPTH);
  a_wr_level :
  assert property (@(posedge wr_clk) disable iff (!both_out_of_reset)
    int'(wr_level) <= DEPTH && int'(wr_level) >= int'(occupancy));
  a_wr_gray :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n)
    wr_gray_q == (wr_bin_q ^ (wr_bin_q >> 1)));
  a_wr_gray_step :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n) ##1 $countones(
    wr_gray_q ^ $past(wr_gray_q)
  ) <= 1);

  // ---------------------------------------------------------------- read side
  a_rd_known :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) !$isunknown(
    {rd_valid, rd_ready, rd_level}
  ));
  a_rd_hold :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n)
    rd_valid && !rd_ready |=> rd_valid && $stable(
    rd_data
  ));
  a_rd_no_underflow :
  assert property (@(posedge rd_clk) disable iff (!both_out_of_reset) rd_valid |-> occupancy != 0);
  a_rd_occupancy :
  assert property (@(posedge rd_clk) disable iff (!both_out_of_reset) int'(occupancy) <= DEPTH);
  a_rd_level :
  assert property (@(posedge rd_clk) disable iff (!both_out_of_reset)
    int'(rd_level) <= int'(occupancy));
  a_rd_gray :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n)
    rd_gray_q == (rd_bin_q ^ (rd_bin_q >> 1)));
  a_rd_gray_step :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) ##1 $countones(
    rd_gray_q ^ $past(rd_gray_q)
  ) <= 1);

endmodule
