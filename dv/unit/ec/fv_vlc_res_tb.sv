// fv_vlc_res_tb: unit test of fv_vlc_res, the residual_block_cavlc coder. A directed sweep of
// every coeff_token, total_zeros and run_before entry, then blocks of every
// kind (luma 4x4 with nC 0..16, Intra16x16 DC, 15-coefficient AC, chroma DC with nC = -1) and
// level pattern (all-zero, sparse, trailing ones, dense, escapes up to the clamp 2063, all at
// the clamp, single coefficient, suffixLength starting at 1), interleaved with raw pairs;
// output bits against the reference model's CAVLC bits over DPI-C; random input gaps and
// output back-pressure; one reset in the middle of traffic; cycle watchdog. The test fails
// unless every table entry and every level_prefix escape was coded and checked.
module fv_vlc_res_tb;
  import fv_ut_pkg::*;
  import fv_ec_ut_pkg::*;

  localparam int TAG_W = 4;
  localparam int WATCHDOG = 400000;  // cycles
  localparam int ELEMS = 12000;

  logic                   clk;
  logic                   rst_n;
  fv_vlc_res_gen          gen;
  fv_vlc_res_sb           sb;
  fv_vlc_res_drv #(TAG_W) drv;
  fv_vlc_res_mon #(TAG_W) mon;

  fv_vlc_res_if #(
    .TAG_W(TAG_W)
  ) rif (
    .clk  (clk),
    .rst_n(rst_n)
  );

  fv_vlc_res #(
    .TAG_W(TAG_W)
  ) u_dut (
    .clk          (clk),
    .rst_n        (rst_n),
    .vlc_in_valid (rif.in_valid),
    .vlc_in_ready (rif.in_ready),
    .vlc_in_raw   (rif.in_raw),
    .vlc_in_code  (rif.in_code),
    .vlc_in_len   (rif.in_len),
    .vlc_in_tag   (rif.in_tag),
    .vlc_in_lvl   (rif.in_lvl),
    .vlc_in_nc    (rif.in_nc),
    .vlc_in_cdc   (rif.in_cdc),
    .vlc_in_ac    (rif.in_ac),
    .vlc_out_valid(rif.out_valid),
    .vlc_out_ready(rif.out_ready),
    .vlc_out_code (rif.out_code),
    .vlc_out_len  (rif.out_len),
    .vlc_out_tag  (rif.out_tag)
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
    string holes;
    string fmt;
    fv_ut_report::set_name("fv_vlc_res");
    gen   = new();
    sb    = new();
    drv   = new(rif, gen, sb, ELEMS);
    mon   = new(rif, sb);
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
    // Reset in the middle of traffic, asserted between clock edges
    while (drv.sent < ELEMS / 2) @(posedge clk);
    repeat ($urandom_range(0, 7)) @(posedge clk);
    #300ps;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    while (drv.sent < ELEMS) @(posedge clk);
    for (int i = 0; i < 20000 && sb.exp_q.size() != 0; i++) @(posedge clk);
    if (sb.exp_q.size() != 0) begin
      fv_ut_report::fail($sformatf("%0d elements not delivered", sb.exp_q.size()));
    end
    if (sb.blocks < ELEMS / 3) fv_ut_report::fail($sformatf("only %0d blocks checked", sb.blocks));
    holes = sb.holes();
    if (holes != "") fv_ut_report::fail({"coverage holes:", holes});
    fmt = {
      "fv_vlc_res: covered every coeff_token (4 nC columns, chroma DC), total_zeros and ",
      "run_before entry; level_prefix 14 at suffixLength 0 %0d times, prefix 15 at ",
      "suffixLength 0..6 %0d %0d %0d %0d %0d %0d %0d times"
    };
    $display($sformatf(fmt, sb.p14_sl0, sb.esc_cov[0], sb.esc_cov[1], sb.esc_cov[2], sb.esc_cov[3],
                       sb.esc_cov[4], sb.esc_cov[5], sb.esc_cov[6]));
    fv_ut_report::finish($sformatf(
                         {
                           "fv_vlc_res: %0d blocks (%0d bits) and %0d raw pairs checked, ",
                           "%0d dropped by the reset"
                         },
                         sb.blocks,
                         sb.bits,
                         sb.raws,
                         sb.flushed
                         ));
  end
endmodule
