// fv_fifo_sync_tb: unit test of fv_fifo_sync in three configurations (DEPTH 2 direct,
// DEPTH 8 registered output, DEPTH 4 registered output): random traffic and backpressure,
// reset under traffic, a full-rate phase, and a drain; reference queue and level model.
module fv_fifo_sync_tb;
  import fv_ut_pkg::*;

  localparam int NLANE = 3;
  localparam int WATCHDOG = 40000;  // cycles
  localparam int RAND_CYC = 6000;
  localparam int RATE_CYC = 400;

  logic       clk;
  logic       rst_n;
  logic [1:0] phase;
  int         delivered[NLANE];
  int         pending  [NLANE];
  int         rate_cyc [NLANE];
  int         rate_fire[NLANE];

  fv_fifo_sync_lane #(
    .W      (16),
    .DEPTH  (2),
    .OUT_REG(0),
    .NAME   ("d2_direct")
  ) u_lane0 (
    .clk        (clk),
    .rst_n      (rst_n),
    .phase      (phase),
    .delivered  (delivered[0]),
    .pending    (pending[0]),
    .rate_cycles(rate_cyc[0]),
    .rate_fires (rate_fire[0])
  );
  fv_fifo_sync_lane #(
    .W      (37),
    .DEPTH  (8),
    .OUT_REG(1),
    .NAME   ("d8_outreg")
  ) u_lane1 (
    .clk        (clk),
    .rst_n      (rst_n),
    .phase      (phase),
    .delivered  (delivered[1]),
    .pending    (pending[1]),
    .rate_cycles(rate_cyc[1]),
    .rate_fires (rate_fire[1])
  );
  fv_fifo_sync_lane #(
    .W      (8),
    .DEPTH  (4),
    .OUT_REG(1),
    .NAME   ("d4_outreg")
  ) u_lane2 (
    .clk        (clk),
    .rst_n      (rst_n),
    .phase      (phase),
    .delivered  (delivered[2]),
    .pending    (pending[2]),
    .rate_cycles(rate_cyc[2]),
    .rate_fires (rate_fire[2])
  );

  // 500 MHz core clock
  initial begin
    clk = 1'b0;
    forever #1ns clk = ~clk;
  end

  // Cycle watchdog
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    fv_ut_report::fail("watchdog expired");
  end

  initial begin
    fv_ut_report::set_name("fv_fifo_sync");
    phase = 2'd0;
    // A real falling edge at the start, so every asynchronous reset acts on the random state
    rst_n = 1'b1;
    #100ps;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;
    // Random traffic with resets at random points (asserted between edges)
    for (int r = 0; r < 4; r++) begin
      repeat (RAND_CYC / 4 + $urandom_range(200)) @(posedge clk);
      @(negedge clk) rst_n = 1'b0;
      repeat ($urandom_range(3, 1)) @(posedge clk);
      @(negedge clk) rst_n = 1'b1;
    end
    repeat (RAND_CYC / 4) @(posedge clk);
    // Full rate
    @(negedge clk) phase = 2'd1;
    repeat (RATE_CYC) @(posedge clk);
    @(negedge clk) phase = 2'd2;
    repeat (50) @(posedge clk);
    for (int i = 0; i < NLANE; i++) begin
      if (pending[i] != 0) begin
        fv_ut_report::fail($sformatf("lane %0d: %0d entries not delivered", i, pending[i]));
      end
      if (delivered[i] < 2000) begin
        fv_ut_report::fail($sformatf("lane %0d: only %0d entries delivered", i, delivered[i]));
      end
      if ((rate_cyc[i] < RATE_CYC - 20) || (rate_fire[i] != rate_cyc[i])) begin
        fv_ut_report::fail(
          $sformatf("lane %0d: %0d transfers in %0d full-rate cycles", i, rate_fire[i], rate_cyc[i]
          ));
      end
    end
    fv_ut_report::finish($sformatf(
                         "delivered %0d/%0d/%0d, full rate %0d/%0d",
                         delivered[0],
                         delivered[1],
                         delivered[2],
                         rate_fire[1],
                         rate_cyc[1]
                         ));
  end
endmodule
