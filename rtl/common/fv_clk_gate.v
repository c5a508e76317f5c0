// fv_clk_gate: integrated clock gate (latch-based, positive edge, enable before the edge).
// Function: gclk = clk while the enable sampled during the low phase of clk is high. The enable
//   (clk_en | test_en) is captured by a latch that is transparent while clk is low, so a change
//   of clk_en during the high phase cannot glitch gclk.
// Technology: with `FV_ASAP7 defined (ASAP7 synthesis) the cell is the platform's integrated
//   clock gate ICGx1_ASAP7_75t_R (CLK, ENA, SE, GCLK); otherwise it is the behavioral latch model
//   below. The latch in the behavioral model is intended; it is the only latch in the design.
// Timing: clk_en is a setup/hold input to the rising edge of clk (launch it from flip-flops on
//   the same clock); gclk follows clk with no cycle of latency.
// DFT: test_en forces the clock on during scan shift.
// Handshakes: none.
module fv_clk_gate (
  // Clock
  input  wire clk,      // free-running clock
  // Enables
  input  wire clk_en,   // functional enable, registered on clk
  input  wire test_en,  // DFT: clock always on
  // Gated clock
  output wire gclk      // gated clock
);

`ifdef FV_ASAP7
  ICGx1_ASAP7_75t_R u_icg (
    .CLK (clk),
    .ENA (clk_en),
    .SE  (test_en),
    .GCLK(gclk)
  );
`else
  reg en_latch;  // enable, transparent while clk is low

  // Intended latch: transparent in the low phase of clk, holds through the high phase.
  /* verilator lint_off LATCH */  // waiver: the clock gate's enable latch is the intended design
  always @(*) begin
    if (!clk) begin
      en_latch = clk_en | test_en;
    end
  end
  /* verilator lint_on LATCH */

  assign gclk = clk & en_latch;
`endif

endmodule
