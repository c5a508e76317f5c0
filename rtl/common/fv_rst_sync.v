// fv_rst_sync: reset synchronizer, asynchronous assertion and synchronous deassertion.
// Function: rst_out_n goes low as soon as rst_in_n goes low (no clock needed) and goes high
//   STAGES rising edges of clk after rst_in_n has gone high, so that every flip-flop of the
//   domain leaves reset in the same cycle, with recovery and removal timed against clk.
// DFT: with test_en high, rst_out_n is rst_in_n itself, so that the tester controls the reset
//   of the domain directly (scan mode); test_en is static during functional operation.
// Latency: assertion immediate; deassertion STAGES cycles of clk (plus sampling uncertainty).
// Handshakes: none.
module fv_rst_sync #(
  parameter integer STAGES = 2  // synchronizer flip-flops, at least 2
) (
  // Destination clock domain
  input  wire clk,       // clock of the domain the reset belongs to
  // Reset
  input  wire rst_in_n,  // raw reset, active low, asynchronous both ways
  input  wire test_en,   // DFT: bypass the synchronizer
  output wire rst_out_n  // domain reset, active low, deasserted synchronously to clk
);

  wire rst_sync_n;  // synchronized release of the raw reset

  // Elaboration-time parameter check
  generate
    if (STAGES < 2) begin : g_bad_stages
      $error("fv_rst_sync: STAGES must be at least 2");
    end
  endgenerate

  // The chain is cleared asynchronously by the raw reset and shifts in ones once it is released.
  fv_sync_2ff #(
    .WIDTH (1),
    .STAGES(STAGES)
  ) u_sync (
    .clk   (clk),
    .rst_n (rst_in_n),
    .sync_d(1'b1),
    .sync_q(rst_sync_n)
  );

  assign rst_out_n = test_en ? rst_in_n : rst_sync_n;

endmodule
