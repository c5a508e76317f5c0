// fv_fme_ut_test_byp: test of the bypass (doc/fme.rst, bypass; doc/algorithms-me.rst,
// delivered results and the fractional-search enable). Phase 1, random timing: frames with
// FME = 0 (I, P and B; flat, noise and smooth textures, global motions, predictors zero, near
// the motion, anywhere or far outside the range; a flat B frame without noise, where both
// lists' costs tie) and I frames with FME = 1 (an I MB always takes the bypass), with a reset
// in the middle of the traffic. Every FV_FMH header, FMB word and FMR entry is compared with
// the model's delivered results for FME_ON = 0, which the test also checks against a second
// computation from the FV_FMR entries by doc/fme.rst (bypass). Phase 2, ideal timing: a P, a B
// and an I frame; cycles per MB printed, every service time within the 28 cycles of doc/fme.rst
// (fractional cycles per MB) and every interval within the stage budget.
class fv_fme_ut_test_byp extends fv_fme_ut_test;
  localparam int RAND_FRAMES = 18;
  localparam int MAX_WMB = 5;
  localparam int MAX_HMB = 3;
  localparam int MEAS_WMB = 6;
  localparam int MEAS_HMB = 3;
  localparam int RESET_AT = 60;  // MBs checked before the reset under traffic

  function new(fv_fme_ut_env env);
    super.new(env);
  endfunction

  local function void random_frame();
    int r;
    int ft;
    int srx;
    int sry;
    r   = $urandom_range(0, 99);
    ft  = (r < 20) ? FT_I : ((r < 60) ? FT_P : FT_B);
    srx = (ft == FT_B) ? CFG_B_SR_X : CFG_P_SR_X;
    sry = (ft == FT_B) ? CFG_B_SR_Y : CFG_P_SR_Y;
    env.gen.frame(ft, (ft == FT_I) ? $urandom_range(0, 1) : 0, $urandom_range(1, MAX_WMB),
                  $urandom_range(1, MAX_HMB), $urandom_range(0, 2), $urandom_range(0, 2 * srx
                  ) - srx, $urandom_range(0, 2 * sry) - sry, $urandom_range(0, 3));
  endfunction

  // The model's bypass results against doc/fme.rst (bypass) computed from the FV_RFR entries
  local function void cross_check(int first);
    for (int i = first; i < env.trk.mbs.size(); i++) begin
      fv_fme_ut_mb mb;
      mb = env.trk.mbs[i];
      for (int p = 0; p < 9; p++) begin
        if (mb.fmr(p) !== mb.byp_fmr(p)) begin
          fv_ut_report::error($sformatf(
                              "%s entry %0d: model bypass result %s, doc/fme.rst bypass %s",
                              mb.describe(),
                              p,
                              fv_fme_ut_md::fmr_str(
                                mb.fmr(p)
                              ),
                              fv_fme_ut_md::fmr_str(
                                mb.byp_fmr(p)
                              )
                              ));
        end
      end
    end
  endfunction

  local function void cover_byp(int first, int last);
    cover_common(first, last);
    for (int i = first; i <= last; i++) begin
      fv_fme_ut_mb mb;
      mb = env.trk.mbs[i];
      cover_if("I MB of a frame with FME 1", mb.ft == FT_I && mb.frame.fme != 0);
      for (int p = 0; p < 9; p++) begin
        if (mb.luse != 0 && !mb.kept(p)) cover_add("entry outside the delivered types");
        if (mb.luse == 3 && mb.kept(p)) begin
          cover_if("B entry delivered from list 1", mb.cost[1][p] < mb.cost[0][p]);
          cover_if("B entry with equal list costs", mb.cost[1][p] == mb.cost[0][p]);
        end
      end
    end
  endfunction

  task run();
    int first;
    int n;
    int smx;
    // Phase 1: random frames, random timing
    env.vary = 1'b1;
    env.random_rates();
    // +fme_ideal: phase 1 under ideal timing too (to tell a timing case from a datapath case)
    if ($test$plusargs("fme_ideal")) env.ideal();
    env.gen.frame(FT_I, 0, $urandom_range(1, MAX_WMB), $urandom_range(1, MAX_HMB), TEX_NOISE, 0, 0,
                  0);
    env.gen.frame(FT_I, 1, $urandom_range(1, MAX_WMB), $urandom_range(1, MAX_HMB), TEX_SMOOTH, 0, 0,
                  0);
    env.gen.frame(FT_P, 0, $urandom_range(2, MAX_WMB), $urandom_range(2, MAX_HMB), TEX_SMOOTH, 0, 0,
                  0);
    env.gen.frame(FT_P, 0, $urandom_range(1, MAX_WMB), $urandom_range(1, MAX_HMB), TEX_NOISE, 1, 1,
                  3);
    env.gen.frame(FT_B, 0, $urandom_range(1, MAX_WMB), $urandom_range(1, MAX_HMB), TEX_SMOOTH, 2, 1,
                  1);
    env.gen.frame(FT_B, 0, $urandom_range(1, MAX_WMB), $urandom_range(1, MAX_HMB), TEX_FLAT, 0, 0,
                  0, 0);
    for (int f = 6; f < RAND_FRAMES; f++) random_frame();
    cross_check(0);
    reset_under_traffic(RESET_AT);
    drain("random frames");
    $display("reset under traffic: %0d MBs sent again", env.discarded);
    if (env.resets != 1) fv_ut_report::error("the reset under traffic was not seen");
    cover_byp(0, env.trk.mbs.size() - 1);
    cover_report();
    // Phase 2: ideal timing
    env.ideal();
    n = MEAS_WMB * MEAS_HMB;
    for (int k = 0; k < 3; k++) begin
      string what;
      int    ft;
      ft    = (k == 0) ? FT_P : ((k == 1) ? FT_B : FT_I);
      what  = (k == 0) ? "bypass P" : ((k == 1) ? "bypass B" : "bypass I");
      first = env.trk.mbs.size();
      env.gen.frame(ft, 0, MEAS_WMB, MEAS_HMB, (ft == FT_I) ? TEX_NOISE : TEX_SMOOTH, 2, -1, 1);
      cross_check(first);
      drain({what, ", ideal timing"});
      smx = measure(what, first, n);
      if (smx > UT_BYP_CYCLES) begin
        fv_ut_report::error($sformatf(
                            "%s: service time up to %0d cycles, above the %0d of doc/fme.rst",
                            what,
                            smx,
                            UT_BYP_CYCLES
                            ));
      end
    end
    fv_ut_report::finish(
      $sformatf("%0d MBs checked, every FV_FMH header, FMB word and FMR entry", env.md.checked));
  endtask
endclass
