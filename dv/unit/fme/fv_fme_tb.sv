// fv_fme_tb: unit test of the fractional-search half of fme, fv_fme (doc/fme.rst, fractional
// search), multi-camera parameters or, with FV_FME_UT_SENSOR, sensor-node. +fme_test=bypass runs
// fv_fme_ut_test_byp (frames with FME = 0), +fme_test=frac fv_fme_ut_test_frac (P then B frames
// with FME = 1); +fme_ideal runs their random phase under ideal timing too. The stand-ins of
// refinement and mode decision drive and check both handoffs; every header, source word and result
// entry md receives is compared with the reference model over DPI-C. The bound checkers of
// dv/assert/fme and the common cells run throughout. Cycle watchdog; random initial state (seed
// from the test list).
module fv_fme_tb;
  import fv_ut_pkg::*;
  import fv_fme_ut_defs_pkg::*;
  import fv_fme_ut_pkg::*;

  localparam int WATCHDOG = 2000000;  // cycles

  logic          clk;
  logic          rst_n;
  fv_fme_ut_env  env;
  fv_fme_ut_test test;

  fv_fme_if fif (
    .clk  (clk),
    .rst_n(rst_n)
  );

  assign rst_n = fif.rst_req_n;

  fv_fme #(
    .NUM_CH          (CFG_NUM_CH),
    .MAX_WIDTH       (CFG_MAX_WIDTH),
    .MAX_HEIGHT      (CFG_MAX_HEIGHT),
    .P_SR_X          (CFG_P_SR_X),
    .P_SR_Y          (CFG_P_SR_Y),
    .B_SR_X          (CFG_B_SR_X),
    .B_SR_Y          (CFG_B_SR_Y),
    .IME_CAND        (CFG_IME_CAND),
    .RFC_BANKS       (CFG_RFC_BANKS),
    .BELT_BYTES      (CFG_BELT_BYTES),
    .P_BELT_ROWS     (CFG_P_BELT_ROWS),
    .P_BELT_COLS     (CFG_P_BELT_COLS),
    .B_BELT_ROWS     (CFG_B_BELT_ROWS),
    .B_BELT_COLS     (CFG_B_BELT_COLS),
    .GROUP_ROWS      (CFG_GROUP_ROWS),
    .GROUP_SKEW      (CFG_GROUP_SKEW),
    .ROWS_IN_TURN    (CFG_ROWS_IN_TURN),
    .AXI_DATA_W      (CFG_AXI_DATA_W),
    .AXI_ADDR_W      (CFG_AXI_ADDR_W),
    .AXI_ID_W        (CFG_AXI_ID_W),
    .MAX_RD_OUT      (CFG_MAX_RD_OUT),
    .MAX_WR_OUT      (CFG_MAX_WR_OUT),
    .FRAMES_IN_FLIGHT(CFG_FRAMES_IN_FLIGHT),
    .FME_EN          (CFG_FME_EN)
  ) u_dut (
    .clk              (clk),
    .rst_n            (rst_n),
    .sch_ftab         (fif.ftab),
    .sch_ftab_vld     (fif.ftab_vld),
    .rfn_fme_bw_en    (fif.bw_en),
    .rfn_fme_bw_half  (fif.bw_half),
    .rfn_fme_bw_addr  (fif.bw_addr),
    .rfn_fme_bw_data  (fif.bw_data),
    .rfn_fme_wr_en    (fif.wr_en),
    .rfn_fme_wr_half  (fif.wr_half),
    .rfn_fme_wr_addr  (fif.wr_addr),
    .rfn_fme_wr_data  (fif.wr_data),
    .rfn_fme_rw_en    (fif.rw_en),
    .rfn_fme_rw_half  (fif.rw_half),
    .rfn_fme_rw_addr  (fif.rw_addr),
    .rfn_fme_rw_data  (fif.rw_data),
    .rfn_fme_hdr_valid(fif.hdr_valid),
    .rfn_fme_hdr_ready(fif.hdr_ready),
    .rfn_fme_hdr_data (fif.hdr_data),
    .rfn_fme_rel      (fif.rel),
    .fme_md_wr_en     (fif.md_wr_en),
    .fme_md_wr_half   (fif.md_wr_half),
    .fme_md_wr_addr   (fif.md_wr_addr),
    .fme_md_wr_data   (fif.md_wr_data),
    .fme_md_rw_en     (fif.md_rw_en),
    .fme_md_rw_half   (fif.md_rw_half),
    .fme_md_rw_addr   (fif.md_rw_addr),
    .fme_md_rw_data   (fif.md_rw_data),
    .fme_md_hdr_valid (fif.md_hdr_valid),
    .fme_md_hdr_ready (fif.md_hdr_ready),
    .fme_md_hdr_data  (fif.md_hdr_data),
    .fme_md_rel       (fif.md_rel)
  );

  // 500 MHz core clock
  initial begin
    clk = 1'b0;
    forever #1ns clk = ~clk;
  end

  // Cycle watchdog
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    fv_ut_report::fail(
      $sformatf("watchdog expired: %0d of %0d MBs checked", env.md.checked, env.trk.mbs.size()));
  end

  initial begin
    string              which;
    string              cfg;
    fv_fme_ut_test_byp  t_byp;
    fv_fme_ut_test_frac t_frac;
    cfg = (UT_SENSOR != 0) ? "sensor" : "multicam";
    if (!$value$plusargs("fme_test=%s", which)) which = "";
    fv_ut_report::set_name({"fv_fme_", which, "_", cfg});
    void'(fmeut_cfg(UT_SENSOR));
    env           = new(fif);
    fif.rst_req_n = 1'b0;
    env.init();
    if (which == "bypass") begin
      t_byp = new(env);
      test  = t_byp;
    end else if (which == "frac") begin
      t_frac = new(env);
      test   = t_frac;
    end else begin
      fv_ut_report::fail("+fme_test=bypass or +fme_test=frac is required");
    end
    fork
      env.run();
    join_none
    repeat (5) @(posedge clk);
    #300ps;
    fif.rst_req_n = 1'b1;
    test.run();
  end
endmodule
