// fv_tq_blk4_tb: unit test of fv_tq_blk4, the 4x4 block pipeline of the Intra4x4 loop.
// Random blocks (every QP in both roundings first, then random QP, rounding and residual
// shapes, extreme residuals included) at random rates with full-rate bursts; levels and
// reconstruction against the reference model over DPI-C; each output's latency against the
// module's documented latency (+lvl_lat, +rec_lat; defaults 5 and 12 cycles); one reset in
// the middle of traffic; cycle watchdog.
module fv_tq_blk4_tb;
  import fv_ut_pkg::*;
  import fv_tq_ut_pkg::*;

  localparam int SB_W = 16;
  localparam int WATCHDOG = 200000;  // cycles
  localparam int BLOCKS = 6000;

  logic clk;
  logic rst_n;

  fv_tq_blk4_if #(
    .SB_W(SB_W)
  ) bif (
    .clk  (clk),
    .rst_n(rst_n)
  );

  fv_tq_blk4 #(
    .SB_W(SB_W)
  ) u_dut (
    .clk         (clk),
    .rst_n       (rst_n),
    .tq_in_valid (bif.in_valid),
    .tq_in_res   (bif.in_res),
    .tq_in_pred  (bif.in_pred),
    .tq_in_qp    (bif.in_qp),
    .tq_in_intra (bif.in_intra),
    .tq_in_sb    (bif.in_sb),
    .tq_lvl_valid(bif.lvl_valid),
    .tq_lvl_data (bif.lvl_data),
    .tq_lvl_sb   (bif.lvl_sb),
    .tq_rec_valid(bif.rec_valid),
    .tq_rec_data (bif.rec_data),
    .tq_rec_sb   (bif.rec_sb)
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
    fv_tq_blk4_gen         gen;
    fv_tq_blk4_sb          sb;
    fv_tq_blk4_drv #(SB_W) drv;
    fv_tq_blk4_mon #(SB_W) mon;
    static int             lvl_lat = 5;
    static int             rec_lat = 12;
    fv_ut_report::set_name("fv_tq_blk4");
    void'($value$plusargs("lvl_lat=%d", lvl_lat));
    void'($value$plusargs("rec_lat=%d", rec_lat));
    gen   = new();
    sb    = new(lvl_lat, rec_lat);
    drv   = new(bif, gen, sb, BLOCKS);
    mon   = new(bif, sb);
    // A real falling edge at the start, so the asynchronous reset acts on the random state
    rst_n = 1'b1;
    #100ps;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    fork
      drv.run();
      mon.run();
    join_none
    // Reset in the middle of traffic, at a random cycle, asserted between clock edges
    while (drv.sent < BLOCKS / 3) @(posedge clk);
    repeat ($urandom_range(0, 7)) @(posedge clk);
    #300ps;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    while (drv.sent < BLOCKS) @(posedge clk);
    repeat (rec_lat + 4) @(posedge clk);
    if (!sb.empty()) fv_ut_report::fail("blocks still in flight after the drain");
    if (sb.checked_rec < BLOCKS - sb.flushed - 64 || sb.checked_lvl < sb.checked_rec) begin
      fv_ut_report::fail($sformatf("only %0d blocks checked", sb.checked_rec));
    end
    fv_ut_report::finish(
      $sformatf(
      "fv_tq_blk4: %0d blocks checked, %0d dropped by the reset", sb.checked_rec, sb.flushed));
  end
endmodule
