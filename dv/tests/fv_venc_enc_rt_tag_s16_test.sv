// fv_venc_enc_rt_tag_s16_test: real-time starts while one best-effort channel with 16 staging
// slots, whose bitstream ring stays full, is preempted group by group (doc/testplan.rst,
// throughput and latency; doc/sched.rst, tag reserve, run end, real-time start latency). Channel
// 0 is best-effort (CH_CLASS 0, CH_STG_SLOT_CNT 16, CH_BS_SIZE 4,096, one-row slices, quantum 1)
// and codes one IDR frame of 128x256 random noise at QP 10 (QP_OVR), four groups of 32 MBs (the
// width from +rt_tag_be_w, the real-time frames' size from +rt_tag_rt_w); every
// row slice is under 4,096 bytes (from the model's stream, checked by the plan). Its software
// does not move CH_BS_RD_PTR, so the packer publishes what fits and waits for space (RING_STALL):
// every later slice stays in staging, and the run that holds it keeps its tag. Channel 1 is
// real-time with six 16x16 frames of testsrc (an IDR frame, then P frames, one-row slices), each
// handed over by its own doorbell once the one before has completed: while a group of channel 0
// is in progress and has at least min_left MBs still to dispatch, after MinIn of it, or once
// channel 0 has dispatched no MB for IdleGap core cycles. So channel 0's runs end group by group
// at the real-time doorbells, and each resumption takes a new tag. ReleaseDelay core cycles after
// the last doorbell (or after a doorbell whose frame has not completed by then) channel 0's
// software reads its ring, moves CH_BS_RD_PTR and from then on consumes it at every SLICE_DONE.
// Every read is answered 100 AXI cycles after its AR handshake, READY always high.
// Observed (probes of the harness, tb_fv_venc_top): every MB command taken by src, with its
// channel, flags and MB row; the number of valid frame-parameter table entries of best-effort
// runs (CLS 0), at each change. Definitions: the doorbell is the core cycle at which the
// CH_DESC_HEAD write completes on APB; T_START of a frame is the dispatch of its first MB
// (FRM_FIRST), and the status area's T_START tick must equal it up to one constant offset for
// every frame; a best-effort group is in progress from the dispatch of its first MB to the
// dispatch of its last MB; bound: T_START <= (end of the best-effort group in progress at the
// doorbell, or the doorbell when none is) + 1,500 core cycles (the requirements' current one-row
// slice plus 1,500 cycles; at multi-camera the four one-row slices of a group end together).
// Checks:
//  - every real-time frame starts within the bound, before the ring read, and completes before
//    it;
//  - at most FV_TAG_BE (2) best-effort entries are valid at any time, and the reserve is reached:
//    a real-time doorbell comes while FV_TAG_BE best-effort tags are held and channel 0's
//    CH_STATUS reads RING_STALL and PREEMPTED (right after the doorbell);
//  - channel 0's runs end at group boundaries before the ring read (at least two runs), its
//    frame resumes after the ring read and completes with FSTAT OK; every stream, status area and
//    reconstruction is checked as in the other encoding tests (model, ffmpeg).
// Figures: per real-time frame the doorbell, the group in progress, T_START, doorbell to T_START,
// T_START minus the bound's reference point and the best-effort tags held at the doorbell and at
// T_START; channel 0's runs before the ring read and its resumption.
class fv_venc_enc_rt_tag_s16_test #(
  int DATA_W     = 128,
  int ADDR_W     = 40,
  int ID_W       = 4,
  int MAX_RD_OUT = 32,
  int MAX_WR_OUT = 16
) extends fv_venc_enc_test #(DATA_W, ADDR_W, ID_W, MAX_RD_OUT, MAX_WR_OUT);

  localparam int BeCh = 0;
  localparam int RtCh = 1;
  localparam longint Bound = 1500;  // core cycles (the requirements' real-time start target)
  localparam int ReadLatency = 100;  // AXI cycles
  localparam int TagBe = 2;  // FV_TAG_BE: tags best-effort runs may hold (doc/sched.rst)
  localparam int Slots = 16;
  localparam int RingBytes = 4096;
  localparam int BeQp = 10;
  localparam int BeH = 256;
  localparam int RtFrames = 6;
  localparam int GrpRows = 4;
  localparam int MinIn = 2;  // MBs of the group dispatched before a doorbell in it
  localparam longint IdleGap = 3000;  // core cycles without a dispatch of channel 0
  localparam longint ReleaseDelay = 30000;  // core cycles
  localparam int FlgRunFirst = 2;  // FV_MBF_RUN_FIRST (doc/interfaces.rst, MB header flags)
  localparam int FlgRunLast = 3;  // FV_MBF_RUN_LAST
  localparam int FlgGrpFirst = 4;  // FV_MBF_GRP_FIRST
  localparam int FlgGrpLast = 5;  // FV_MBF_GRP_LAST

  int be_w;  // channel 0's frame width (+rt_tag_be_w, 128 by default)
  int rt_w;  // channel 1's frame width and height (+rt_tag_rt_w, 16)
  int min_left;  // MBs of the group still to dispatch at a doorbell in it (+rt_tag_min_left, 8)
  chan_t be;
  chan_t rt;
  int grp_mbs;
  int slice_max;  // largest row slice of channel 0 (model)
  // Observed dispatches
  longint first_disp[int][$];  // per channel: dispatch of each frame's first MB
  int be_n;  // MBs of channel 0 dispatched
  longint be_last;  // dispatch of channel 0's latest MB
  bit grp_in;  // a group of channel 0 is in progress
  int grp_idx;  // ordinal of channel 0's latest group (from 0)
  int grp_n;  // MBs of it dispatched
  longint grp_end[$];  // dispatch of each group's last MB
  longint run_first[$];  // dispatch of each run's first MB of channel 0
  int run_row[$];  // its MB row
  int run_ends;  // runs of channel 0 ended before the frame's last MB
  // Best-effort table entries valid
  int tags_now;
  int tags_max;
  // Doorbells, their group in progress (-1: none), tags and CH_STATUS of channel 0 then
  longint db[$];
  int db_grp[$];
  int db_tags[$];
  bit [31:0] db_st[$];
  int start_tags[$];  // best-effort tags valid at each real-time frame's first MB
  longint release_cycle;
  int runs_at_release;

  function new(virtual tb_fv_venc_top_if vif,
               virtual fv_axi_if #(
                 .DATA_W(DATA_W),
                 .ADDR_W(ADDR_W),
                 .ID_W  (ID_W)
               ) axi_vif,
               virtual fv_apb_if apb_vif, fv_venc_top_cfg cfg, string test_name);
    super.new(vif, axi_vif, apb_vif, cfg, test_name);
    if (!$value$plusargs("rt_tag_be_w=%d", be_w)) be_w = 128;
    if (!$value$plusargs("rt_tag_rt_w=%d", rt_w)) rt_w = 16;
    if (!$value$plusargs("rt_tag_min_left=%d", min_left)) min_left = 8;
    grp_mbs         = be_w / 16 * GrpRows;
    slice_max       = 0;
    be_n            = 0;
    be_last         = -1;
    grp_in          = 1'b0;
    grp_idx         = -1;
    grp_n           = 0;
    run_ends        = 0;
    tags_now        = 0;
    tags_max        = 0;
    release_cycle   = -1;
    runs_at_release = -1;
    // 100-cycle reads take the pipeline well past the 240-cycle target per MB
    cycles_per_mb   = 6000;
  endfunction

  // MB command taken by src (harness probe): channel, FV_MBH flags, MB row.
  function void mb_dispatch(int ch, int flags, bit f_frm_first, int mby, longint cyc);
    if (f_frm_first) first_disp[ch].push_back(cyc);
    if (ch == RtCh) begin
      if (f_frm_first) start_tags.push_back(tags_now);
      return;
    end
    if (ch != BeCh) begin
      env.fail($sformatf("MB of channel %0d dispatched, no frame planned there", ch));
      return;
    end
    if (flags[FlgRunFirst]) begin
      run_first.push_back(cyc);
      run_row.push_back(mby);
    end
    if (flags[FlgGrpFirst]) begin
      grp_in = 1'b1;
      grp_idx++;
      grp_n = 0;
    end
    grp_n++;
    if (flags[FlgGrpLast]) begin
      grp_in = 1'b0;
      grp_end.push_back(cyc);
    end
    if (flags[FlgRunLast] && be_n + 1 < be.frame_mbs[0]) run_ends++;
    be_last = cyc;
    be_n++;
  endfunction

  // Valid frame-parameter table entries of best-effort runs (harness probe), at each change.
  function void be_tags(int n, longint cyc);
    tags_now = n;
    if (n > tags_max) tags_max = n;
    if (n > TagBe)
      env.fail($sformatf(
               "%0d best-effort table entries valid at core cycle %0d, at most %0d", n, cyc, TagBe
               ));
  endfunction

  // Frame of w x h uniform random samples (every plane), from the run's seed.
  function fv_env_pkg::fv_env_frame noise_frame(int w, int h);
    fv_env_pkg::fv_env_frame f = new(w, h);
    for (int p = 0; p < 3; p++)
    for (int y = 0; y < f.plane_h(p); y++)
    for (int x = 0; x < f.plane_w(p); x++) f.set(p, x, y, 8'($urandom));
    return f;
  endfunction

  virtual function int plan();
    fv_env_pkg::fv_env_frame  f;
    fv_env_pkg::fv_env_layout lay;
    if (env.cfg.num_ch < RtCh + 1) begin
      env.fail("the tag-reserve test needs two channels");
      return -1;
    end
    env.mem_cfg.set_ideal();
    env.mem_cfg.rd_lat_min = ReadLatency;
    env.mem_cfg.rd_lat_max = ReadLatency;
    be                     = add_chan(BeCh, 1'b0);
    be.bs_size             = RingBytes;
    be.slot_cnt            = Slots;
    be.hold_rd             = 1'b1;
    be.model_setup();
    f   = noise_frame(be_w, BeH);
    lay = new(1'b1, be_w, BeH, be_w, be_w, 0, 0, be_w, BeH, be.src_base(0));
    if (be.add_frame(
        f, lay, fv_env_pkg::FV_DSC_TYPE_I, 1'b1, fv_env_pkg::FV_DSC_SLICE_ROW, 1'b1, BeQp
      ) != 0)
      return -1;
    for (int k = 0; k < fvm_dpi_pkg::fvm_dpi_slices(BeCh); k++) begin
      int len = fvm_dpi_pkg::fvm_dpi_slice(BeCh, k, fvm_dpi_pkg::FVM_SLC_LEN);
      if (len > slice_max) slice_max = len;
    end
    rt               = add_chan(RtCh, 1'b1);
    rt.hold_doorbell = 1'b1;
    rt.model_setup();
    if (add_ipp(
        rt,
        "testsrc",
        RtFrames,
        1'b1,
        rt_w,
        rt_w,
        rt_w,
        rt_w,
        0,
        0,
        rt_w,
        rt_w,
        fv_env_pkg::FV_DSC_SLICE_ROW
      ) != 0)
      return -1;
    return 0;
  endfunction

  virtual function void check_plan();
    $display("%s: channel 0: %0dx%0d noise at QP %0d, %0d staging slots, %0d-byte ring, %s %0d",
             name, be_w, BeH, BeQp, Slots, RingBytes, "largest row slice (model)", slice_max);
    if (slice_max >= RingBytes)
      env.fail($sformatf(
               "plan: a row slice of %0d bytes does not fit the %0d-byte ring", slice_max, RingBytes
               ));
  endfunction

  // The ring read: channel 0's software consumes its ring (and, from then on, at every
  // SLICE_DONE), with the interrupt service held so that the two do not read the ring at once.
  task automatic release_ring();
    isr_hold = 1'b1;
    wait (waiting_irq || done);
    release_cycle   = env.vif.core_cycle;
    runs_at_release = run_first.size();
    $display("%t %s: ring read of channel 0 at core cycle %0d (%0d after the last doorbell)",
             $time, name, release_cycle, release_cycle - db[$]);
    be.hold_rd = 1'b0;
    be.consume();
    isr_hold = 1'b0;
  endtask

  // The doorbell of the next real-time frame, at the next point of the header's rule.
  task automatic ring_rt();
    bit [31:0] st;
    int        g;
    while (!done) begin
      if (grp_in && grp_n >= MinIn && grp_n <= grp_mbs - min_left) break;
      if (be_last >= 0 && env.vif.core_cycle - be_last >= IdleGap) break;
      @(posedge env.vif.core_clk);
    end
    if (done) return;
    db_tags.push_back(tags_now);
    rt.ring_next();
    db.push_back(rt.ring_cycle[$]);
    g = grp_in ? grp_idx : -1;
    db_grp.push_back(g);
    env.rd_ok(be.ca("CH_STATUS"), st);
    db_st.push_back(st);
    $display("%t %s: doorbell %0d of channel 1 at core cycle %0d, %s %0d, %s %0d, %s 0x%08h",
             $time, name, db.size() - 1, db[$], "channel 0's group in progress", g,
             "best-effort tags held", db_tags[$], "channel 0 CH_STATUS", st);
  endtask

  virtual task automatic background();
    longint t0;
    wait (be_n >= MinIn || done);
    for (int k = 0; k < RtFrames && !done; k++) begin
      // The previous real-time frame completed (not waited for beyond ReleaseDelay)
      t0 = env.vif.core_cycle;
      while (!done && rt.n_done < k && env.vif.core_cycle - t0 < ReleaseDelay)
      @(posedge env.vif.core_clk);
      if (rt.n_done < k) break;
      ring_rt();
    end
    while (!done && env.vif.core_cycle < db[$] + ReleaseDelay) @(posedge env.vif.core_clk);
    if (done) return;
    release_ring();
    // Frames not handed over yet, one after another
    while (!done && rt.n_sub < RtFrames) begin
      wait (rt.n_done >= rt.n_sub || done);
      if (done) return;
      rt.ring_next();
      db.push_back(rt.ring_cycle[$]);
      db_grp.push_back(-1);
      db_tags.push_back(tags_now);
      db_st.push_back(0);
    end
  endtask

  virtual function void report_expired();
    $display("%s: %0d doorbells, ring read %0d, channel 1 %0d frames started, channel 0 %0d %s",
             name, db.size(), release_cycle, first_disp.exists(RtCh) ? first_disp[RtCh].size() : 0,
             be_n, "MBs dispatched");
  endfunction

  virtual function void check_end();
    longint off;
    bit     off_set = 1'b0;
    int     n_full = 0;
    longint worst = 0;
    // Status-area T_START against the observed dispatch of every frame's first MB
    foreach (chans[k]) begin
      chan_t c = chans[k];
      if (!first_disp.exists(c.ch) || first_disp[c.ch].size() != c.n_done) begin
        env.fail($sformatf(
                 "channel %0d: %0d first-MB dispatches seen for %0d frames",
                 c.ch,
                 first_disp.exists(
                   c.ch
                 ) ? first_disp[c.ch].size() : 0,
                 c.n_done
                 ));
        continue;
      end
      for (int i = 0; i < c.n_done; i++) begin
        longint o = first_disp[c.ch][i] - longint'(c.t_start[i]);
        if (!off_set) begin
          off     = o;
          off_set = 1'b1;
        end else if (o != off)
          env.fail($sformatf(
                   "channel %0d frame %0d: status T_START %0d, first MB dispatched at cycle %0d %s",
                   c.ch,
                   i,
                   c.t_start[i],
                   first_disp[c.ch][i],
                   "(offset differs)"
                   ));
      end
    end
    if (release_cycle < 0) env.fail("channel 0's ring was never read");
    if (db.size() != RtFrames)
      env.fail($sformatf("%0d of %0d doorbells rung", db.size(), RtFrames));
    // Real-time starts
    for (int j = 0; j < db.size(); j++) begin
      longint s = -1;
      longint r = db[j];
      bit     stall;
      bit     pre;
      string  where_s = "none";
      if (first_disp.exists(RtCh) && j < first_disp[RtCh].size()) s = first_disp[RtCh][j];
      if (db_grp[j] >= 0) begin
        where_s = $sformatf("group %0d", db_grp[j]);
        if (db_grp[j] < grp_end.size()) r = grp_end[db_grp[j]];
        else r = -1;
      end
      if (s < 0) begin
        env.fail($sformatf("real-time frame %0d: never started", j));
        continue;
      end
      $display("%s: measured real-time start of frame %0d: doorbell %0d, group in progress %s, %s",
               name, j, db[j], where_s,
               $sformatf(
                 "T_START %0d, %0d after the doorbell, %0d after the reference point %s %0d, %s",
                 s, s - db[j], s - r, "(bound", Bound,
                 $sformatf("best-effort tags held %0d at the doorbell, %0d at T_START)",
                           db_tags[j], j < start_tags.size() ? start_tags[j] : -1)));
      if (r < 0) env.fail($sformatf("real-time frame %0d: its doorbell's group never ended", j));
      else if (s - r > Bound)
        env.fail($sformatf(
                 "real-time frame %0d: T_START %0d cycles after the reference point, bound %0d",
                 j,
                 s - r,
                 Bound
                 ));
      if (r >= 0 && s - r > worst) worst = s - r;
      if (release_cycle >= 0 && db[j] < release_cycle && s >= release_cycle)
        env.fail($sformatf("real-time frame %0d started only after channel 0's ring was read", j));
      if (release_cycle >= 0 && db[j] < release_cycle &&
          (j >= rt.done_cycle.size() || rt.done_cycle[j] >= release_cycle))
        env.fail($sformatf("real-time frame %0d completed only after channel 0's ring read", j));
      stall = db_st[j][env.rm.lsb("CH_STATUS.RING_STALL")];
      pre   = db_st[j][env.rm.lsb("CH_STATUS.PREEMPTED")];
      if (db[j] < release_cycle && db_tags[j] == TagBe && stall && pre) n_full++;
    end
    $display("%s: worst real-time start %0d core cycles after the reference point (bound %0d); %s",
             name, worst, Bound,
             $sformatf(
               "%0d doorbells with %0d best-effort tags held, RING_STALL and PREEMPTED; %s %0d",
               n_full, TagBe, "at most best-effort tags held", tags_max));
    if (n_full == 0)
      env.fail($sformatf(
               "no doorbell while %0d best-effort tags were held behind the full ring", TagBe));
    // Channel 0: preempted group by group, resumed after the ring read, complete
    $display("%s: channel 0: %0d runs before the ring read, %0d ended before the frame's end, %s",
             name, runs_at_release, run_ends,
             $sformatf("%0d groups; %0d runs in all, the last from MB row %0d at core cycle %0d",
                       grp_idx + 1, run_first.size(), run_row.size() > 0 ? run_row[$] : -1,
                       run_first.size() > 0 ? run_first[$] : -1));
    if (runs_at_release < 2)
      env.fail($sformatf(
               "channel 0 had %0d runs before its ring read, expected two or more", runs_at_release
               ));
    if (run_first.size() <= runs_at_release || run_first[$] < release_cycle)
      env.fail("channel 0's frame was not resumed after its ring read");
    if (be_n != be.frame_mbs[0])
      env.fail($sformatf("channel 0: %0d MBs dispatched, the frame has %0d", be_n, be.frame_mbs[0]
               ));
    if (be.n_done != 1) env.fail($sformatf("channel 0: %0d frames completed of 1", be.n_done));
  endfunction

endclass
