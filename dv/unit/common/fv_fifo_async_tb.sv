// fv_fifo_async_tb: unit test of fv_fifo_async between unrelated clocks (500, 400 and
// 100 MHz, with a slowly drifting phase): random traffic and backpressure, reset under traffic,
// a full-rate phase that must sustain the slower side's clock rate, and a drain.
module fv_fifo_async_tb;
  import fv_ut_pkg::*;

  localparam int NLANE = 4;
  localparam int WATCHDOG = 60000;  // cycles of the 500 MHz clock
  localparam int RAND_CYC = 12000;
  localparam int RATE_CYC = 2000;

  logic       clk_core;  // 500 MHz
  logic       clk_axi;  // 400 MHz
  logic       clk_apb;  // 100 MHz
  logic       raw_rst_n;
  logic [1:0] phase;
  int         delivered            [NLANE];
  int         pending              [NLANE];
  int         wr_cyc               [NLANE];
  int         wr_fire              [NLANE];
  int         rd_cyc               [NLANE];
  int         rd_fire              [NLANE];

  // Lane 0: core to AXI (reader slower); lane 1: AXI to core (writer slower);
  // lane 2: APB to core, minimum depth; lane 3: core to APB.
  fv_fifo_async_lane #(
    .W    (40),
    .DEPTH(8),
    .NAME ("core_to_axi")
  ) u_lane0 (
    .wr_clk        (clk_core),
    .rd_clk        (clk_axi),
    .raw_rst_n     (raw_rst_n),
    .phase         (phase),
    .delivered     (delivered[0]),
    .pending       (pending[0]),
    .wr_rate_cycles(wr_cyc[0]),
    .wr_rate_fires (wr_fire[0]),
    .rd_rate_cycles(rd_cyc[0]),
    .rd_rate_fires (rd_fire[0])
  );
  fv_fifo_async_lane #(
    .W    (32),
    .DEPTH(8),
    .NAME ("axi_to_core")
  ) u_lane1 (
    .wr_clk        (clk_axi),
    .rd_clk        (clk_core),
    .raw_rst_n     (raw_rst_n),
    .phase         (phase),
    .delivered     (delivered[1]),
    .pending       (pending[1]),
    .wr_rate_cycles(wr_cyc[1]),
    .wr_rate_fires (wr_fire[1]),
    .rd_rate_cycles(rd_cyc[1]),
    .rd_rate_fires (rd_fire[1])
  );
  fv_fifo_async_lane #(
    .W    (8),
    .DEPTH(2),
    .NAME ("apb_to_core")
  ) u_lane2 (
    .wr_clk        (clk_apb),
    .rd_clk        (clk_core),
    .raw_rst_n     (raw_rst_n),
    .phase         (phase),
    .delivered     (delivered[2]),
    .pending       (pending[2]),
    .wr_rate_cycles(wr_cyc[2]),
    .wr_rate_fires (wr_fire[2]),
    .rd_rate_cycles(rd_cyc[2]),
    .rd_rate_fires (rd_fire[2])
  );
  fv_fifo_async_lane #(
    .W    (16),
    .DEPTH(4),
    .NAME ("core_to_apb")
  ) u_lane3 (
    .wr_clk        (clk_core),
    .rd_clk        (clk_apb),
    .raw_rst_n     (raw_rst_n),
    .phase         (phase),
    .delivered     (delivered[3]),
    .pending       (pending[3]),
    .wr_rate_cycles(wr_cyc[3]),
    .wr_rate_fires (wr_fire[3]),
    .rd_rate_cycles(rd_cyc[3]),
    .rd_rate_fires (rd_fire[3])
  );

  // Clocks: nominal periods 2 ns, 2.5 ns and 10 ns, each a few ps off nominal so the phase
  // relations drift through every alignment.
  initial begin
    clk_core = 1'b0;
    forever #1001ps clk_core = ~clk_core;
  end
  initial begin
    clk_axi = 1'b0;
    #337ps;
    forever #1249ps clk_axi = ~clk_axi;
  end
  initial begin
    clk_apb = 1'b0;
    #1713ps;
    forever #5003ps clk_apb = ~clk_apb;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk_core);
    fv_ut_report::fail("watchdog expired");
  end

  int rate_slow;
  int rate_all;

  initial begin
    fv_ut_report::set_name("fv_fifo_async");
    phase     = 2'd0;
    // A real falling edge at the start, so every asynchronous reset acts on the random state
    raw_rst_n = 1'b1;
    #100ps;
    raw_rst_n = 1'b0;
    #50ns;
    raw_rst_n = 1'b1;
    // Random traffic, with the raw reset asserted at random instants (asynchronously)
    for (int r = 0; r < 3; r++) begin
      repeat (RAND_CYC / 3 + $urandom_range(300)) @(posedge clk_core);
      repeat ($urandom_range(1999)) #1ps;
      raw_rst_n = 1'b0;
      repeat ($urandom_range(40, 25)) #1ns;
      raw_rst_n = 1'b1;
    end
    repeat (RAND_CYC / 3) @(posedge clk_core);
    phase = 2'd1;
    repeat (RATE_CYC) @(posedge clk_core);
    phase = 2'd2;
    repeat (400) @(posedge clk_core);
    for (int i = 0; i < NLANE; i++) begin
      if (pending[i] != 0) begin
        fv_ut_report::fail($sformatf("lane %0d: %0d entries not delivered", i, pending[i]));
      end
      if (delivered[i] < 500) begin
        fv_ut_report::fail($sformatf("lane %0d: only %0d entries delivered", i, delivered[i]));
      end
    end
    // Full rate: the slower side transfers in at least 97% of its cycles (lanes 0 and 1).
    if (rd_fire[0] * 100 < rd_cyc[0] * 97) begin
      fv_ut_report::fail($sformatf("core_to_axi: %0d reads in %0d cycles", rd_fire[0], rd_cyc[0]));
    end
    if (wr_fire[1] * 100 < wr_cyc[1] * 97) begin
      fv_ut_report::fail($sformatf("axi_to_core: %0d writes in %0d cycles", wr_fire[1], wr_cyc[1]));
    end
    fv_ut_report::finish($sformatf(
                         "delivered %0d/%0d/%0d/%0d; full rate: reads %0d/%0d, writes %0d/%0d",
                         delivered[0],
                         delivered[1],
                         delivered[2],
                         delivered[3],
                         rd_fire[0],
                         rd_cyc[0],
                         wr_fire[1],
                         wr_cyc[1]
                         ));
  end
endmodule
