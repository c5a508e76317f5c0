// fv_mc_tb: unit test of fv_mc, motion compensation, in the configuration of the build
// (fv_mc_multicam.f or fv_mc_sensor.f), written from doc/mc.rst, doc/tq.rst,
// doc/interfaces.rst, doc/formats.rst, doc/belt.rst and doc/refc.rst. Random phases
// (+rounds=N, default 8) of four frames (P, B, I, B or B, P, P, I on shuffled tags, random
// channels and sizes, a 1 x 1 frame every second round): MBs of every kind, partition type
// and direction mix with intra MBs, random back-pressure, latencies and error responses on the
// belt, memory and tq sides, 24 md chroma reads. Then reset under traffic, one more random
// phase and a P phase of every luma and chroma fraction. Measurement phases (doc/mc.rst,
// Cycles per MB: tq at 106 cycles per MB, CFETCH latency 100, belt latency 7, no
// back-pressure): 50 P_L0_16x16 MBs, 50 B_8x8 MBs with Bi in every quadrant; steady-state
// cycles per MB against the 200-cycle stage budget. Every
// prediction word and md chroma sample is compared with the reference model; reads, releases
// and CFETCH requests are checked by the belt and memory models; the bound checkers of fv_mc
// and of the common cells are on. Cycle watchdog.
module fv_mc_tb;
  import fv_ut_pkg::*;
  import fv_mc_ut_defs_pkg::*;
  import fv_mc_ut_pkg::*;

  localparam int WATCHDOG = 4000000;  // cycles
  localparam int STEADY_SKIP = 10;  // first MBs of a measurement left out

  logic clk;
  logic rst_n;
  longint cyc;
  bit run_env = 1'b0;
  bit reset_req = 1'b0;  // reset the unit after the models' next drive
  fv_mc_ut_cfg cfg;
  fv_mc_ut_mem mem;
  fv_mc_ut_gen gen;
  fv_mc_ut_belt belt;
  fv_mc_ut_md md;
  fv_mc_ut_tq tq;
  fv_mc_ut_crd crd;
  int n_mbk[8];
  int n_dir[4];  // quadrants by lists used: none, L0, L1, Bi
  bit hit_lf[16];  // luma fractions (4 yF + xF) predicted
  bit hit_cf[64];  // chroma fractions (8 yF + xF) predicted
  bit [3:0] hit_edge;  // footprints beyond the left, right, top, bottom picture edge

  fv_mc_if vif ();

  fv_mc #(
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
    .clk                (clk),
    .rst_n              (rst_n),
    .md_mc_crd_valid    (vif.crd_valid),
    .md_mc_crd_ready    (vif.crd_ready),
    .md_mc_crd_data     (vif.crd_data),
    .md_mc_crd_rvalid   (vif.crd_rvalid),
    .md_mc_crd_rdata    (vif.crd_rdata),
    .md_tq_hdr_valid    (vif.md_valid),
    .md_tq_hdr_ready    (vif.md_ready),
    .md_tq_hdr_data     (vif.md_data),
    .sch_ftab           (vif.ftab),
    .sch_ftab_vld       (vif.ftab_vld),
    .mc_rfc_brd_valid   (vif.brd_valid),
    .mc_rfc_brd_ready   (vif.brd_ready),
    .mc_rfc_brd_data    (vif.brd_data),
    .mc_rfc_brd_rvalid  (vif.brd_rvalid),
    .mc_rfc_brd_rdata   (vif.brd_rdata),
    .mc_rfc_rel_valid   (vif.rel_valid),
    .mc_rfc_rel_data    (vif.rel_data),
    .cfetch_mem_ar_valid(vif.ar_valid),
    .cfetch_mem_ar_ready(vif.ar_ready),
    .cfetch_mem_ar_data (vif.ar_data),
    .mem_cfetch_r_valid (vif.r_valid),
    .mem_cfetch_r_ready (vif.r_ready),
    .mem_cfetch_r_data  (vif.r_data),
    .mem_cfetch_r_last  (vif.r_last),
    .mem_cfetch_r_resp  (vif.r_resp),
    .mc_tq_wr_en        (vif.wr_en),
    .mc_tq_wr_half      (vif.wr_half),
    .mc_tq_wr_addr      (vif.wr_addr),
    .mc_tq_wr_data      (vif.wr_data),
    .mc_tq_hdr_valid    (vif.hdr_valid),
    .mc_tq_hdr_ready    (vif.hdr_ready),
    .mc_tq_hdr_data     (vif.hdr_data),
    .mc_tq_rel          (vif.tq_rel)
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
                       "watchdog expired: %0d md headers, %0d mc headers, %0d MBs coded, %s",
                       md.sent.size(),
                       tq.n_mc_hdr,
                       tq.n_done,
                       $sformatf(
                         "%0d block reads, %0d releases, %0d CFETCH reads, %0d beats, %s",
                         belt.n_rd,
                         belt.n_rel,
                         mem.n_ar,
                         mem.n_beats,
                         $sformatf(
                           "%0d md chroma reads", crd.n_req
                         )
                       )
                       ));
  end

  // Every model samples the signals before the edge, then drives the next cycle
  initial begin
    cyc = 0;
    forever begin
      @(posedge clk);
      if (!run_env) continue;
      cyc++;
      mem.sample(cyc);
      belt.sample(cyc);
      tq.sample(cyc);
      md.sample(cyc);
      crd.sample();
      crd.drive();
      md.drive();
      tq.drive(cyc);
      belt.drive(cyc);
      mem.drive(cyc);
      if (reset_req) begin
        // Each model drops its state and drives its outputs idle
        rst_n <= 1'b0;
        md.flush();
        tq.flush();
        belt.flush();
        mem.flush();
        crd.flush();
        reset_req = 1'b0;
        run_env   = 1'b0;
      end
    end
  end

  // Frame-parameter table: entries change only while their valid bit is low
  task automatic load_ftab(fv_mc_ut_frame frames[$]);
    logic [         FV_TAG_N-1:0] vld = '0;
    logic [FV_TAG_N*FV_FTB_W-1:0] tab = vif.ftab;
    vif.ftab_vld <= '0;
    @(posedge clk);
    foreach (frames[i]) begin
      tab[frames[i].tag*FV_FTB_W+:FV_FTB_W] = frames[i].ftb();
      vld[frames[i].tag]                    = 1'b1;
      mem.ftab[frames[i].tag]               = frames[i];
    end
    vif.ftab <= tab;
    @(posedge clk);
    vif.ftab_vld <= vld;
    @(posedge clk);
    foreach (frames[i]) begin
      logic [FV_FTB_W-1:0] e = vif.ftab[frames[i].tag*FV_FTB_W+:FV_FTB_W];
      if (e !== frames[i].ftb())
        fv_ut_report::fail($sformatf("frame-table entry %0d not loaded", frames[i].tag));
    end
  endtask

  // Longest time from md's header transfer to the lease release over the leased MBs
  function automatic longint md_to_rel(fv_mc_ut_mb mbs[$]);
    longint m = 0;
    foreach (mbs[i]) begin
      longint d = mbs[i].t_rel - mbs[i].t_md;
      if (mbs[i].leased() && d > m) m = d;
    end
    return m;
  endfunction

  function automatic void count(fv_mc_ut_mb mb);
    n_mbk[mb.mbk] = n_mbk[mb.mbk] + 1;
    if (!mb.inter()) return;
    for (int q = 0; q < 4; q++) begin
      int d = 0;
      if (mb.uses(q, 0)) d += 1;
      if (mb.uses(q, 1)) d += 2;
      n_dir[d] = n_dir[d] + 1;
      for (int l = 0; l < 2; l++) begin
        int e = 2 * q + l;
        int x;
        int y;
        if (!mb.uses(q, l)) continue;
        hit_lf[4*(mb.mvy[e]&3)+(mb.mvx[e]&3)] = 1'b1;
        hit_cf[8*(mb.mvy[e]&7)+(mb.mvx[e]&7)] = 1'b1;
        // 6-tap footprint of the quadrant against the picture edges
        x                                     = 16 * mb.mbx + 8 * (q % 2) + (mb.mvx[e] >>> 2);
        y                                     = 16 * mb.mby + 8 * (q / 2) + (mb.mvy[e] >>> 2);
        if (x - 2 < 0) hit_edge[0] = 1'b1;
        if (x + 10 > 16 * mb.frm.w_mb - 1) hit_edge[1] = 1'b1;
        if (y - 2 < 0) hit_edge[2] = 1'b1;
        if (y + 10 > 16 * mb.frm.h_mb - 1) hit_edge[3] = 1'b1;
      end
    end
  endfunction

  // Cover points of doc/testplan.rst (motion compensation): every luma and chroma fraction,
  // footprints beyond every picture edge; a point not hit fails the test
  function automatic void check_cover();
    int nl = 0;
    int nc = 0;
    foreach (hit_lf[i]) if (hit_lf[i]) nl++;
    foreach (hit_cf[i]) if (hit_cf[i]) nc++;
    $display("cover: %0d of 16 luma fractions, %0d of 64 chroma fractions, edges L R T B %b", nl,
             nc, {hit_edge[0], hit_edge[1], hit_edge[2], hit_edge[3]});
    if (nl != 16 || nc != 64 || hit_edge != 4'b1111)
      fv_ut_report::error("motion compensation cover points not all hit");
  endfunction

  // Runs the frames of one phase to the end; returns the steady-state cycles per inter MB
  task automatic run_phase(string name, fv_mc_ut_frame frames[$], fv_mc_ut_gen::mode_e mode,
                           int n_crd, output real per_mb);
    fv_mc_ut_mb mbs             [$];
    fv_mc_ut_mb ins             [$];
    longint     t0;
    int         rd0 = belt.n_rd;
    longint     by0 = 0;
    longint     by1 = 0;
    longint     by_max;
    foreach (mem.n_bytes[t]) by0 += mem.n_bytes[t];
    load_ftab(frames);
    foreach (frames[i]) gen.fill(frames[i], mode, mbs);
    foreach (mbs[i]) begin
      count(mbs[i]);
      md.q.push_back(mbs[i]);
      belt.add(mbs[i]);
      tq.add(mbs[i]);
      if (mbs[i].inter()) ins.push_back(mbs[i]);
    end
    foreach (frames[i]) begin
      $display("%s: tag %0d ch %0d %s frame %0d x %0d MBs, L0 picture %0d, L1 picture %0d", name,
               frames[i].tag, frames[i].ch, frames[i].kind_name(), frames[i].w_mb, frames[i].h_mb,
               frames[i].pic[0], frames[i].pic[1]);
    end
    t0 = cyc;
    crd.start(frames, n_crd);
    while (md.busy() || tq.busy() || belt.busy() || mem.busy() || crd.busy()) @(posedge clk);
    repeat (20) @(posedge clk);
    if (belt.busy() || mem.busy() || vif.hdr_valid || vif.rel_valid || vif.ar_valid ||
        vif.brd_valid)
      fv_ut_report::error($sformatf("%s: mc not idle after the last MB", name));
    foreach (mem.n_bytes[t]) by1 += mem.n_bytes[t];
    if (ins.size() > STEADY_SKIP + 1)
      per_mb = real'(ins[ins.size()-1].t_hdr - ins[STEADY_SKIP].t_hdr) /
          real'(ins.size() - 1 - STEADY_SKIP);
    else per_mb = 0.0;
    by_max = longint'(CF_MB_BYTES_MAX) * longint'(ins.size()) +
        longint'(CRD_BYTES_MAX) * longint'(n_crd);
    if (by1 - by0 > by_max)
      fv_ut_report::error($sformatf(
                          "%s: %0d CFETCH bytes for %0d inter MBs and %0d md reads",
                          name,
                          by1 - by0,
                          ins.size(),
                          n_crd
                          ));
    if (per_mb != 0.0)
      $display(
        "%s: %0d MBs (%0d inter) in %0d cycles, %0.1f cycles per inter MB in steady %s",
        name,
        mbs.size(),
        ins.size(),
        cyc - t0,
        per_mb,
        "state"
      );
    else $display("%s: %0d MBs (%0d inter) in %0d cycles", name, mbs.size(), ins.size(), cyc - t0);
    $display("%s: %0d block reads, %0.1f CFETCH bytes per inter MB, %s %0d cycles", name,
             belt.n_rd - rd0, (ins.size() != 0) ? real'(by1 - by0) / real'(ins.size()) : 0.0,
             "md header transfer to lease release at most", md_to_rel(mbs));
  endtask

  // Reset under traffic: a random phase cut after a few prediction headers (its remaining MBs
  // are dropped), reset held for four cycles; the next phase shows the unit back in order
  task automatic reset_phase(fv_mc_ut_frame frames[$]);
    fv_mc_ut_mb mbs                                             [$];
    int         n_hdr = tq.n_mc_hdr + fv_mc_ut_cfg::urand(8, 2);
    longint     t0 = cyc;
    load_ftab(frames);
    foreach (frames[i]) gen.fill(frames[i], fv_mc_ut_gen::MIX, mbs);
    foreach (mbs[i]) begin
      md.q.push_back(mbs[i]);
      belt.add(mbs[i]);
      tq.add(mbs[i]);
    end
    crd.start(frames, 8);
    while (tq.n_mc_hdr < n_hdr && (md.busy() || tq.busy())) @(posedge clk);
    repeat (fv_mc_ut_cfg::urand(40, 0)) @(posedge clk);
    $display("reset: after %0d cycles, %0d prediction headers, %0d block reads owed, %0d %s",
             cyc - t0, tq.n_mc_hdr, belt.r_due.size(), mem.b_addr.size(), "CFETCH bursts owed");
    reset_req = 1'b1;
    while (run_env) @(posedge clk);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    run_env = 1'b1;
  endtask

  initial begin
    int            rounds;
    real           per_mb;
    real           per_rand;  // highest steady-state figure of the random phases
    real           per_p;
    real           per_b;
    fv_mc_ut_frame frames                                                        [$];
`ifdef FV_MC_UT_SENSOR
    fv_ut_report::set_name("fv_mc_sensor");
`else
    fv_ut_report::set_name("fv_mc_multicam");
`endif
    rounds   = 8;
    per_rand = 0.0;
    void'($value$plusargs("rounds=%d", rounds));
    cfg  = new();
    mem  = new(vif, cfg);
    gen  = new(mem);
    belt = new(vif, cfg);
    md   = new(vif, cfg);
    tq   = new(vif, cfg, md);
    crd  = new(vif);
    $display("%s: FV_RD_BLK %0d, lease K P %0d B %0d, belt rows P %0d B %0d, %0d-byte beats",
             CFG_NAME, FV_RD_BLK, GEO_K[0], GEO_K[1], GEO_ROWS[0], GEO_ROWS[1], BEAT_B);
    // Reset with every input defined, asserted (a falling edge) before the first clock edge
    rst_n          = 1'b1;
    vif.md_valid   = 1'b0;
    vif.md_ready   = 1'b0;
    vif.md_data    = '0;
    vif.ftab       = '0;
    vif.ftab_vld   = '0;
    vif.brd_ready  = 1'b0;
    vif.brd_rvalid = 1'b0;
    vif.brd_rdata  = '0;
    vif.ar_ready   = 1'b0;
    vif.r_valid    = 1'b0;
    vif.r_data     = '0;
    vif.r_last     = 1'b0;
    vif.r_resp     = '0;
    vif.hdr_ready  = 1'b0;
    vif.tq_rel     = 1'b0;
    vif.crd_valid  = 1'b0;
    vif.crd_data   = '0;
    #100ps rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    run_env = 1'b1;
    // Random phases
    cfg.set_random();
    for (int r = 0; r < rounds; r++) begin
      automatic int tags[$] = '{0, 1, 2, 3};
      automatic int fts [4] = '{FT_P, FT_B, FT_I, FT_B};
      if (r % 2 != 0) fts = '{FT_B, FT_P, FT_P, FT_I};
      tags.shuffle();
      frames.delete();
      for (int i = 0; i < 4; i++) begin
        // One frame of a single MB every second round, else 1..6 x 1..5 MBs
        automatic int w = (r % 2 == 0 && i == 3) ? 1 : fv_mc_ut_cfg::urand(6, 1);
        automatic int h = (r % 2 == 0 && i == 3) ? 1 : fv_mc_ut_cfg::urand(5, 1);
        frames.push_back(gen.new_frame(tags[i], fv_mc_ut_cfg::urand(CFG_NUM_CH - 1, 0), fts[i], w, h
                         ));
      end
      run_phase($sformatf("random %0d", r), frames, fv_mc_ut_gen::MIX, 24, per_mb);
      if (per_mb > per_rand) per_rand = per_mb;
    end
    // Reset under traffic, then one more random phase
    frames.delete();
    frames.push_back(gen.new_frame(0, 0, FT_B, 4, 3));
    frames.push_back(gen.new_frame(1, 0, FT_P, 4, 3));
    reset_phase(frames);
    frames.delete();
    frames.push_back(gen.new_frame(2, 0, FT_P, 3, 3));
    frames.push_back(gen.new_frame(3, 1 % CFG_NUM_CH, FT_B, 3, 3));
    run_phase("after reset", frames, fv_mc_ut_gen::MIX, 24, per_mb);
    $display("random phases: at most %0.1f cycles per inter MB with back-pressure", per_rand);
    $display("MB kinds: I4 %0d, I16 %0d, I_PCM %0d, P_Skip %0d, P inter %0d, B_Skip %0d, %s",
             n_mbk[0], n_mbk[1], n_mbk[2], n_mbk[3], n_mbk[4], n_mbk[5],
             $sformatf("B_Direct %0d, B inter %0d; quadrants L0 %0d, L1 %0d, Bi %0d", n_mbk[6],
                       n_mbk[7], n_dir[1], n_dir[2], n_dir[3]));
    // Every fraction, with the random traffic
    frames.delete();
    frames.push_back(gen.new_frame(0, 0, FT_P, 4, 4));
    run_phase("fractions", frames, fv_mc_ut_gen::FRAC, 8, per_mb);
    check_cover();
    // Measurement phases
    cfg.set_measure();
    frames.delete();
    frames.push_back(gen.new_frame(0, 0, FT_P, 10, 5));
    run_phase("measure P 16x16", frames, fv_mc_ut_gen::P16, 0, per_p);
    frames.delete();
    frames.push_back(gen.new_frame(1, 0, FT_B, 10, 5));
    run_phase("measure B Bi 4 MVs", frames, fv_mc_ut_gen::BI4, 0, per_b);
    if (per_p > real'(MB_BUDGET) || per_b > real'(MB_BUDGET))
      fv_ut_report::error(
        $sformatf(
        "cycles per MB %0.1f (P) / %0.1f (B) above the %0d budget", per_p, per_b, MB_BUDGET));
    fv_ut_report::finish($sformatf(
                         "%s: %0d prediction words checked (%0d differ, %0d MBs), %s %0d %s",
                         CFG_NAME,
                         tq.n_words,
                         tq.n_bad_words,
                         tq.n_bad_mb,
                         $sformatf(
                           "%0d md chroma reads (%0d beats),", crd.n_req, crd.n_beat
                         ),
                         belt.n_rel,
                         $sformatf(
                           "releases (release minus last response: max %0d, mean %0.2f), %0d %s",
                           belt.rel_gap_max,
                           belt.rel_gap_mean(),
                           mem.n_ar,
                           $sformatf(
                             "CFETCH reads (%0d with an error); %s %0.1f, B Bi 4 MVs %0.1f",
                             mem.n_err,
                             "cycles per MB: P 16x16",
                             per_p,
                             per_b
                           )
                         )
                         ));
  end
endmodule
