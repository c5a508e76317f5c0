// fv_fifo_sync_chk: bound checker of fv_fifo_sync (handshakes, level, overflow, underflow).
// The write-side rules check the producer; the read-side rules and the level check the FIFO.
module fv_fifo_sync_chk #(
  parameter int WIDTH   = 8,
  parameter int DEPTH   = 4,
  parameter int OUT_REG = 0,
  parameter int LEVEL_W = 3
) (
  input logic               clk,
  input logic               rst_n,
  input logic               in_valid,
  input logic               in_ready,
  input logic [  WIDTH-1:0] in_data,
  input logic               out_valid,
  input logic               out_ready,
  input logic [  WIDTH-1:0] out_data,
  input logic [LEVEL_W-1:0] level
);

  localparam int CAPACITY = DEPTH + OUT_REG;

  wire in_fire = in_valid && in_ready;
  wire out_fire = out_valid && out_ready;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // No X on the control outputs and inputs once out of reset
  a_known :
  assert property (!$isunknown({in_valid, in_ready, out_valid, out_ready, level}));

  // Level in range; ready and valid agree with it
  a_level_range :
  assert property (int'(level) <= CAPACITY);
  a_ready_level :
  assert property (in_ready == (int'(level) < CAPACITY));
  a_valid_level :
  assert property (out_valid == (level != 0));

  // No overflow or underflow: the level follows the transfers exactly
  a_level_next :
  assert property (##1 level == $past(
    level
  ) + LEVEL_W'($past(
    in_fire
  )) - LEVEL_W'($past(
    out_fire
  )));

  // Producer rule: valid and data held until ready
  a_in_hold :
  assert property (in_valid && !in_ready |=> in_valid && $stable(in_data));

  // FIFO rule: output valid and data held until ready
  a_out_hold :
  assert property (out_valid && !out_ready |=> out_valid && $stable(out_data));

endmodule
