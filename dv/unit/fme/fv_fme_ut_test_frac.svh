// fv_fme_ut_test_frac: test of the fractional path (doc/fme.rst, fractional search;
// doc/algorithms-me.rst, fractional search, bi-prediction, delivered results). Phase 1, random
// timing: P frames with FME = 1 (smooth, noise and flat textures, global motions, all predictor
// kinds) and one with FME = 0, an I frame with FME = 1 (its MBs take the bypass), then B frames
// with FME = 1 and one with FME = 0, with a reset in the middle of the traffic; every FV_FMH
// header, FMB word and FMR entry (VLD, PD, both MVs, COST) is compared with the model's delivered
// results for the frame's FME_ON. Phase 2, ideal timing: a P and a B frame; cycles per MB printed,
// every service time within the figures of doc/fme.rst (fractional cycles per MB) and every
// interval within the stage budget.
class fv_fme_ut_test_frac extends fv_fme_ut_test;
  localparam int P_FRAMES = 6;
  localparam int B_FRAMES = 6;
  localparam int MAX_WMB = 4;
  localparam int MAX_HMB = 3;
  localparam int MEAS_WMB = 6;
  localparam int MEAS_HMB = 3;
  localparam int RESET_AT = 30;  // MBs checked before the reset under traffic
  localparam int TIE_TRIES = 3000;  // pictures searched for a direction tie

  function new(fv_fme_ut_env env);
    super.new(env);
  endfunction

  local function void random_frame(int ft);
    int srx;
    int sry;
    srx = (ft == FT_B) ? CFG_B_SR_X : CFG_P_SR_X;
    sry = (ft == FT_B) ? CFG_B_SR_Y : CFG_P_SR_Y;
    env.gen.frame(ft, 1, $urandom_range(1, MAX_WMB), $urandom_range(1, MAX_HMB), $urandom_range(0, 2
                  ), $urandom_range(0, 2 * srx) - srx, $urandom_range(0, 2 * sry) - sry,
                  $urandom_range(0, 3));
  endfunction

  // Tie kinds of the direction decision of a B partition (doc/algorithms-me.rst,
  // bi-prediction: equal costs go to L0, then L1, then Bi), from the model's costs
  static function int tie_kind(int c0, int c1, int cb);
    if (c0 == c1 && c0 <= cb) return 1;
    if (c1 == cb && c1 < c0) return 2;
    if (c0 == cb && c0 < c1) return 3;
    return 0;
  endfunction

  // Searches 2 x 2-MB B pictures (zero predictors, fixed QP) with the model for one with a
  // partition whose costs tie as `kind` (2: CF(L1) = COST_BI below CF(L0); 3: CF(L0) = COST_BI
  // below CF(L1)), which random pictures rarely give, and adds it as a frame with FME = 1. A
  // search without a hit is an error: the tie rule would go unchecked.
  local function void tie_frame(int kind);
    for (int s = 1; s <= TIE_TRIES; s++) begin
      int tex;
      int level;
      int dx;
      int dy;
      int noise;
      int qp;
      tex   = s % 3;
      level = $urandom_range(0, 255);
      dx    = $urandom_range(0, 4) - 2;
      dy    = $urandom_range(0, 2) - 1;
      noise = $urandom_range(0, 3);
      qp    = $urandom_range(0, 51);
      if (fmeut_frame(32, 32, tex, level, dx, dy, noise, s) != 0) begin
        fv_ut_report::fail("fmeut_frame refused a frame");
      end
      for (int m = 0; m < 4; m++) begin
        int bt;
        bt = env.gen.belt_top(FT_B, m / 2);
        if (fmeut_search(1, m % 2, m / 2, qp, UT_LEVEL, 0, 0, 0, 0, bt, bt, 1) != 0) begin
          fv_ut_report::fail("fmeut_search refused an MB");
        end
        for (int p = 0; p < 9; p++) begin
          if (fmeut_get(
              20, 0, p, 0
            ) != 0 && tie_kind(
              fmeut_get(25, 0, p, 0), fmeut_get(25, 1, p, 0), fmeut_get(28, 0, p, 0)
            ) == kind) begin
            $display("tie kind %0d: picture %0d, MB %0d, PIDX %0d, CF %0d %0d, COST_BI %0d", kind,
                     s, m, p, fmeut_get(25, 0, p, 0), fmeut_get(25, 1, p, 0), fmeut_get(28, 0, p, 0
                     ));
            env.gen.frame(FT_B, 1, 2, 2, tex, dx, dy, 0, noise, s, level, qp);
            return;
          end
        end
      end
    end
    fv_ut_report::error($sformatf(
                        "no B picture with a tie of kind %0d in %0d tries", kind, TIE_TRIES));
  endfunction

  local function void cover_frac(int first, int last);
    cover_common(first, last);
    for (int i = first; i <= last; i++) begin
      fv_fme_ut_mb mb;
      mb = env.trk.mbs[i];
      cover_if("P or B MB of a frame with FME 0", mb.ft != FT_I && mb.frame.fme == 0);
      cover_if("I MB of a frame with FME 1", mb.ft == FT_I && mb.frame.fme != 0);
      for (int p = 0; p < 9; p++) begin
        if (mb.luse != 0 && mb.dvld[p] != 0) begin
          for (int l = 0; l < FV_NLIST; l++) begin
            if (mb.luse[l]) begin
              cover_if("integer candidate chosen", mb.fcand[l][p] == 0);
              cover_if("half-pel candidate chosen", mb.fcand[l][p] > 0 && mb.fcand[l][p] < 5);
              cover_if("quarter-pel candidate chosen", mb.fcand[l][p] >= 5);
            end
          end
          for (int k = 0; k < 8; k++) begin
            cover_if("unavailable neighbor cost", mb.nc[0][p][k] == int'(FV_COST_MAX));
          end
          if (mb.luse == 3) begin
            int t;
            t = tie_kind(mb.fcost[0][p], mb.fcost[1][p], mb.bcost[p]);
            cover_if("B tie CF(L0) = CF(L1)", t == 1);
            cover_if("B tie CF(L1) = COST_BI", t == 2);
            cover_if("B tie CF(L0) = COST_BI", t == 3);
            cover_if("B direction L0", mb.dpd[p] == int'(FV_PD_L0));
            cover_if("B direction L1", mb.dpd[p] == int'(FV_PD_L1));
            cover_if("B direction Bi", mb.dpd[p] == int'(FV_PD_BI));
          end
        end
      end
    end
  endfunction

  task run();
    int first;
    int n;
    int smx;
    // Phase 1: P then B frames, random timing
    env.vary = 1'b1;
    env.random_rates();
    // +fme_ideal: phase 1 under ideal timing too (to tell a timing case from a datapath case)
    if ($test$plusargs("fme_ideal")) env.ideal();
    env.gen.frame(FT_P, 1, $urandom_range(2, MAX_WMB), $urandom_range(2, MAX_HMB), TEX_SMOOTH, 1, 1,
                  1);
    env.gen.frame(FT_P, 1, $urandom_range(1, MAX_WMB), $urandom_range(1, MAX_HMB), TEX_NOISE, 0, 0,
                  3);
    for (int f = 2; f < P_FRAMES; f++) random_frame(FT_P);
    // A P frame with FME = 0 between frames with FME = 1: the enable follows each MB's tag
    env.gen.frame(FT_P, 0, $urandom_range(1, MAX_WMB), $urandom_range(1, MAX_HMB), TEX_SMOOTH, 1, 0,
                  1);
    // An I MB takes the bypass whatever the frame's FME bit (doc/fme.rst, FME_ON)
    env.gen.frame(FT_I, 1, $urandom_range(1, MAX_WMB), $urandom_range(1, MAX_HMB), TEX_NOISE, 0, 0,
                  0);
    env.gen.frame(FT_B, 1, $urandom_range(1, MAX_WMB), $urandom_range(1, MAX_HMB), TEX_SMOOTH, 2, 1,
                  1);
    env.gen.frame(FT_B, 0, $urandom_range(1, MAX_WMB), $urandom_range(1, MAX_HMB), TEX_NOISE, 1, 1,
                  2);
    for (int f = 2; f < B_FRAMES; f++) random_frame(FT_B);
    // Direction ties: a flat B picture without noise (CF(L0) = CF(L1)) and two searched ones
    env.gen.frame(FT_B, 1, $urandom_range(1, MAX_WMB), $urandom_range(1, MAX_HMB), TEX_FLAT, 0, 0,
                  0, 0);
    tie_frame(2);
    tie_frame(3);
    reset_under_traffic(RESET_AT);
    drain("P and B frames, random timing");
    $display("reset under traffic: %0d MBs sent again", env.discarded);
    if (env.resets != 1) fv_ut_report::error("the reset under traffic was not seen");
    cover_frac(0, env.trk.mbs.size() - 1);
    cover_report();
    // Phase 2: ideal timing
    env.ideal();
    n = MEAS_WMB * MEAS_HMB;
    for (int k = 0; k < 2; k++) begin
      string what;
      int    ft;
      int    ref_cyc;
      ft      = (k == 0) ? FT_P : FT_B;
      what    = (k == 0) ? "fractional P" : "fractional B";
      ref_cyc = (k == 0) ? UT_FRAC_P_CYCLES : UT_FRAC_B_CYCLES;
      first   = env.trk.mbs.size();
      env.gen.frame(ft, 1, MEAS_WMB, MEAS_HMB, TEX_SMOOTH, 1, -1, 1);
      drain({what, ", ideal timing"});
      smx = measure(what, first, n);
      if (smx > ref_cyc) begin
        fv_ut_report::error(
          $sformatf(
          "%s: service time up to %0d cycles, above the %0d of doc/fme.rst", what, smx, ref_cyc));
      end
    end
    fv_ut_report::finish(
      $sformatf("%0d MBs checked, every FV_FMH header, FMB word and FMR entry", env.md.checked));
  endtask
endclass
