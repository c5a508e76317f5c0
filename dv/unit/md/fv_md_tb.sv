// fv_md_tb: unit test of fv_md, mode decision, in the configuration of the build
// (fv_md_multicam.f or fv_md_sensor.f), written from doc/md.rst (Ports of fv_md),
// doc/algorithms-coding.rst and doc/interfaces.rst. Random phases (+rounds=N, default 20) of
// four frames encoded by the reference model (I, P, B, P or I, P, P, B; random sizes, QPs 22..38,
// slice heights, FME_ON, chroma QP offset, tags and channels), with random back-pressure and
// delays on every neighbour: fme's handoff (the model's fractional or integer results), nbr's
// context and MVP responses and its coding-final scoreboard, belt block reads from the padded
// reference, mc's chroma reads, tq's header and releases, the ME-final write-back. Every FV_MDR
// header (MB kind, partitions, directions, refs, MVs, MVDs, intra modes, chroma mode), every md
// to tq word and every FV_NWM record is compared with the model; every disagreement is recorded
// (fv_md_ut_log) and fails the test at its end, as does a cover point of fv_md_ut_tq (MB kinds,
// partition types, intra modes, luma fractions, skip pass and fail) that the model's decisions
// did not hit. Then a measurement phase (I, P and B frames, every neighbour ready, block reads
// at BRD_LAT, chroma latency 40, coding-final write-back 4 cycles after the header) prints the
// steady-state cycles per MB of each frame type against the 200-cycle stage budget and fails
// above it. Cycle and progress watchdogs; fixed seeds. BRD_LAT of fv_md is left at its default,
// the 7 cycles the bench's belt model gives.
module fv_md_tb;
  import fv_ut_pkg::*;
  import fv_md_ut_defs_pkg::*;
  import fv_md_ut_pkg::*;

  localparam int WATCHDOG = 3000000;  // cycles
  localparam int STALL = 40000;  // cycles without a header transfer while MBs are due
  localparam int STEADY_SKIP = 4;  // first MBs of a frame left out of the measurement

  logic         clk;
  logic         rst_n;
  longint       cyc;
  longint       last_hdr_cyc;
  bit           run_env = 1'b0;
  fv_md_ut_cfg  cfg;
  fv_md_ut_fme  fme;
  fv_md_ut_nbr  nbr;
  fv_md_ut_belt belt;
  fv_md_ut_crd  crd;
  fv_md_ut_tq   tq;
  int           n_mb;

  fv_md_if vif ();

  fv_md #(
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
    .sch_ftab         (vif.ftab),
    .sch_ftab_vld     (vif.ftab_vld),
    .fme_md_wr_en     (vif.fme_wr_en),
    .fme_md_wr_half   (vif.fme_wr_half),
    .fme_md_wr_addr   (vif.fme_wr_addr),
    .fme_md_wr_data   (vif.fme_wr_data),
    .fme_md_rw_en     (vif.fme_rw_en),
    .fme_md_rw_half   (vif.fme_rw_half),
    .fme_md_rw_addr   (vif.fme_rw_addr),
    .fme_md_rw_data   (vif.fme_rw_data),
    .fme_md_hdr_valid (vif.fme_hdr_valid),
    .fme_md_hdr_ready (vif.fme_hdr_ready),
    .fme_md_hdr_data  (vif.fme_hdr_data),
    .fme_md_rel       (vif.fme_rel),
    .nbr_sb_cf_nxt    (vif.sb_cf_nxt),
    .md_nbr_cq_valid  (vif.cq_valid),
    .md_nbr_cq_ready  (vif.cq_ready),
    .md_nbr_cq_data   (vif.cq_data),
    .md_nbr_cr_valid  (vif.cr_valid),
    .md_nbr_cr_ready  (vif.cr_ready),
    .md_nbr_cr_data   (vif.cr_data),
    .md_nbr_mq_valid  (vif.mq_valid),
    .md_nbr_mq_ready  (vif.mq_ready),
    .md_nbr_mq_data   (vif.mq_data),
    .md_nbr_mr_valid  (vif.mr_valid),
    .md_nbr_mr_ready  (vif.mr_ready),
    .md_nbr_mr_data   (vif.mr_data),
    .md_nbr_wm_valid  (vif.wm_valid),
    .md_nbr_wm_ready  (vif.wm_ready),
    .md_nbr_wm_data   (vif.wm_data),
    .md_rfc_brd_valid (vif.brd_valid),
    .md_rfc_brd_ready (vif.brd_ready),
    .md_rfc_brd_data  (vif.brd_data),
    .md_rfc_brd_rvalid(vif.brd_rvalid),
    .md_rfc_brd_rdata (vif.brd_rdata),
    .md_mc_crd_valid  (vif.crd_valid),
    .md_mc_crd_ready  (vif.crd_ready),
    .md_mc_crd_data   (vif.crd_data),
    .md_mc_crd_rvalid (vif.crd_rvalid),
    .md_mc_crd_rdata  (vif.crd_rdata),
    .md_tq_wr_en      (vif.tq_wr_en),
    .md_tq_wr_half    (vif.tq_wr_half),
    .md_tq_wr_addr    (vif.tq_wr_addr),
    .md_tq_wr_data    (vif.tq_wr_data),
    .md_tq_hdr_valid  (vif.tq_hdr_valid),
    .md_tq_hdr_ready  (vif.tq_hdr_ready),
    .md_tq_hdr_data   (vif.tq_hdr_data),
    .md_tq_rel        (vif.tq_rel)
  );

  // 500 MHz core clock
  initial begin
    clk = 1'b0;
    forever #1ns clk = ~clk;
  end

  function automatic string progress();
    return $sformatf(
      "%0d fme headers, %0d context queries, %0d MVP queries, %0d write-backs, %0d %s",
      fme.n_hdr,
      nbr.n_cq,
      nbr.n_mq,
      nbr.n_wm,
      tq.n_hdr,
      $sformatf(
        "md headers, %0d block reads, %0d chroma reads", belt.n_rd, crd.n_req
      )
    );
  endfunction

  // Cycle watchdog
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    fv_ut_report::fail($sformatf("watchdog expired: %s", progress()));
  end

  // Every model samples the signals before the edge, then drives the next cycle
  initial begin
    cyc = 0;
    forever begin
      @(posedge clk);
      if (!run_env) continue;
      cyc++;
      fme.sample(cyc);
      if (fme.taken != null) nbr.cur_f = fme.taken;
      nbr.sample(cyc);
      belt.sample(cyc);
      crd.sample(cyc);
      tq.sample(cyc);
      if (vif.tq_hdr_valid && vif.tq_hdr_ready) last_hdr_cyc = cyc;
      if (tq.exp.size() != 0 && cyc - last_hdr_cyc > STALL)
        fv_ut_report::fail($sformatf("no md to tq header for %0d cycles: %s", STALL, progress()));
      fme.drive();
      nbr.drive(cyc);
      belt.drive(cyc);
      crd.drive(cyc);
      tq.drive(cyc);
    end
  end

  // Frame-parameter table: entries change only while their valid bit is low
  task automatic load_ftab(fv_md_ut_frame frames[$]);
    logic [         FV_TAG_N-1:0] vld = '0;
    logic [FV_TAG_N*FV_FTB_W-1:0] tab = vif.ftab;
    vif.ftab_vld <= '0;
    @(posedge clk);
    foreach (frames[i]) begin
      tab[frames[i].tag*FV_FTB_W+:FV_FTB_W] = frames[i].entry();
      vld[frames[i].tag]                    = 1'b1;
    end
    vif.ftab <= tab;
    @(posedge clk);
    vif.ftab_vld <= vld;
    @(posedge clk);
  endtask

  // Runs the frames of one phase to the end (every MB through md, every response and
  // release done) and returns per frame the steady-state cycles per MB between md headers and
  // the longest interval between consecutive headers in the same steady state
  task automatic run_phase(string name, fv_md_ut_frame frames[$], output real per_mb[$],
                           output longint worst_mb[$], output int over_mb[$]);
    longint t0;
    int     h0 = tq.n_hdr;
    // +mb_trace: every steady-state interval of the measurement phase with its MB
    bit     trace = $test$plusargs("mb_trace") && (name == "measure");
    per_mb.delete();
    worst_mb.delete();
    over_mb.delete();
    load_ftab(frames);
    foreach (frames[i]) begin
      $display("%s: %s", name, frames[i].describe());
      foreach (frames[i].mbs[j]) begin
        fme.q.push_back(frames[i].mbs[j]);
        nbr.add(frames[i].mbs[j]);
        tq.exp.push_back(frames[i].mbs[j]);
        n_mb++;
      end
    end
    t0           = cyc;
    last_hdr_cyc = cyc;
    while (fme.busy() || nbr.busy() || belt.busy() || crd.busy() || tq.busy()) @(posedge clk);
    repeat (20) @(posedge clk);
    if (vif.tq_hdr_valid || vif.wm_valid || vif.cq_valid || vif.mq_valid || vif.brd_valid ||
        vif.crd_valid)
      fv_ut_report::error($sformatf("%s: md not idle after the last MB", name));
    foreach (frames[i]) begin
      int     n = frames[i].mbs.size();
      real    r = 0.0;
      longint w = 0;
      int     o = 0;
      if (n > STEADY_SKIP + 1)
        r = real'(frames[i].mbs[n-1].t_hdr - frames[i].mbs[STEADY_SKIP].t_hdr) /
            real'(n - 1 - STEADY_SKIP);
      for (int j = STEADY_SKIP + 1; j < n; j++) begin
        longint d = frames[i].mbs[j].t_hdr - frames[i].mbs[j-1].t_hdr;
        if (d > w) w = d;
        if (d > MB_BUDGET) o++;
        if (trace) begin
          $display("%s: %s: kind %0d, types %0d %0d, %0d cycles after the previous header", name,
                   frames[i].mbs[j].name(), frames[i].mbs[j].mbk(), frames[i].mbs[j].g[G_TYP],
                   frames[i].mbs[j].g[G_TYP+1], d);
        end
      end
      per_mb.push_back(r);
      worst_mb.push_back(w);
      over_mb.push_back(o);
    end
    $display("%s: %0d MBs in %0d cycles; %s", name, tq.n_hdr - h0, cyc - t0, cfg.describe());
  endtask

  // A phase of four frames of one model sequence on shuffled tags
  task automatic random_phase(int r);
    fv_md_ut_frame frames[$];
    real per_mb[$];
    longint worst_mb[$];
    int over_mb[$];
    int tags[$];
    int fts[4] = '{FT_I, FT_P, FT_B, FT_P};
    int maxw = (CFG_MAX_WIDTH / 16 < 7) ? CFG_MAX_WIDTH / 16 : 7;
    int cqpo;
    int vx4;
    int vy4;
    int level;
    for (int t = 0; t < FV_TAG_N; t++) tags.push_back(t);
    tags.shuffle();
    if (r % 2 != 0) fts = '{FT_I, FT_P, FT_P, FT_B};
    // Chroma QP offset -4..4, level 30 or 40, pan -6..6 by -3..3 quarter pixels per frame
    cqpo  = fv_md_ut_cfg::urand(8, 0) - 4;
    vx4   = fv_md_ut_cfg::urand(12, 0) - 6;
    vy4   = fv_md_ut_cfg::urand(6, 0) - 3;
    level = (r % 3 == 0) ? 30 : 40;
    void'(mdut_seq(CFG_SENSOR, cqpo, level, 1000 + r, vx4, vy4));
    cfg.set_random();
    begin
      // Frames of a single column in one phase in four, of a single row in another, else of
      // at least 3 x 2 MBs
      int w = (r % 4 == 3) ? 1 : fv_md_ut_cfg::urand(maxw, 3);
      int h = (r % 4 == 1) ? 1 : fv_md_ut_cfg::urand(5, 2);
      int slh = fv_md_ut_cfg::urand(2, 0);
      for (int i = 0; i < 4; i++) begin
        fv_md_ut_frame f;
        int            qp = fv_md_ut_cfg::urand(38, 22);
        int            fme_on = fv_md_ut_cfg::chance(80);
        int            ch = fv_md_ut_cfg::urand(CFG_NUM_CH - 1, 0);
        f = new(fts[i], w, h, qp, slh, fme_on, tags[i%FV_TAG_N], ch);
        frames.push_back(f);
      end
    end
    run_phase($sformatf("random %0d", r), frames, per_mb, worst_mb, over_mb);
  endtask

  initial begin
    int            rounds;
    real           per_mb  [$];
    longint        worst_mb[$];
    int            over_mb [$];
    fv_md_ut_frame frames  [$];
    real           worst;
    string         fig;
