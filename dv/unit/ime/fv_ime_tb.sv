// fv_ime_tb: unit test of the coarse integer search fv_ime (doc/ime.rst) with the parameters
// of the multi-camera configuration or, with FV_IME_UT_SENSOR, the sensor-node configuration,
// and the subsampled read latency FV_IME_UT_SRD_LAT (default 1). Phase 1: random frames (I, P,
// B; 1 to MAX_WMB by 1 to MAX_HMB MBs, so that MBs lie on every frame edge; level_idc values of
// the configuration, row QPs over 0 .. 51, belt offsets over -6 .. 6; flat, noise and smooth
// textures; predictors small, inside the window, large, at the 14-bit extremes and pointing
// out of the picture) under random timing on every interface: source gaps, predictor answers
// with FIN = 0 and re-queries after late write-backs, slow lease grants, refused subsampled
// reads and record back-pressure, with a reset in the middle of that traffic. Phase 2: one P,
// one B and one I frame under ideal timing; the cycles between records are printed and checked
// against the cycle count of doc/ime.rst and the 200-cycle stage budget (doc/architecture.rst,
// MB pipeline). Every record field is compared with the reference model over DPI-C, each
// center also with an implementation of the search-center text, and every request rule is
// checked (fv_ime_ut_srd, fv_ime_ut_nbr, fv_ime_ut_lease). Clamp coverage: each of the level,
// frame and belt clamps must move a center on each side of each component in P and in B
// frames; at multi-camera two frames (P, B) with belt tops set off the belt position rule make
// the level clamp decide vertical centers on both sides; BEST1 and BEST2 must tie on cost, and
// on cost and distance, in some lists. Cycle watchdog; random initial state.
module fv_ime_tb;
  import fv_ut_pkg::*;
  import fv_ime_ut_defs_pkg::*;
  import fv_ime_ut_pkg::*;

  localparam int WATCHDOG = 2000000;  // cycles
  localparam int STAGE_BUDGET = 200;  // cycles per MB (doc/architecture.rst, MB pipeline)
`ifdef FV_IME_UT_SENSOR
  localparam int RAND_FRAMES = 120;
  localparam int RESET_AT = 2500;  // records checked before the reset under traffic
  localparam int MAX_WMB = 22;
  localparam int MAX_HMB = 6;
  localparam int FAST_WMB = 8;
  localparam int FAST_HMB = 4;
`else
  localparam int RAND_FRAMES = 72;
  localparam int RESET_AT = 1000;
  localparam int MAX_WMB = 9;
  localparam int MAX_HMB = 9;
  localparam int FAST_WMB = 6;
  localparam int FAST_HMB = 4;
