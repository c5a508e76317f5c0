// fv_fifo_sync_formal: proof wrapper of fv_fifo_sync (DEPTH 4, direct and registered output).
// Same properties as the concurrent ones of fv_fifo_sync_chk, written as clocked
// single-expression assertions over explicit previous-cycle registers for Yosys.
module fv_fifo_sync_formal #(
  parameter int OUT_REG = 0
) (
  input logic       clk,
  input logic       rst_n,
  input logic       in_valid,
  input logic [3:0] in_data,
  input logic       out_ready
);
  localparam int DEPTH = 4;
  localparam int CAPACITY = DEPTH + OUT_REG;

  logic       in_ready;
  logic       out_valid;
  logic [3:0] out_data;
  logic [2:0] level;

  fv_fifo_sync #(
    .WIDTH  (4),
    .DEPTH  (DEPTH),
    .OUT_REG(OUT_REG),
    .LEVEL_W(3)
  ) u_dut (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .level    (level)
  );

  // Previous-cycle values
  logic       init_q = 1'b1;
  logic       past_rst_n;
  logic       past_in_valid;
  logic       past_in_ready;
  logic [3:0] past_in_data;
  logic       past_out_valid;
  logic       past_out_ready;
  logic [3:0] past_out_data;
  logic [2:0] past_level;

  always_ff @(posedge clk) begin
    init_q         <= 1'b0;
    past_rst_n     <= rst_n;
    past_in_valid  <= in_valid;
    past_in_ready  <= in_ready;
    past_in_data   <= in_data;
    past_out_valid <= out_valid;
    past_out_ready <= out_ready;
    past_out_data  <= out_data;
    past_level     <= level;
  end

  wire run = !init_q && rst_n;  // out of reset this cycle
  wire run_past = !init_q && rst_n && past_rst_n;  // and in the previous cycle

  // Environment: start in reset; the producer holds valid and data until ready
  always_comb begin
    if (init_q) begin
      assume (!rst_n);
    end
    if (run_past && past_in_valid && !past_in_ready) begin
      assume (in_valid && (in_data == past_in_data));
    end
  end

  // Properties (a_level_range, a_ready_level, a_valid_level, a_level_next, a_out_hold)
  a_level_range :
  assert property (@(posedge clk) !run || (int'(level) <= CAPACITY));
  a_ready_level :
  assert property (@(posedge clk) !run || (in_ready == (int'(level) < CAPACITY)));
  a_valid_level :
  assert property (@(posedge clk) !run || (out_valid == (level != 3'd0)));
  a_level_next :
  assert property (@(posedge clk) !run_past ||
    (level == past_level + 3'(past_in_valid && past_in_ready)
              - 3'(past_out_valid && past_out_ready)));
  a_out_hold :
  assert property (@(posedge clk) !run_past || !(past_out_valid && !past_out_ready) ||
    (out_valid && (out_data == past_out_data)));
endmodule
