// fv_arb_rr_tb: unit test of fv_arb_rr with 4 and 5 requesters: random requests, bursts with
// lock, a stalling resource, resets under traffic; every grant compared with the reference
// model, fairness bound checked by the bound checker.
module fv_arb_rr_tb;
  import fv_ut_pkg::*;

  localparam int WATCHDOG = 30000;

  logic clk;
  logic rst_n;
  int   beats [2];
  int   bursts[2];

  fv_arb_rr_lane #(
    .N   (4),
    .NAME("n4")
  ) u_lane0 (
    .clk   (clk),
    .rst_n (rst_n),
    .beats (beats[0]),
    .bursts(bursts[0])
  );
  fv_arb_rr_lane #(
    .N   (5),
    .NAME("n5")
  ) u_lane1 (
    .clk   (clk),
    .rst_n (rst_n),
    .beats (beats[1]),
    .bursts(bursts[1])
  );

  initial begin
    clk = 1'b0;
    forever #1ns clk = ~clk;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    fv_ut_report::fail("watchdog expired");
  end

  initial begin
    fv_ut_report::set_name("fv_arb_rr");
    rst_n = 1'b1;
    #100ps;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;
    for (int r = 0; r < 3; r++) begin
      repeat (4000 + $urandom_range(200)) @(posedge clk);
      @(negedge clk) rst_n = 1'b0;
      @(negedge clk) rst_n = 1'b1;
    end
    repeat (4000) @(posedge clk);
    for (int i = 0; i < 2; i++) begin
      if ((beats[i] < 5000) || (bursts[i] < 2000)) begin
        fv_ut_report::fail($sformatf("lane %0d: only %0d beats, %0d bursts", i, beats[i], bursts[i]
                           ));
      end
    end
    fv_ut_report::finish(
      $sformatf("beats %0d/%0d, bursts %0d/%0d", beats[0], beats[1], bursts[0], bursts[1]));
  end
endmodule
