// fv_skid_tb: unit test of fv_skid: random traffic and backpressure with a reference queue,
// reset under traffic, and a full-rate phase (one entry per cycle).
module fv_skid_tb;
  import fv_ut_pkg::*;

  localparam int W = 24;
  localparam int WATCHDOG = 30000;

  logic clk;
  logic rst_n;

  fv_ut_stream_if #(W) in_if (
    .clk  (clk),
    .rst_n(rst_n)
  );
  fv_ut_stream_if #(W) out_if (
    .clk  (clk),
    .rst_n(rst_n)
  );

  fv_skid #(
    .WIDTH(W)
  ) u_dut (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_if.valid),
    .in_ready (in_if.ready),
    .in_data  (in_if.data),
    .out_valid(out_if.valid),
    .out_ready(out_if.ready),
    .out_data (out_if.data)
  );

  fv_ut_scoreboard #(W) sb;
  fv_ut_source #(W)     src;
  fv_ut_sink #(W)       snk;
  int                   rate_cycles;
  int                   rate_fires;
  bit                   measure;

  initial begin
    clk = 1'b0;
    forever #1ns clk = ~clk;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    fv_ut_report::fail("watchdog expired");
  end

  always @(negedge rst_n) begin
    sb.flush();
  end

  always @(posedge clk) begin
    if (measure) begin
      rate_cycles <= rate_cycles + 1;
      rate_fires  <= rate_fires + int'(out_if.valid && out_if.ready);
    end
  end

  initial begin
    fv_ut_report::set_name("fv_skid");
    rate_cycles = 0;
    rate_fires  = 0;
    measure     = 0;
    sb          = new("skid");
    src         = new(in_if, sb);
    snk         = new(out_if, sb);
    rst_n       = 1'b1;
    #100ps;
    rst_n = 1'b0;
    fork
      src.run();
      snk.run();
    join_none
    repeat (5) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;
    // Random traffic with resets under traffic; stall rates from light to heavy
    for (int r = 0; r < 4; r++) begin
      src.gap_pct   = 10 * r;
      snk.stall_pct = 20 + 20 * r;
      repeat (2000 + $urandom_range(100)) @(posedge clk);
      @(negedge clk) rst_n = 1'b0;
      @(negedge clk) rst_n = 1'b1;
    end
    // Full rate
    src.gap_pct   = 0;
    snk.stall_pct = 0;
    repeat (10) @(posedge clk);
    @(negedge clk) measure = 1;
    repeat (500) @(posedge clk);
    @(negedge clk) measure = 0;
    src.enabled = 0;
    repeat (20) @(posedge clk);
    if (sb.size() != 0) begin
      fv_ut_report::fail($sformatf("%0d entries not delivered", sb.size()));
    end
    if (sb.checked < 4000) begin
      fv_ut_report::fail($sformatf("only %0d entries checked", sb.checked));
    end
    if (rate_fires != rate_cycles) begin
      fv_ut_report::fail($sformatf("%0d transfers in %0d full-rate cycles", rate_fires, rate_cycles
                         ));
    end
    fv_ut_report::finish($sformatf(
                         "checked %0d, full rate %0d/%0d", sb.checked, rate_fires, rate_cycles));
  end
endmodule
