// fv_clk_gate_tb: unit test of fv_clk_gate (behavioral latch model, or with `FV_ASAP7 the
// ICG cell model): enable launched from flip-flops plus enable changes inside the high phase
// (which must not reach gclk), test_en override; every gclk edge must coincide with a clk edge
// and every clk pulse must pass exactly when the enable seen before its rising edge was high.
module fv_clk_gate_tb;
  import fv_ut_pkg::*;

  localparam int CYCLES = 20000;
  localparam time HALF = 1ns;  // half period of clk

  logic clk;
  logic clk_en;
  logic test_en;
  logic gclk;
  logic en_at_rise;  // reference: enable value at the rising edge of clk
  int   pulses_exp;
  int   pulses_got;

  fv_clk_gate u_dut (
    .clk    (clk),
    .clk_en (clk_en),
    .test_en(test_en),
    .gclk   (gclk)
  );

  initial begin
    clk = 1'b0;
    forever #HALF clk = ~clk;
  end

  // Reference: at the rising edge the latch holds the enable of the low phase.
  always @(posedge clk) begin
    en_at_rise = clk_en | test_en;
    pulses_exp += int'(en_at_rise);
  end

  // Every gclk edge coincides with a clk edge (clk toggles on whole nanoseconds; enables
  // change at other instants) of the same direction
  always @(gclk) begin
    if (($time % HALF) != 0) begin
      fv_ut_report::error($sformatf("gclk edge at %0t without a clk edge", $time));
    end
    if (gclk !== clk) begin
      fv_ut_report::error($sformatf("gclk %b while clk %b", gclk, clk));
    end
    if (gclk === 1'b1) begin
      pulses_got++;
    end
  end

  // High-phase check: gclk follows clk exactly when enabled
  always @(posedge clk) begin
    #100ps;
    if (gclk !== en_at_rise) begin
      fv_ut_report::error($sformatf("gclk %b, expected %b", gclk, en_at_rise));
    end
  end

  initial begin
    fv_ut_report::set_name("fv_clk_gate");
    pulses_exp = 0;
    pulses_got = 0;
    clk_en     = 1'b0;
    test_en    = 1'b0;
    for (int c = 0; c < CYCLES; c++) begin
      @(posedge clk);
      // Functional enable launched just after the rising edge, as from a flip-flop
      #50ps;
      clk_en = ($urandom_range(99) < 50);
      // Sometimes a late change inside the high phase (blocked by the latch) that is
      // restored before the falling edge
      if ($urandom_range(99) < 20) begin
        #300ps;
        clk_en = !clk_en;
        #300ps;
        clk_en = !clk_en;
      end
      if ((c % 5000) == 4999) begin
        test_en = !test_en;
      end
    end
    @(negedge clk);
    if ((pulses_exp < CYCLES / 3) || (pulses_got != pulses_exp)) begin
      fv_ut_report::fail($sformatf("%0d gated pulses, %0d expected", pulses_got, pulses_exp));
    end
    fv_ut_report::finish($sformatf("%0d gated pulses of %0d clock cycles", pulses_got, CYCLES));
  end
endmodule
