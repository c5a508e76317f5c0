// fv_rfn_tb: unit test of the refinement half of fme, fv_rfn (doc/fme.rst), multi-camera
// parameters or, with FV_RFN_UT_SENSOR, sensor-node. Phase 1: random frames (I, P, B; 1 to
// MAX_WMB by 1 to MAX_HMB MBs, so that regions reach past every frame edge; flat, noise and
// smooth textures with a global motion; row QPs 0 .. 51; predictors zero, near the motion,
// anywhere in the range or far outside it) under the random timing of fv_rfn_ut_env, with a
// reset in the middle of the traffic, one P frame of the largest width and one B frame of the
// largest height; every stimulus and timing kind of coverage() must occur. Phase 2, ideal
// timing: two P frames (global motion; zero motion and predictors, where the predictor window
// is mostly dropped), one B and one I frame of MEAS_WMB x MEAS_HMB MBs; the intervals between
// header transfers are printed per frame type and checked against the 200-cycle stage budget
// (doc/architecture.rst, MB pipeline) and the steady-state counts of doc/fme.rst (Cycles per
// MB: 35 W + 20 for W windows, 26 + 9 + 3 for an I MB). The FV_IRC records carry the reference
// model's coarse results; every header field, result entry, region block and source word is
// compared with the model (fv_rfn_ut_fme), every block request with the region geometry
// (fv_rfn_ut_brd), source reads and slot releases with the queue rules (fv_rfn_ut_src). The
// bound checker of dv/assert/fme runs throughout. Cycle watchdog; random initial state.
module fv_rfn_tb;
  import fv_ut_pkg::*;
  import fv_rfn_ut_defs_pkg::*;
  import fv_rfn_ut_pkg::*;

  localparam int WATCHDOG = 3000000;  // cycles
  localparam int RAND_FRAMES = 24;
  localparam int MAX_WMB = 6;
  localparam int MAX_HMB = 4;
  localparam int MEAS_WMB = 8;
  localparam int MEAS_HMB = 5;
  localparam int SKIP_MEAS = 2;  // MBs of a measured frame before the steady state
  localparam int I_MB_CYCLES = 26 + 9 + 3;  // source copy, entries, filter (doc/fme.rst)
  localparam int RESET_AT = 100;  // MBs checked before the reset under traffic

  logic         clk;
  logic         rst_n;
  fv_rfn_ut_env env;

  fv_rfn_if rif (
    .clk  (clk),
    .rst_n(rst_n)
  );

  fv_rfn #(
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
    .clk               (clk),
    .rst_n             (rst_n),
    .ime_rfn_rec_valid (rif.rec_valid),
    .ime_rfn_rec_ready (rif.rec_ready),
    .ime_rfn_rec_data  (rif.rec_data),
    .src_rfn_rd_en     (rif.src_rd_en),
    .src_rfn_rd_slot   (rif.src_rd_slot),
    .src_rfn_rd_addr   (rif.src_rd_addr),
    .src_rfn_rd_data   (rif.src_rd_data),
    .src_rfn_rel_valid (rif.src_rel_valid),
    .src_rfn_rel_slot  (rif.src_rel_slot),
    .rfn_rfc_brd_valid (rif.brd_valid),
    .rfn_rfc_brd_ready (rif.brd_ready),
    .rfn_rfc_brd_data  (rif.brd_data),
    .rfn_rfc_brd_rvalid(rif.brd_rvalid),
    .rfn_rfc_brd_rdata (rif.brd_rdata),
    .rfn_fme_wr_en     (rif.wr_en),
    .rfn_fme_wr_half   (rif.wr_half),
    .rfn_fme_wr_addr   (rif.wr_addr),
    .rfn_fme_wr_data   (rif.wr_data),
    .rfn_fme_bw_en     (rif.bw_en),
    .rfn_fme_bw_half   (rif.bw_half),
    .rfn_fme_bw_addr   (rif.bw_addr),
    .rfn_fme_bw_data   (rif.bw_data),
    .rfn_fme_rw_en     (rif.rw_en),
    .rfn_fme_rw_half   (rif.rw_half),
    .rfn_fme_rw_addr   (rif.rw_addr),
    .rfn_fme_rw_data   (rif.rw_data),
    .rfn_fme_hdr_valid (rif.hdr_valid),
    .rfn_fme_hdr_ready (rif.hdr_ready),
    .rfn_fme_hdr_data  (rif.hdr_data),
    .rfn_fme_rel       (rif.rel)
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
      $sformatf("watchdog expired: %0d of %0d MBs checked", env.fme.checked, env.trk.mbs.size()));
  end

  function automatic int pick_type();
    int r;
    r = $urandom_range(0, 99);
    if (r < 15) return FT_I;
    if (r < 60) return FT_P;
    return FT_B;
  endfunction

  function automatic void random_frame();
    int ft;
    int srx;
    int sry;
    ft  = pick_type();
    srx = (ft == FT_B) ? CFG_B_SR_X : CFG_P_SR_X;
    sry = (ft == FT_B) ? CFG_B_SR_Y : CFG_P_SR_Y;
    env.gen.frame(ft, $urandom_range(1, MAX_WMB), $urandom_range(1, MAX_HMB), $urandom_range(0, 2),
                  $urandom_range(0, 2 * srx) - srx, $urandom_range(0, 2 * sry) - sry,
                  $urandom_range(0, 3));
  endfunction

  task automatic drain(string what);
    while (!env.done()) @(posedge clk);
    $display("[%0t] %s: %0d MBs checked", $time, what, env.fme.checked);
  endtask

  // Intervals between header transfers of the MBs first .. first + n - 1 (steady state from
  // the SKIP_MEAS-th MB on); checked against the stage budget and 35 W + 20 per MB
  function automatic void measure(string what, int first, int n);
    longint sum;
    int     cnt;
    int     mn;
    int     mx;
    int     over;
    sum  = 0;
    cnt  = 0;
    mn   = 1 << 30;
    mx   = 0;
    over = 0;
    for (int i = first + SKIP_MEAS; i < first + n; i++) begin
      int d;
      int lim;
      d   = int'(env.fme.hdr_cyc[i] - env.fme.hdr_cyc[i-1]);
      lim = (env.trk.mbs[i].nwin == 0) ? I_MB_CYCLES : 35 * env.trk.mbs[i].nwin + 20;
      sum += longint'(d);
      cnt++;
      if (d < mn) mn = d;
      if (d > mx) mx = d;
      if (d > UT_STAGE_BUDGET) begin
        fv_ut_report::error($sformatf(
                            "%s: %0d cycles for %s, above the %0d-cycle stage budget",
                            what,
                            d,
                            env.trk.mbs[i].describe(),
                            UT_STAGE_BUDGET
                            ));
      end
      if (d > lim) begin
        over++;
        $display("%s: %0d cycles for %s, above 35 W + 20 = %0d", what, d,
                 env.trk.mbs[i].describe(), lim);
      end
    end
    $display("CYCLES %s: %0d MBs, cycles per MB average %0.1f, min %0d, max %0d", what, cnt,
             real'(sum) / real'(cnt), mn, mx);
    if (over != 0) begin
      fv_ut_report::error($sformatf("%s: %0d MBs above the steady-state count 35 W + 20", what, over
                          ));
    end
  endfunction

  // Stimulus and timing coverage of the random phase: every kind must occur, otherwise the
  // checks it feeds did not run
  function automatic void coverage(int n);
    int    cnt  [string];
    string names[$];
    names = '{
      "I MB",
      "P MB, 2 windows",
      "P MB, 3 windows",
      "B MB, 4 windows",
      "unavailable neighbor cost",
      "region left of or above the picture",
      "region right of or below the picture",
      "write to the next half",
      "fme owns both halves",
      "overlapping windows of a list",
      "neighbor cost equal to the best cost"
    };
    foreach (names[i]) cnt[names[i]] = 0;
    for (int i = 0; i < n; i++) begin
      fv_rfn_ut_mb mb;
      mb = env.trk.mbs[i];
      if (mb.ft == FT_I) cnt["I MB"]++;
      if (mb.ft == FT_P && mb.nwin == 2) cnt["P MB, 2 windows"]++;
      if (mb.ft == FT_P && mb.nwin == 3) cnt["P MB, 3 windows"]++;
      if (mb.ft == FT_B && mb.nwin == 4) cnt["B MB, 4 windows"]++;
      for (int w = 0; w < mb.nwin; w++) begin
        if (mb.rx(w) < 0 || mb.ry(w) < 0) cnt["region left of or above the picture"]++;
        if (mb.rx(w) + 32 > mb.frame.width() || mb.ry(w) + 32 > mb.frame.height()) begin
          cnt["region right of or below the picture"]++;
        end
      end
      for (int w = 0; w < mb.nwin; w++) begin
        for (int v = w + 1; v < mb.nwin; v++) begin
          if (mb.win_list[v] == mb.win_list[w] && mb.win_x[v] - mb.win_x[w] <= 6 &&
              mb.win_x[w] - mb.win_x[v] <= 6 && mb.win_y[v] - mb.win_y[w] <= 4 &&
              mb.win_y[w] - mb.win_y[v] <= 4) begin
            cnt["overlapping windows of a list"]++;
          end
        end
      end
      for (int l = 0; l < FV_NLIST; l++) begin
        if (mb.luse[l]) begin
          for (int p = 0; p < 9; p++) begin
            for (int k = 0; k < 8; k++) begin
              if (mb.nc[l][p][k] == int'(FV_COST_MAX)) cnt["unavailable neighbor cost"]++;
              if (mb.nc[l][p][k] == mb.cost[l][p]) cnt["neighbor cost equal to the best cost"]++;
            end
          end
        end
      end
    end
    cnt["write to the next half"] = env.fme.next_half_writes;
    cnt["fme owns both halves"]   = env.fme.both_owned;
    foreach (names[i]) begin
      $display("COVER %s: %0d", names[i], cnt[names[i]]);
      if (cnt[names[i]] == 0) fv_ut_report::error($sformatf("never exercised: %s", names[i]));
    end
  endfunction

  initial begin
    int first;
    fv_ut_report::set_name(UT_SENSOR != 0 ? "fv_rfn_sensor" : "fv_rfn_multicam");
    void'(rfnut_cfg(UT_SENSOR));
    env   = new(rif);
    rst_n = 1'b0;
    env.init();
    fork
      env.run();
    join_none
    repeat (5) @(posedge clk);
    #300ps;
    rst_n    = 1'b1;
    // Phase 1: random frames, random timing
    env.vary = 1'b1;
    env.random_rates();
    // The first four frames fix the kinds that random choice may miss: an I frame, a P frame
    // with zero motion and predictors (predictor windows dropped), a P frame with predictors far
    // outside the range (predictor candidates clamped) and a B frame
    env.gen.frame(FT_I, $urandom_range(1, MAX_WMB), $urandom_range(1, MAX_HMB), TEX_NOISE, 0, 0, 0);
    env.gen.frame(FT_P, $urandom_range(2, MAX_WMB), $urandom_range(2, MAX_HMB), TEX_SMOOTH, 0, 0,
                  0);
    env.gen.frame(FT_P, $urandom_range(1, MAX_WMB), $urandom_range(1, MAX_HMB), TEX_NOISE, 1, 1, 3);
    env.gen.frame(FT_B, $urandom_range(1, MAX_WMB), $urandom_range(1, MAX_HMB), TEX_SMOOTH, 2, 1,
                  1);
    // A P frame of the largest width and a B frame of the largest height of the configuration:
    // MB and region coordinates at the ends of their fields
    env.gen.frame(FT_P, CFG_MAX_WIDTH / 16, 1, TEX_SMOOTH, 3, 1, 2);
    env.gen.frame(FT_B, 1, CFG_MAX_HEIGHT / 16, TEX_SMOOTH, -1, 2, 2);
    for (int f = 4; f < RAND_FRAMES; f++) random_frame();
    // Reset in the middle of that traffic, asserted between clock edges
    while (env.fme.checked < RESET_AT) @(posedge clk);
    repeat ($urandom_range(0, 60)) @(posedge clk);
    #300ps;
    rst_n = 1'b0;
    repeat ($urandom_range(2, 6)) @(posedge clk);
    #300ps;
    rst_n = 1'b1;
    drain("random frames");
    $display("reset under traffic: %0d MBs discarded", env.discarded);
    if (env.resets != 1) fv_ut_report::error("the reset under traffic was not seen");
    coverage(env.trk.mbs.size());
    // Phase 2: ideal timing, one P and one B frame
    env.ideal();
    first = env.trk.mbs.size();
    env.gen.frame(FT_P, MEAS_WMB, MEAS_HMB, TEX_SMOOTH, 3, -2, 1);
    drain("P frame, ideal timing");
    measure("P", first, MEAS_WMB * MEAS_HMB);
    // Zero motion and zero predictors: the predictor window of most MBs is dropped
    first = env.trk.mbs.size();
    env.gen.frame(FT_P, MEAS_WMB, MEAS_HMB, TEX_SMOOTH, 0, 0, 0);
    drain("P frame, zero motion, ideal timing");
    measure("P (zero motion)", first, MEAS_WMB * MEAS_HMB);
    first = env.trk.mbs.size();
    env.gen.frame(FT_B, MEAS_WMB, MEAS_HMB, TEX_SMOOTH, 2, 1, 1);
    drain("B frame, ideal timing");
    measure("B", first, MEAS_WMB * MEAS_HMB);
    first = env.trk.mbs.size();
    env.gen.frame(FT_I, MEAS_WMB, MEAS_HMB, TEX_NOISE, 0, 0, 0);
    drain("I frame, ideal timing");
    measure("I", first, MEAS_WMB * MEAS_HMB);
    fv_ut_report::finish($sformatf(
                         "%0d MBs checked (%0d block reads), every header, entry, block and word",
                         env.fme.checked - env.discarded,
                         env.brd.requests
                         ));
  end
endmodule
