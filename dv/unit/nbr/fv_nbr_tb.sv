// fv_nbr_tb: unit test of the neighbor-context unit fv_nbr (doc/nbr.rst), multi-camera
// parameters or, with FV_NBR_UT_SENSOR, sensor-node; fv_nbr_chk and the common-cell checkers
// bound. Phase 1, random timing (fv_nbr_ut_env): I, P and B frames with one-row, one-group and
// whole-frame slices in the configuration's coding order, back to back on the four tags; B
// frames on the colocated records written by an earlier I or P frame, or on random records; a
// P and a B frame aborted (the memory drops their later requests); a best-effort P and B frame
// preempted at a group boundary (two runs, a real-time frame between them); a frame of the
// largest width; then a reset under traffic. The ime, md and tq clients run as concurrent
// threads with the scoreboard waits and write back random decisions. Every response,
// colocated request and record, counter change, motion report and run-done event is checked
// against the reference model over DPI-C (fv_nbr_ut_dpi.cpp) or the testbench's records; every
// stimulus kind of coverage() must occur. Phase 2, ideal timing: an I, a P and a B frame
// alone; cycles per MB (frame start to its last coding-final write-back) are printed and
// checked against the 200-cycle stage budget (doc/architecture.rst, MB pipeline): the figure
// of this testbench's client chain, an upper bound of nbr's share. Response latencies per
// query kind are printed. +fv_break=<kind> or all (fv_nbr_ut_brk): deliberate faults that the
// checks must catch. Cycle watchdog; random initial state from the build and run flags.
module fv_nbr_tb;
  import fv_ut_pkg::*;
  import fv_nbr_ut_defs_pkg::*;
  import fv_nbr_ut_pkg::*;

  localparam int WATCHDOG = 3000000;  // cycles
  localparam int RAND_FRAMES = 10;
  localparam int MAX_WMB = (FV_MAX_MBW < 12) ? FV_MAX_MBW : 12;
  localparam int MAX_HMB = 9;
  localparam int MEAS_WMB = (FV_MAX_MBW < 16) ? FV_MAX_MBW : 16;
  localparam int MEAS_HMB = 8;
  localparam int RESET_AT = 40;  // MBs through tq before the reset under traffic

  logic         clk;
  logic         rst_n;
  fv_nbr_ut_env env;
  int           nframes;
  int           combo   [string];

  fv_nbr_if nif (
    .clk  (clk),
    .rst_n(rst_n)
  );

  fv_nbr #(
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
    .FRAMES_IN_FLIGHT(CFG_FRAMES_IN_FLIGHT)
  ) u_dut (
    .clk               (clk),
    .rst_n             (rst_n),
    .sch_ftab          (nif.ftab),
    .sch_ftab_vld      (nif.ftab_vld),
    .sch_nbr_mbc_valid (nif.mbc_valid),
    .sch_nbr_mbc_ready (nif.mbc_ready),
    .sch_nbr_mbc_data  (nif.mbc_data),
    .ime_nbr_pq_valid  (nif.pq_valid),
    .ime_nbr_pq_ready  (nif.pq_ready),
    .ime_nbr_pq_data   (nif.pq_data),
    .ime_nbr_pr_valid  (nif.pr_valid),
    .ime_nbr_pr_ready  (nif.pr_ready),
    .ime_nbr_pr_data   (nif.pr_data),
    .md_nbr_cq_valid   (nif.cq_valid),
    .md_nbr_cq_ready   (nif.cq_ready),
    .md_nbr_cq_data    (nif.cq_data),
    .md_nbr_cr_valid   (nif.cr_valid),
    .md_nbr_cr_ready   (nif.cr_ready),
    .md_nbr_cr_data    (nif.cr_data),
    .md_nbr_mq_valid   (nif.mq_valid),
    .md_nbr_mq_ready   (nif.mq_ready),
    .md_nbr_mq_data    (nif.mq_data),
    .md_nbr_mr_valid   (nif.mr_valid),
    .md_nbr_mr_ready   (nif.mr_ready),
    .md_nbr_mr_data    (nif.mr_data),
    .tq_nbr_nq_valid   (nif.nq_valid),
    .tq_nbr_nq_ready   (nif.nq_ready),
    .tq_nbr_nq_data    (nif.nq_data),
    .tq_nbr_nr_valid   (nif.nr_valid),
    .tq_nbr_nr_ready   (nif.nr_ready),
    .tq_nbr_nr_data    (nif.nr_data),
    .md_nbr_wm_valid   (nif.wm_valid),
    .md_nbr_wm_ready   (nif.wm_ready),
    .md_nbr_wm_data    (nif.wm_data),
    .tq_nbr_wc_valid   (nif.wc_valid),
    .tq_nbr_wc_ready   (nif.wc_ready),
    .tq_nbr_wc_data    (nif.wc_data),
    .nbr_sb_me_nxt     (nif.sb_me),
    .nbr_sb_cf_nxt     (nif.sb_cf),
    .nbr_sch_mot_valid (nif.mot_valid),
    .nbr_sch_mot_data  (nif.mot_data),
    .nbr_sch_done_valid(nif.done_valid),
    .nbr_sch_done_tag  (nif.done_tag),
    .colr_mem_ar_valid (nif.ar_valid),
    .colr_mem_ar_ready (nif.ar_ready),
    .colr_mem_ar_data  (nif.ar_data),
    .mem_colr_r_valid  (nif.r_valid),
    .mem_colr_r_ready  (nif.r_ready),
    .mem_colr_r_data   (nif.r_data),
    .mem_colr_r_last   (nif.r_last),
    .mem_colr_r_resp   (nif.r_resp),
    .colw_mem_aw_valid (nif.aw_valid),
    .colw_mem_aw_ready (nif.aw_ready),
    .colw_mem_aw_data  (nif.aw_data),
    .colw_mem_w_valid  (nif.w_valid),
    .colw_mem_w_ready  (nif.w_ready),
    .colw_mem_w_data   (nif.w_data),
    .colw_mem_w_strb   (nif.w_strb),
    .colw_mem_w_last   (nif.w_last),
    .mem_colw_b_valid  (nif.b_valid),
    .mem_colw_b_resp   (nif.b_resp)
  );

  // 500 MHz core clock
  initial begin
    clk = 1'b0;
    forever #1ns clk = ~clk;
  end

  // Cycle watchdog
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    fv_ut_report::fail($sformatf(
                       {
                         "watchdog expired: %0d of %0d MBs through tq, %0d of %0d frames ",
                         "submitted retired"
                       },
                       env.trk.tq_next,
                       env.trk.pipe.size(),
                       count_retired(),
                       env.trk.frames.size()
                       ));
  end

  function automatic int count_retired();
    int n;
    n = 0;
    foreach (env.trk.frames[i]) if (env.trk.frames[i].retired) n++;
    return n;
  endfunction

  // Latest I or P frame submitted and not aborted, or null
  function automatic fv_nbr_ut_frame last_ref();
    for (int i = env.trk.frames.size() - 1; i >= 0; i--) begin
      if (env.trk.frames[i].ft != FT_B && env.trk.frames[i].abort_at < 0 &&
          !env.trk.frames[i].abandoned) begin
        return env.trk.frames[i];
      end
    end
    return null;
  endfunction

  // Submits a frame: colocated bases (a distinct 1 MB area per frame), B frames read the area
  // of the latest I or P frame (same size) when from_ref is set and one exists, else random
  // records preloaded into the memory model
  function automatic fv_nbr_ut_frame submit(int ft, int wmb, int hmb, int slh, bit from_ref,
                                            int abort_at);
    fv_nbr_ut_frame f;
    fv_nbr_ut_frame r;
    longint         hi;
    r = (ft == FT_B && from_ref) ? last_ref() : null;
    if (r != null) begin
      wmb = r.wmb;
      hmb = r.hmb;
    end
    f           = new(nframes, ft, wmb, hmb, slh, $urandom_range(0, CFG_NUM_CH - 1));
    hi          = longint'($urandom_range(0, 255)) << 32;
    f.colw_base = hi + (longint'(2 * nframes + 1) << 20);
    f.colr_base = hi + (longint'(2 * nframes + 2) << 20);
    if (r != null) begin
      f.colr_base      = r.colw_base;
      f.col_from_frame = 1'b1;
    end else if (ft == FT_B) begin
      env.mem.preload(f.colr_base, wmb, hmb);
    end
    f.abort_at = abort_at;
    f.build();
    env.trk.frames.push_back(f);
    nframes++;
    combo[$sformatf("%s frame, %s slices", ft_name(ft), slh_name(slh))]++;
    return f;
  endfunction

  // A best-effort frame preempted at a group boundary: groups 0 .. k - 1 as one run, a
  // real-time frame, then groups k .. as a second run on another tag (doc/sched.rst, run end;
  // doc/nbr.rst, storage: neighbors never cross a run)
  function automatic void submit_preempted(int ft, int wmb, int hmb, int slh);
    fv_nbr_ut_frame f;
    fv_nbr_ut_frame g;
    int             k;
    k           = $urandom_range(1, (hmb - 1) / CFG_GROUP_ROWS);
    f           = new(nframes, ft, wmb, hmb, slh, $urandom_range(0, CFG_NUM_CH - 1));
    g           = new(nframes + 1, ft, wmb, hmb, slh, f.ch);
    f.grp_hi    = k - 1;
    g.grp_lo    = k;
    f.colw_base = longint'(2 * nframes + 1) << 20;
    f.colr_base = longint'(2 * nframes + 2) << 20;
    g.colw_base = f.colw_base;
    g.colr_base = f.colr_base;
    if (ft == FT_B) env.mem.preload(f.colr_base, wmb, hmb);
    f.build();
    g.build();
    env.trk.frames.push_back(f);
    nframes += 2;
    void'(submit(FT_P, $urandom_range(1, MAX_WMB), $urandom_range(1, MAX_HMB), SLH_FRAME, 0, -1));
    env.trk.frames.push_back(g);
    combo[$sformatf("%s frame preempted", ft_name(ft))]++;
  endfunction

  function automatic void random_frame();
    int ft;
    int r;
    r  = $urandom_range(0, 99);
    ft = (r < 20) ? FT_I : ((r < 60) ? FT_P : FT_B);
    void'(submit(
      ft,
      $urandom_range(
        1, MAX_WMB
      ),
      $urandom_range(
        1, MAX_HMB
      ),
      $urandom_range(
        0, 2
      ),
      $urandom_range(
        0, 1
      ) != 0,
      -1
    ));
  endfunction

  task automatic drain(string what);
    while (!env.done()) @(posedge clk);
    $display("[%0t] %s: %0d MBs through tq, %0d frames retired", $time, what, env.trk.tq_next,
             count_retired());
  endtask

  // Cycles per MB of a frame run alone with ideal timing: from the cycle its table entry is
  // valid to its last coding-final write-back
  function automatic void measure(fv_nbr_ut_frame f);
    real cpm;
    cpm = real'(f.mbs[f.mbs.size()-1].wc_cyc - f.start_cyc) / real'(f.mbs.size());
    $display("CYCLES %s: %0d MBs, %0.1f cycles per MB", f.describe(), f.mbs.size(), cpm);
    if (cpm > real'(UT_STAGE_BUDGET)) begin
      fv_ut_report::error($sformatf(
                          "%s: %0.1f cycles per MB, above the %0d-cycle stage budget",
                          f.describe(),
                          cpm,
                          UT_STAGE_BUDGET
                          ));
    end
  endfunction

  // Stimulus coverage of the random phase: every kind must occur, otherwise a check it feeds
  // did not run
  function automatic void coverage();
    int    cnt  [string];
    string names[$];
    foreach (combo[k]) names.push_back(k);
    foreach (combo[k]) cnt[k] = combo[k];
    cnt["ME-final write-back within 4 cycles of the previous"] = env.md.wm_close;
    cnt["coding-final write-back within 4 cycles of the previous"] = env.tq.wc_close;
    cnt["cycle checked in reset"] = env.mon.reset_checks;
    cnt["FIN = 0 predictor answer"] = env.ime.fin0;
    cnt["non-zero P_Skip MV"] = env.md.skmv_nz;
    cnt["colZeroFlag quadrant"] = env.md.colzero;
    cnt["coding-final I_PCM"] = env.tq.pcm_sent;
    cnt["dropped colocated request"] = env.mem.drops;
    cnt["MVP query 16x16"] = env.md.pts.exists(0) ? env.md.pts[0] : 0;
    cnt["MVP query 16x8"] = env.md.pts.exists(1) ? env.md.pts[1] : 0;
    cnt["MVP query 8x16"] = env.md.pts.exists(2) ? env.md.pts[2] : 0;
    cnt["MVP query 8x8"] = env.md.pts.exists(3) ? env.md.pts[3] : 0;
    for (int k = 0; k <= int'(FV_MBK_B_INTER); k++) begin
      string n;
      n      = $sformatf("ME-final kind %0d", k);
      cnt[n] = env.md.kinds.exists(k) ? env.md.kinds[k] : 0;
    end
    names = '{};
    foreach (cnt[k]) names.push_back(k);
    if (combo.num() != 11) begin
      fv_ut_report::error(
        $sformatf(
        "%0d of the 11 frame kinds (type and slice height; preempted P, B) ran", combo.num()));
    end
    foreach (names[i]) begin
      $display("COVER %s: %0d", names[i], cnt[names[i]]);
      if (cnt[names[i]] == 0) fv_ut_report::error($sformatf("never exercised: %s", names[i]));
    end
  endfunction

  initial begin
    int             ft_list [9];
    int             slh_list[9];
    int             order   [9];
    fv_nbr_ut_frame f;
    int             first;
    fv_ut_report::set_name(UT_SENSOR != 0 ? "fv_nbr_sensor" : "fv_nbr_multicam");
    void'(nbrut_cfg(UT_SENSOR));
    fv_nbr_ut_brk::init();
    env   = new(nif);
    // Reset with a falling edge before the first clock edge
    rst_n = 1'b1;
    #100ps;
    rst_n = 1'b0;
    env.init();
    env.run();
    repeat (5) @(posedge clk);
    #300ps;
    rst_n    = 1'b1;
    // Phase 1: random timing
    env.vary = 1'b1;
    env.random_rates();
    // Every frame type with every slice height, in random order; B frames alternately on the
    // records of the frame before and on random records
    foreach (order[i]) begin
      order[i]    = i;
      ft_list[i]  = i / 3;
      slh_list[i] = i % 3;
    end
    order.shuffle();
    void'(submit(FT_P, $urandom_range(2, MAX_WMB), $urandom_range(2, MAX_HMB), SLH_FRAME, 0, -1));
    foreach (order[i]) begin
      int ft;
      ft = (ft_list[order[i]] == 0) ? FT_I : ((ft_list[order[i]] == 1) ? FT_P : FT_B);
      void'(submit(
        ft,
        $urandom_range(
          1, MAX_WMB
        ),
        $urandom_range(
          1, MAX_HMB
        ),
        slh_list[order[i]],
        i % 2 != 0,
        -1
      ));
    end
    // Aborted frames: a P frame and a B frame on random records
    f = submit(FT_P, MAX_WMB, MAX_HMB, $urandom_range(0, 2), 0, $urandom_range(10, 40));
    void'(submit(FT_B, MAX_WMB, MAX_HMB, $urandom_range(0, 2), 0, $urandom_range(10, 40)));
    // Best-effort P and B frames preempted at a group boundary, then a B frame on the records
    // of both runs of the P frame
    submit_preempted(FT_P, MAX_WMB, MAX_HMB, $urandom_range(0, 1));
    void'(submit(FT_B, 1, 1, $urandom_range(0, 2), 1, -1));
    submit_preempted(FT_B, MAX_WMB, MAX_HMB, $urandom_range(0, 1));
    // Frames one MB wide (consecutive write-backs of one column) and one MB high
    void'(submit(FT_I, 1, MAX_HMB, SLH_ROW, 0, -1));
    void'(submit(FT_P, 1, MAX_HMB, SLH_ROW, 0, -1));
    void'(submit(FT_B, 1, 1, SLH_ROW, 1, -1));
    void'(submit(FT_P, 1, 2 * MAX_HMB, SLH_ROW, 0, -1));
    void'(submit(FT_P, MAX_WMB, 1, SLH_FRAME, 0, -1));
    // The largest width, then a B frame on its records
    void'(submit(FT_P, FV_MAX_MBW, (UT_SENSOR != 0) ? FV_MAX_MBH : 2, $urandom_range(0, 2), 0, -1));
    void'(submit(FT_B, 1, 1, $urandom_range(0, 2), 1, -1));
    for (int i = 0; i < RAND_FRAMES; i++) random_frame();
    drain("random timing");
    coverage();
    // Reset under traffic: four frames, a reset (asserted between clock edges) once RESET_AT of
    // their MBs are through tq, then three more frames; frames not started at the reset run
    // after it
    first = env.trk.tq_next;
    for (int i = 0; i < 4; i++) begin
      void'(submit(
        $urandom_range(
          0, 2
        ),
        $urandom_range(
          6, MAX_WMB
        ),
        $urandom_range(
          5, MAX_HMB
        ),
        $urandom_range(
          0, 2
        ),
        0,
        -1
      ));
    end
    while (env.trk.tq_next < first + RESET_AT) @(posedge clk);
    repeat ($urandom_range(0, 30)) @(posedge clk);
    #300ps;
    rst_n = 1'b0;
    repeat ($urandom_range(2, 6)) @(posedge clk);
    #300ps;
    rst_n = 1'b1;
    for (int i = 0; i < 3; i++) random_frame();
    drain("reset under traffic");
    $display("reset under traffic: %0d MBs discarded", env.discarded);
    if (env.resets != 1 || env.discarded == 0) begin
      fv_ut_report::error(
        $sformatf(
        "reset under traffic: %0d resets seen, %0d MBs discarded", env.resets, env.discarded));
    end
    // Phase 2: ideal timing, one frame of each type alone
    env.ideal();
    f = submit(FT_I, MEAS_WMB, MEAS_HMB, SLH_FRAME, 0, -1);
    drain("I frame, ideal timing");
    measure(f);
    f = submit(FT_P, MEAS_WMB, MEAS_HMB, SLH_FRAME, 0, -1);
    drain("P frame, ideal timing");
    measure(f);
    f = submit(FT_B, MEAS_WMB, MEAS_HMB, SLH_FRAME, 1, -1);
    drain("B frame, ideal timing");
    measure(f);
    $display("LATENCY %s", env.ime.lat.report());
    $display("LATENCY %s", env.md.cr_lat.report());
    $display("LATENCY %s", env.md.mr_lat.report());
    $display("LATENCY %s", env.tq.lat.report());
    fv_nbr_ut_brk::check();
    fv_ut_report::finish($sformatf(
                         {
                           "%0d MBs dispatched: %0d predictor, %0d context, %0d MVP, %0d ",
                           "total_coeff responses; %0d colocated reads, %0d writes (%0d ",
                           "dropped); %0d counter changes, %0d motion reports, %0d run-done ",
                           "events (latest %0d cycles after its condition)"
                         },
                         env.trk.pipe.size(),
                         env.ime.checked,
                         env.md.cr_checked,
                         env.md.mr_checked,
                         env.tq.nr_checked,
                         env.mem.reads,
                         env.mem.writes,
                         env.mem.drops,
                         env.mon.sb_changes,
                         env.mon.mots,
                         env.mon.dones,
                         env.mon.done_lat_max
                         ));
  end
endmodule