`ifdef FV_MD_UT_SENSOR
    fv_ut_report::set_name("fv_md_sensor");
`else
    fv_ut_report::set_name("fv_md_multicam");
`endif
    rounds = 20;
    void'($value$plusargs("rounds=%d", rounds));
    cfg  = new();
    fme  = new(vif, cfg);
    nbr  = new(vif, cfg);
    belt = new(vif, cfg, nbr);
    crd  = new(vif, cfg, nbr);
    tq   = new(vif, cfg, nbr);
    $display("%s: FV_RD_BLK %0d, lease K P %0d B %0d, belt rows P %0d B %0d, %0d tags", CFG_NAME,
             FV_RD_BLK, GEO_K[0], GEO_K[1], GEO_ROWS[0], GEO_ROWS[1], FV_TAG_N);
    // Reset with every input defined, asserted before the first clock edge
    rst_n             = 1'b1;
    vif.ftab          = '0;
    vif.ftab_vld      = '0;
    vif.fme_wr_en     = 1'b0;
    vif.fme_wr_half   = 1'b0;
    vif.fme_wr_addr   = '0;
    vif.fme_wr_data   = '0;
    vif.fme_rw_en     = 1'b0;
    vif.fme_rw_half   = 1'b0;
    vif.fme_rw_addr   = '0;
    vif.fme_rw_data   = '0;
    vif.fme_hdr_valid = 1'b0;
    vif.fme_hdr_data  = '0;
    vif.sb_cf_nxt     = '0;
    vif.cq_ready      = 1'b0;
    vif.cr_valid      = 1'b0;
    vif.cr_data       = '0;
    vif.mq_ready      = 1'b0;
    vif.mr_valid      = 1'b0;
    vif.mr_data       = '0;
    vif.wm_ready      = 1'b0;
    vif.brd_ready     = 1'b0;
    vif.brd_rvalid    = 1'b0;
    vif.brd_rdata     = '0;
    vif.crd_ready     = 1'b0;
    vif.crd_rvalid    = 1'b0;
    vif.crd_rdata     = '0;
    vif.tq_hdr_ready  = 1'b0;
    vif.tq_rel        = 1'b0;
    #100ps rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    run_env = 1'b1;
    for (int r = 0; r < rounds; r++) random_phase(r);
    // Measurement
    void'(mdut_seq(CFG_SENSOR, 0, 40, 77, 5, -2));
    cfg.set_measure();
    frames.delete();
    for (int i = 0; i < 3; i++) begin
      fv_md_ut_frame f;
      f = new((i == 0) ? FT_I : ((i == 1) ? FT_P : FT_B), 8, 4, 28 + i, 2, 1, i % FV_TAG_N, 0);
      frames.push_back(f);
    end
    run_phase("measure", frames, per_mb, worst_mb, over_mb);
    worst = 0.0;
    fig   = "";
    foreach (per_mb[i]) begin
      fig = {fig, $sformatf(" %s %0.1f", ft_name(frames[i].ft), per_mb[i])};
      if (per_mb[i] > worst) worst = per_mb[i];
    end
    $display("cycles per MB in steady state (budget %0d):%s", MB_BUDGET, fig);
    begin
      automatic string wfig = "";
      foreach (worst_mb[i]) wfig = {wfig, $sformatf(" %s %0d", ft_name(frames[i].ft), worst_mb[i])};
      $display("longest header-to-header interval in steady state (cycles):%s", wfig);
      wfig = "";
      foreach (over_mb[i]) begin
        wfig = {
          wfig,
          $sformatf(
            " %s %0d of %0d",
            ft_name(
              frames[i].ft
            ),
            over_mb[i],
            frames[i].mbs.size() - 1 - STEADY_SKIP
          )
        };
      end
      $display("header-to-header intervals above the %0d-cycle budget:%s", MB_BUDGET, wfig);
    end
    if (worst > real'(MB_BUDGET))
      fv_ut_report::error($sformatf("cycles per MB%s above the %0d-cycle budget", fig, MB_BUDGET));
    tq.check_cover();
    fv_md_ut_log::check();
    begin
      automatic
      string
      kinds = $sformatf(
        "I4 %0d, I16 %0d, P_Skip %0d, P inter %0d, B_Skip %0d, B_Direct %0d, B inter %0d",
        tq.n_mbk[0],
        tq.n_mbk[1],
        tq.n_mbk[3],
        tq.n_mbk[4],
        tq.n_mbk[5],
        tq.n_mbk[6],
        tq.n_mbk[7]
      );
      automatic
      string
      reads = $sformatf(
        "%0d block reads (%0d outside the lease or belt rows), %0d chroma reads, %0d MVP %s",
        belt.n_rd,
        belt.n_bad,
        crd.n_req,
        nbr.n_mq,
        "queries"
      );
      fv_ut_report::finish($sformatf(
                           "%s: %0d MBs (%s), %0d words, %s; cycles per MB%s",
                           CFG_NAME,
                           n_mb,
                           kinds,
                           tq.n_words,
                           reads,
                           fig
                           ));
    end
  end
endmodule