`endif

  logic clk;
  logic rst_n;

  fv_ime_if iif (
    .clk  (clk),
    .rst_n(rst_n)
  );

  fv_ime #(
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
    .FME_EN          (CFG_FME_EN),
    .SRD_LAT         (UT_SRD_LAT)
  ) u_dut (
    .clk                (clk),
    .rst_n              (rst_n),
    .sch_ftab           (iif.ftab),
    .sch_ftab_vld       (iif.ftab_vld),
    .src_ime_mb_valid   (iif.mb_valid),
    .src_ime_mb_ready   (iif.mb_ready),
    .src_ime_mb_data    (iif.mb_data),
    .nbr_sb_me_nxt      (iif.sb_me_nxt),
    .ime_nbr_pq_valid   (iif.pq_valid),
    .ime_nbr_pq_ready   (iif.pq_ready),
    .ime_nbr_pq_data    (iif.pq_data),
    .ime_nbr_pr_valid   (iif.pr_valid),
    .ime_nbr_pr_ready   (iif.pr_ready),
    .ime_nbr_pr_data    (iif.pr_data),
    .ime_rfc_lease_valid(iif.lease_valid),
    .ime_rfc_lease_ready(iif.lease_ready),
    .ime_rfc_lease_data (iif.lease_data),
    .ime_rfc_srd_valid  (iif.srd_valid),
    .ime_rfc_srd_ready  (iif.srd_ready),
    .ime_rfc_srd_data   (iif.srd_data),
    .ime_rfc_srd_rvalid (iif.srd_rvalid),
    .ime_rfc_srd_rdata  (iif.srd_rdata),
    .ime_rfn_rec_valid  (iif.rec_valid),
    .ime_rfn_rec_ready  (iif.rec_ready),
    .ime_rfn_rec_data   (iif.rec_data)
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

  function automatic int pick_type();
    int r;
    r = $urandom_range(0, 99);
    if (r < 15) return FT_I;
    if (r < 58) return FT_P;
    return FT_B;
  endfunction

  // Frame size: mostly random, with single-row, single-column and one-MB frames
  function automatic void pick_size(output int w, output int h);
    case ($urandom_range(
      0, 7
    ))
      0: begin
        w = 1;
        h = $urandom_range(1, MAX_HMB);
      end
      1: begin
        w = $urandom_range(1, MAX_WMB);
        h = 1;
      end
      2: begin
        w = MAX_WMB;
        h = MAX_HMB;
      end
      default: begin
        w = $urandom_range(2, MAX_WMB);
        h = $urandom_range(2, MAX_HMB);
      end
    endcase
  endfunction

  initial begin
    fv_ime_ut_env   env;
    fv_ime_ut_cov   cov;
    fv_ime_ut_gen   gen;
    fv_ime_ut_frame f;
    int             w;
    int             h;
    int             ph1_records;
    bit             ran         [3];
    string          miss;
    string          name;
    name = (UT_SENSOR != 0) ? "fv_ime_sensor" : "fv_ime_multicam";
    if (UT_SRD_LAT != 1) name = $sformatf("%s_lat%0d", name, UT_SRD_LAT);
    fv_ut_report::set_name(name);
    void'(imeut_cfg(UT_SENSOR));
    env = new(iif);
    cov = new();
    gen = new(cov);
    env.timing_random();
    env.init();
    fork
      env.run();
    join_none
    // A real falling edge at the start lets the asynchronous reset act on the random state
    rst_n = 1'b1;
    #100ps;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    // Phase 1: random frames under random timing; the first frames of P and B fix the clamp
    // cases that random predictors hit rarely (extreme predictors, full-size frames)
    for (int i = 0; i < RAND_FRAMES; i++) begin
      int ft;
      int mode;
      ft   = (i < 6) ? ((i % 2 == 0) ? FT_P : FT_B) : pick_type();
      mode = (i < 6) ? 5 : -1;
      if (i < 6) begin
        w = MAX_WMB;
        h = MAX_HMB;
      end else begin
        pick_size(w, h);
      end
      ran[ft]        = 1'b1;
      gen.level_case = UT_SENSOR == 0 && (i == 6 || i == 7);
      if (gen.level_case) begin
        ft = (i == 6) ? FT_P : FT_B;
        w  = 3;
        h  = 16;
      end
      f              = gen.make(i % FV_TAG_N, ft, w, h, -1, mode);
      gen.level_case = 1'b0;
      env.seq.add(f);
    end
    // Reset in the middle of that traffic, asserted between clock edges
    while (env.rfn.records < RESET_AT || env.trk.acc_q.size() < 2) @(posedge clk);
    repeat ($urandom_range(0, 40)) @(posedge clk);
    #300ps;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    do @(posedge clk); while (!env.idle());
    ph1_records = env.rfn.records;
    // Phase 2: ideal timing, cycle count
    repeat (20) @(posedge clk);
    env.timing_ideal();
    env.seq.add(gen.make(0, FT_P, FAST_WMB, FAST_HMB, TEX_NOISE, 5));
    env.seq.add(gen.make(1, FT_B, FAST_WMB, FAST_HMB, TEX_SMOOTH, 5));
    env.seq.add(gen.make(2, FT_I, FAST_WMB, FAST_HMB, TEX_NOISE, 5));
    do @(posedge clk); while (!env.idle());
    repeat (20) @(posedge clk);
    // Results
    for (int k = 0; k < 2; k++) begin
      real avg;
      if (env.rfn.meas_n[k] == 0) begin
        fv_ut_report::error($sformatf("no %s interval measured", (k != 0) ? "B" : "P"));
        continue;
      end
      avg = real'(env.rfn.meas_sum[k]) / real'(env.rfn.meas_n[k]);
      $display("%s: %s MBs: %0.1f cycles per MB (min %0d, max %0d, %0d intervals), %s %0d, %s %0d",
               name, (k != 0) ? "B" : "P", avg, env.rfn.meas_min[k], env.rfn.meas_max[k],
               env.rfn.meas_n[k], "doc/ime.rst count", fv_ime_ut_rfn::count(k == 1),
               "stage budget", STAGE_BUDGET);
      if (env.rfn.meas_max[k] > STAGE_BUDGET) begin
        fv_ut_report::error($sformatf(
                            "%s MB interval %0d exceeds the %0d-cycle stage budget",
                            (k != 0) ? "B" : "P",
                            env.rfn.meas_max[k],
                            STAGE_BUDGET
                            ));
      end
      if (env.rfn.meas_bad[k] != 0) begin
        fv_ut_report::error($sformatf(
                            "%0d %s MB intervals differ from the count %0d of doc/ime.rst",
                            env.rfn.meas_bad[k],
                            (k != 0) ? "B" : "P",
                            fv_ime_ut_rfn::count(
                              k == 1
                            )
                            ));
      end
    end
    if (env.rfn.meas_n[2] == 0) begin
      fv_ut_report::error("no I interval measured");
    end else begin
      $display("%s: I MBs: %0.1f cycles per MB (min %0d, max %0d), doc/ime.rst 3", name,
               real'(env.rfn.meas_sum[2]) / real'(env.rfn.meas_n[2]), env.rfn.meas_min[2],
               env.rfn.meas_max[2]);
      if (env.rfn.meas_bad[2] != 0) begin
        fv_ut_report::error($sformatf("%0d I MB intervals differ from 3 cycles", env.rfn.meas_bad[2]
                            ));
      end
    end
    miss = cov.missing(ran[FT_P], ran[FT_B]);
    if (miss != "") fv_ut_report::error({"clamp cases never hit:", miss});
    if (UT_SENSOR == 0 && (cov.vis[0][0] == 0 || cov.vis[0][1] == 0 || cov.vis[1][0] == 0 ||
                           cov.vis[1][1] == 0)) begin
      fv_ut_report::error("the level clamp decided no vertical center on some side");
    end
    $display("%s: clamps (lo x / hi x / lo y / hi y) %s", name, cov.summary());
    if (env.nbr.fin0 == 0 || env.nbr.requeries == 0) begin
      fv_ut_report::error("no predictor answer with FIN = 0 and no re-query");
    end
    if (env.rfn.ties_cost == 0 || env.rfn.ties_dist == 0) begin
      fv_ut_report::error($sformatf(
                          "tie-breaks not exercised: %0d cost ties, %0d distance ties",
                          env.rfn.ties_cost,
                          env.rfn.ties_dist
                          ));
    end
    if (env.resets != 1 || env.flushed == 0) begin
      fv_ut_report::error($sformatf("%0d resets found %0d MBs in flight", env.resets, env.flushed));
    end
    if (env.rfn.records != env.seq.mbs_accepted - env.flushed) begin
      fv_ut_report::error($sformatf(
                          "%0d MBs accepted, %0d discarded by the reset, %0d records",
                          env.seq.mbs_accepted,
                          env.flushed,
                          env.rfn.records
                          ));
    end
    if (env.lease.grants == 0 || env.srd.requests == 0) fv_ut_report::error("no search ran");
    fv_ut_report::finish($sformatf(
                         {
                           "%s: %0d frames, %0d records (%0d random-timing), %0d centers, ",
                           "%0d subsampled reads (%0d filler elements), %0d predictor queries ",
                           "(%0d FIN = 0, %0d re-queries), %0d leases (at most %0d held), ",
                           "textures flat/noise/smooth %0d/%0d/%0d, BEST1/BEST2 cost ties %0d ",
                           "(%0d also at equal distance), %0d MBs discarded by the reset"
                         },
                         name,
                         gen.frames,
                         env.rfn.records,
                         ph1_records,
                         cov.centers,
                         env.srd.requests,
                         env.srd.filler_elems,
                         env.nbr.queries,
                         env.nbr.fin0,
                         env.nbr.requeries,
                         env.lease.grants,
                         env.lease.max_held,
                         gen.tex_count[0],
                         gen.tex_count[1],
                         gen.tex_count[2],
                         env.rfn.ties_cost,
                         env.rfn.ties_dist,
                         env.flushed
                         ));
  end
endmodule
