// ICGx1_ASAP7_75t_R: simulation model of the ASAP7 integrated clock gate cell of that name.
// Function (from the cell's Liberty state table): the internal latch IQ is transparent while
//   CLK is low and takes ENA | SE; GCLK = CLK & IQ. ENA and SE are setup/hold inputs to the
//   rising edge of CLK. Simulation only: synthesis and the gate-level check use the platform's
//   own views of the cell.
module ICGx1_ASAP7_75t_R (
  input  wire CLK,  // clock
  input  wire ENA,  // functional enable
  input  wire SE,   // scan enable (DFT clock on)
  output wire GCLK  // gated clock
);

  reg iq_latch;  // intended latch, transparent while CLK is low

  /* verilator lint_off LATCH */  // waiver: the cell's enable latch is intended
  always @(*) begin
    if (!CLK) begin
      iq_latch = ENA | SE;
    end
  end
  /* verilator lint_on LATCH */

  assign GCLK = CLK & iq_latch;

endmodule
