// fv_venc_enc_rt_tag_test: real-time start while best-effort runs stopped behind full bitstream
// rings hold frame tags (doc/testplan.rst, throughput and latency; doc/sched.rst, tag reserve,
// waiting frames, run end, real-time start latency; doc/architecture.rst, frame tags; doc/ec.rst,
// admission). Every best-effort channel (CH_CLASS 0, quantum 1, one-row slices) codes one IDR
// frame of 48-pixel-wide random noise at QP 10 (QP_OVR); its software does not move
// CH_BS_RD_PTR, so the packer publishes the first row slice and waits for space (RING_STALL)
// while the rows left in staging hold their slots. The plan checks from the model's streams that
// every row slice fits the ring and that no two consecutive row slices do. +rt_tag_case= chooses:
//  - multi-camera a: channels 0 to 3 best-effort, CH_STG_SLOT_CNT 4, 48x192 (three groups),
//    CH_BS_SIZE 2,048; each run ends at its first group (run end), so four runs hold tags;
//  - multi-camera b: channels 0 and 1, CH_STG_SLOT_CNT 8, otherwise as a; they alternate one
//    group at a time (quantum 1) until their slots are used;
//  - sensor-node (two channels): channel 0 best-effort, CH_STG_SLOT_CNT 16, CH_BS_SIZE 2,048,
//    48x256 (a: four groups) or 48x288 (b: five groups); channel 1's real-time frames preempt
//    it group by group: one of them is handed over at the first MB of each run of channel 0, at
//    most FRAMES_IN_FLIGHT - 1, so that on their own the runs of channel 0 could hold every tag.
// The real-time channel (4 in a, 2 in b, 1 at sensor-node) has 32x32 IDR frames of testsrc, each
// handed over by its own doorbell. The measured doorbell comes 6,000 core cycles after the last
// source read of the best-effort channels (AR handshakes of client SRC in their source areas),
// once every earlier real-time frame has completed; 30,000 core cycles after it the best-effort
// software reads its rings and from then on consumes them at every SLICE_DONE (the frames of
// channel 1 not handed over yet follow then). Reads are answered 100 AXI cycles after their AR
// handshake.
// Observed (probes of the harness, tb_fv_venc_top): every MB command taken by src; every change
// of the frame-parameter table's valid entries of best-effort runs (CLS) with their channels.
// Checks:
//  - the case is reached: at the doorbell at least FRAMES_IN_FLIGHT - 2 table entries are valid
//    for best-effort runs, of min(best-effort channels, FRAMES_IN_FLIGHT - 2) channels or more,
//    every such channel reads CH_STATUS.BUSY and RING_STALL, no best-effort frame has completed;
//  - at most FV_TAG_BE = FRAMES_IN_FLIGHT - 2 such entries at any time (tag reserve);
//  - T_START of the measured frame (dispatch of its first MB; the status area's T_START tick
//    equals it up to one offset for every frame) at most 1,500 core cycles after the doorbell
//    and before the ring read, no best-effort group started in between, and the frame complete
//    before the ring read;
//  - every best-effort frame preempted (a run ending before the frame: RUN_LAST without
//    FRM_LAST), resumed after its ring read (RUN_FIRST without FRM_FIRST) and completed with
//    FSTAT OK; every stream, status area and reconstruction is checked as in the other encoding
//    tests (model, ffmpeg).
class fv_venc_enc_rt_tag_test #(
  int DATA_W     = 128,
  int ADDR_W     = 40,
  int ID_W       = 4,
  int MAX_RD_OUT = 32,
  int MAX_WR_OUT = 16
) extends fv_venc_enc_test #(DATA_W, ADDR_W, ID_W, MAX_RD_OUT, MAX_WR_OUT);

  typedef fv_env_pkg::fv_env_addr_t addr_t;

  localparam longint Bound = 1500;  // core cycles (the requirements' real-time start target)
  localparam int ReadLatency = 100;  // AXI cycles
  localparam longint DoorbellDelay = 6000;  // core cycles from the last best-effort source read
  localparam longint ReleaseDelay = 30000;  // core cycles from the doorbell to the ring read
  localparam int RingBytes = 2048;
  localparam int BeQp = 10;
  localparam int BeW = 48;
  localparam int RtW = 32;
  localparam int SrcId = 1;  // AXI ID of client SRC (doc/interfaces.rst)
  localparam int FlgFrmFirst = 0;  // FV_MBF_FRM_FIRST (doc/interfaces.rst, MB header flags)
  localparam int FlgFrmLast = 1;  // FV_MBF_FRM_LAST
  localparam int FlgRunFirst = 2;  // FV_MBF_RUN_FIRST
  localparam int FlgRunLast = 3;  // FV_MBF_RUN_LAST
  localparam int FlgGrpFirst = 4;  // FV_MBF_GRP_FIRST

  string case_name;
  bit sensor;  // one best-effort channel, preempted by real-time frames
  int n_be;  // best-effort channels 0 .. n_be - 1
  int rt_ch;
  int slots;  // CH_STG_SLOT_CNT of the best-effort channels
  int be_h;
  int n_pre_max;  // real-time frames that preempt the best-effort runs before the measured one
  int tag_n;  // frame tags (CFG_FRAMES_IN_FLIGHT)
  int tag_be;  // tags best-effort runs may hold (doc/sched.rst, tag reserve)
  chan_t be[$];
  chan_t rt;
  int slice_max;  // largest row slice of the best-effort frames (model)
  int pair_min;  // smallest sum of two consecutive row slices of one frame (model)
  // Best-effort source reads
  addr_t src_lo[$];
  addr_t src_hi[$];
  int n_src;
  longint last_src;
  // Frame-parameter table: valid entries of best-effort runs and the channel of every entry
  int tag_be_mask;
  longint tag_chs;
  int tag_be_max;  // most best-effort entries valid at once
  longint tag_be_max_cycle;
  int tag_be_max_db;  // most before the doorbell
  // Observed dispatches
  longint first_disp[int][$];  // per channel: dispatch of each frame's first MB
  longint rt_disp[$];  // first MB of each real-time frame
  int be_n[int];  // MBs dispatched per best-effort channel
  int be_early_end[int];  // runs ended before the frame's end
  longint be_end_cyc[int][$];
  int be_resume[int];  // resumptions
  longint be_resume_cyc[int][$];
  int be_resume_row[int][$];
  longint be_grp_cyc[$];  // dispatch of every best-effort group's first MB
  bit be_run_new;  // a run of a best-effort channel has started (first MB dispatched)
  // Doorbells and ring read
  int n_pre;  // preempting real-time frames handed over
  longint pre_db[$];
  int meas_idx;  // the measured real-time frame (index in the channel's frames)
  longint db_start;
  longint db_cycle;
  longint release_cycle;
  int tags_at_db;  // best-effort entries valid at the doorbell
  int tag_chs_at_db[int];  // their channels: entries per channel
  bit [31:0] st_at_db[int];  // CH_STATUS of each best-effort channel right before the doorbell
  int done_at_db;
  int be_n_at_db[int];

  function new(virtual tb_fv_venc_top_if vif,
               virtual fv_axi_if #(
                 .DATA_W(DATA_W),
                 .ADDR_W(ADDR_W),
                 .ID_W  (ID_W)
               ) axi_vif,
               virtual fv_apb_if apb_vif, fv_venc_top_cfg cfg, string test_name);
    super.new(vif, axi_vif, apb_vif, cfg, test_name);
    if (!$value$plusargs("rt_tag_case=%s", case_name)) case_name = "a";
    sensor           = cfg.num_ch < 5;
    n_be             = sensor ? 1 : (case_name == "b" ? 2 : 4);
    rt_ch            = n_be;
    slots            = sensor ? 16 : (case_name == "b" ? 8 : 4);
    be_h             = sensor ? (case_name == "b" ? 288 : 256) : 192;
    tag_n            = int'(cfg.frames_in_flight);
    tag_be           = tag_n - 2;
    n_pre_max        = sensor ? tag_n - 1 : 0;
    slice_max        = 0;
    pair_min         = -1;
    n_src            = 0;
    last_src         = -1;
    tag_be_mask      = 0;
    tag_chs          = 0;
    tag_be_max       = 0;
    tag_be_max_cycle = -1;
    tag_be_max_db    = 0;
    be_run_new       = 1'b0;
    n_pre            = 0;
    meas_idx         = -1;
    db_start         = -1;
    db_cycle         = -1;
    release_cycle    = -1;
    tags_at_db       = -1;
    done_at_db       = -1;
    // 100-cycle reads take the pipeline well past the 240-cycle target per MB
    cycles_per_mb    = 6000;
  endfunction

  function int popcount(int v);
    int n = 0;
    for (int t = 0; t < 32; t++) n += v[t];
    return n;
  endfunction

  // Table entries of best-effort runs (harness probe, on every change): bit t of be_mask is
  // entry t valid with CLS best-effort; chs holds the channel of entry t in bits 8 t + 7 .. 8 t.
  function void tag_change(int be_mask, longint chs, longint cyc);
    int n = popcount(be_mask);
    tag_be_mask = be_mask;
    tag_chs     = chs;
    if (n > tag_be_max) begin
      tag_be_max       = n;
      tag_be_max_cycle = cyc;
    end
    if (db_cycle < 0 && n > tag_be_max_db) tag_be_max_db = n;
  endfunction

  function bit is_be(int ch);
    return ch >= 0 && ch < n_be;
  endfunction

  // MB command taken by src (harness probe): channel, FV_MBF_* flags, MB row.
  function void mb_dispatch(int ch, int flags, bit f_frm_first, int mby, longint cyc);
    if (f_frm_first) first_disp[ch].push_back(cyc);
    if (ch == rt_ch) begin
      if (f_frm_first) rt_disp.push_back(cyc);
      return;
    end
    if (!is_be(ch)) begin
      env.fail($sformatf("MB of channel %0d dispatched, no frame planned there", ch));
      return;
    end
    if (!be_n.exists(ch)) begin
      be_n[ch]         = 0;
      be_early_end[ch] = 0;
      be_resume[ch]    = 0;
    end
    be_n[ch]++;
    if (flags[FlgGrpFirst]) be_grp_cyc.push_back(cyc);
    if (flags[FlgRunFirst]) be_run_new = 1'b1;
    if (flags[FlgRunLast] && !flags[FlgFrmLast]) begin
      be_early_end[ch]++;
      be_end_cyc[ch].push_back(cyc);
    end
    if (flags[FlgRunFirst] && !flags[FlgFrmFirst]) begin
      be_resume[ch]++;
      be_resume_cyc[ch].push_back(cyc);
      be_resume_row[ch].push_back(mby);
    end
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
    int n_rt = 1 + n_pre_max;
    if (case_name != "a" && case_name != "b") begin
      env.fail($sformatf("+rt_tag_case=%s: a or b", case_name));
      return -1;
    end
    if (int'(env.cfg.num_ch) < rt_ch + 1 || tag_be < 1) begin
      env.fail($sformatf(
               "the tag-reserve test needs %0d channels and 3 frame tags (%0d, %0d)",
               rt_ch + 1,
               env.cfg.num_ch,
               tag_n
               ));
      return -1;
    end
    env.mem_cfg.set_ideal();
    env.mem_cfg.rd_lat_min = ReadLatency;
    env.mem_cfg.rd_lat_max = ReadLatency;
    for (int k = 0; k < n_be; k++) begin
      fv_env_pkg::fv_env_frame  f;
      fv_env_pkg::fv_env_layout lay;
      int                       prev = -1;
      chan_t                    c = add_chan(k, 1'b0);
      c.bs_size  = RingBytes;
      c.slot_cnt = slots;
      c.quantum  = 1;
      c.hold_rd  = 1'b1;
      c.model_setup();
      f   = noise_frame(BeW, be_h);
      lay = new(1'b1, BeW, be_h, BeW, BeW, 0, 0, BeW, be_h, c.src_base(0));
      if (c.add_frame(
          f, lay, fv_env_pkg::FV_DSC_TYPE_I, 1'b1, fv_env_pkg::FV_DSC_SLICE_ROW, 1'b1, BeQp
        ) != 0)
        return -1;
      for (int s = 0; s < fvm_dpi_pkg::fvm_dpi_slices(k); s++) begin
        int len = fvm_dpi_pkg::fvm_dpi_slice(k, s, fvm_dpi_pkg::FVM_SLC_LEN);
        if (len > slice_max) slice_max = len;
        if (prev >= 0 && (pair_min < 0 || prev + len < pair_min)) pair_min = prev + len;
        prev = len;
      end
      be.push_back(c);
      src_lo.push_back(c.src_base(0));
      src_hi.push_back(c.src_base(1) - 1);
    end
    rt               = add_chan(rt_ch, 1'b1);
    rt.hold_doorbell = 1'b1;
    rt.vary_idr_id   = 1'b1;
    rt.model_setup();
    for (int i = 0; i < n_rt; i++) begin
      fv_env_pkg::fv_env_frame  f = lavfi_frame("testsrc", RtW, RtW, n_rt, i);
      fv_env_pkg::fv_env_layout lay;
      if (f == null) return -1;
      lay = new(1'b1, RtW, RtW, RtW, RtW, 0, 0, RtW, RtW, rt.src_base(i));
      if (rt.add_frame(f, lay, fv_env_pkg::FV_DSC_TYPE_I, 1'b1, fv_env_pkg::FV_DSC_SLICE_ROW) != 0)
        return -1;
    end
    return 0;
  endfunction

  virtual function void check_plan();
    $display("%s: case %s: %0d best-effort channels, %0dx%0d noise at QP %0d, %0d %s %0d, %s",
             name, case_name, n_be, BeW, be_h, BeQp, slots, "staging slots, ring", RingBytes,
             $sformatf("largest row slice %0d bytes, two consecutive at least %0d (model); %s %0d",
                       slice_max, pair_min, "real-time channel", rt_ch));
    if (slice_max >= RingBytes)
      env.fail($sformatf(
               "plan: a row slice of %0d bytes does not fit the %0d-byte ring", slice_max, RingBytes
               ));
    if (pair_min < RingBytes)
      env.fail($sformatf(
               "plan: two row slices of %0d bytes fit the %0d-byte ring, it would not fill",
               pair_min,
               RingBytes
               ));
  endfunction

  // AR handshakes of client SRC in the best-effort channels' source areas.
  task automatic src_watch();
    while (!done) begin
      addr_t a;
      @(posedge env.axi_vif.aclk);
      if (!env.axi_vif.arvalid || !env.axi_vif.arready || int'(env.axi_vif.arid) != SrcId) continue;
      a = addr_t'(env.axi_vif.araddr);
      foreach (src_lo[k]) begin
        if (a < src_lo[k] || a > src_hi[k]) continue;
        last_src = env.vif.core_cycle;
        n_src++;
      end
    end
  endtask

  // The ring read: the best-effort software consumes its rings (and, from then on, at every
  // SLICE_DONE), with the interrupt service held so that the two do not read a ring at once.
  task automatic release_rings();
    isr_hold = 1'b1;
    wait (waiting_irq || done);
    release_cycle = env.vif.core_cycle;
    $display("%t %s: ring read of the best-effort channels at core cycle %0d (%0d after the %s",
             $time, name, release_cycle, release_cycle - db_cycle, "doorbell)");
    foreach (be[k]) begin
      be[k].hold_rd = 1'b0;
      be[k].consume();
    end
    isr_hold = 1'b0;
  endtask

  virtual task automatic background();
    fork
      src_watch();
    join_none
    wait (n_src > 0 || done);
    // Preempting real-time frames (sensor-node), then the best-effort channels stopped: no
    // source read for DoorbellDelay and every real-time frame handed over completed
    while (!done) begin
      if (be_run_new && n_pre < n_pre_max) begin
        be_run_new = 1'b0;
        rt.ring_next();
        pre_db.push_back(rt.ring_cycle[$]);
        n_pre++;
        $display("%t %s: preempting real-time frame %0d handed over at core cycle %0d", $time,
                 name, n_pre - 1, rt.ring_cycle[$]);
        continue;
      end
      if (rt.n_done == rt.n_sub && env.vif.core_cycle - last_src >= DoorbellDelay) break;
      @(posedge env.vif.core_clk);
    end
    if (done) return;
    foreach (be[k]) begin
      bit [31:0] st;
      env.rd_ok(be[k].ca("CH_STATUS"), st);
      st_at_db[be[k].ch]   = st;
      be_n_at_db[be[k].ch] = be_n.exists(be[k].ch) ? be_n[be[k].ch] : 0;
    end
    done_at_db = 0;
    foreach (be[k]) done_at_db += be[k].n_done;
    db_start = env.vif.core_cycle;
    meas_idx = rt.n_sub;
    rt.ring_next();
    db_cycle   = rt.ring_cycle[$];
    tags_at_db = popcount(tag_be_mask);
    for (int t = 0; t < tag_n; t++) begin
      int c;
      if (!tag_be_mask[t]) continue;
      c                = int'(tag_chs[8*t+:8]);
      tag_chs_at_db[c] = tag_chs_at_db.exists(c) ? tag_chs_at_db[c] + 1 : 1;
    end
    $display("%t %s: doorbell of channel %0d (frame %0d) at core cycle %0d, %0d after the last %s",
             $time, name, rt_ch, meas_idx, db_cycle, db_cycle - last_src,
             $sformatf("best-effort source read; %0d best-effort tags valid", tags_at_db));
    while (!done && env.vif.core_cycle < db_cycle + ReleaseDelay) @(posedge env.vif.core_clk);
    if (done) return;
    release_rings();
    if (rt.n_sub < rt.descs.size()) rt.ring_held_doorbell();
  endtask

  virtual function void report_expired();
    $display("%s: doorbell %0d, ring read %0d, %0d real-time first MBs, %0d best-effort tags %s",
             name, db_cycle, release_cycle, rt_disp.size(), tags_at_db, "valid at the doorbell");
  endfunction

  // Status-area T_START against the observed dispatch of every frame's first MB (one offset).
  function void check_t_start();
    longint off;
    bit     off_set = 1'b0;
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
  endfunction

  virtual function void check_end();
    longint rt_first = -1;
    longint rt_done = -1;
    int     n_grp = 0;
    int     n_chs = 0;
    check_t_start();
    if (db_cycle < 0) begin
      env.fail($sformatf("channel %0d's measured doorbell was never rung", rt_ch));
      return;
    end
    if (release_cycle < 0) env.fail("the best-effort rings were never read");
    // The case: best-effort runs stopped behind full rings hold tags at the doorbell
    $display("%s: at the doorbell: %0d best-effort tags valid (%0d channels), at most %0d %s %0d",
             name, tags_at_db, tag_chs_at_db.size(), tag_be_max_db,
             "before it, at most at any time", tag_be_max);
    foreach (be[k]) begin
      int ch = be[k].ch;
      int nt = tag_chs_at_db.exists(ch) ? tag_chs_at_db[ch] : 0;
      $display("%s: channel %0d at the doorbell: CH_STATUS 0x%08h, %0d tags, %0d of %0d MBs %s",
               name, ch, st_at_db[ch], nt, be_n_at_db[ch], be[k].frame_mbs[0], "dispatched");
      if (nt == 0) continue;
      n_chs++;
      if (!st_at_db[ch][env.rm.lsb(
          "CH_STATUS.BUSY"
        )] || !st_at_db[ch][env.rm.lsb(
          "CH_STATUS.RING_STALL"
        )])
        env.fail($sformatf(
                 "channel %0d holds %0d tags, CH_STATUS 0x%08h before the doorbell %s",
                 ch,
                 nt,
                 st_at_db[ch],
                 "(BUSY and RING_STALL expected)"
                 ));
    end
    if (tags_at_db < tag_be || n_chs < (n_be < tag_be ? n_be : tag_be))
      env.fail($sformatf(
               "case not reached: %0d best-effort tags of %0d channels valid at the doorbell %s",
               tags_at_db,
               n_chs,
               $sformatf(
                 "(runs stopped behind full rings hold at least %0d)", tag_be
               )
               ));
    if (done_at_db != 0)
      env.fail($sformatf("case not reached: %0d best-effort frames done at the doorbell", done_at_db
               ));
    if (tag_be_max > tag_be)
      env.fail($sformatf(
               "%0d table entries of best-effort runs valid at core cycle %0d, at most %0d %s",
               tag_be_max,
               tag_be_max_cycle,
               tag_be,
               "(tag reserve)"
               ));
    // Real-time start of the measured frame
    if (meas_idx >= 0 && meas_idx < rt_disp.size()) rt_first = rt_disp[meas_idx];
    if (meas_idx >= 0 && meas_idx < rt.done_cycle.size()) rt_done = rt.done_cycle[meas_idx];
    foreach (be_grp_cyc[i])
    if (be_grp_cyc[i] >= db_start && (rt_first < 0 || be_grp_cyc[i] < rt_first)) n_grp++;
    if (rt_first < 0) env.fail($sformatf("channel %0d's measured frame never started", rt_ch));
    else begin
      $display("%s: measured real-time start: T_START %0d core cycles after the doorbell %s%0d%s",
               name, rt_first - db_cycle, "(bound ", Bound,
               $sformatf("), %0d before the ring read; status T_START %0d",
                         release_cycle - rt_first,
                         meas_idx < rt.t_start.size() ? rt.t_start[meas_idx] : 0));
      if (rt_first - db_cycle > Bound)
        env.fail($sformatf(
                 "channel %0d: T_START %0d core cycles after its doorbell, bound %0d",
                 rt_ch,
                 rt_first - db_cycle,
                 Bound
                 ));
      if (release_cycle >= 0 && rt_first >= release_cycle)
        env.fail($sformatf("channel %0d started only after the best-effort rings were read", rt_ch
                 ));
      if (n_grp != 0)
        env.fail($sformatf("%0d best-effort groups started between the doorbell and T_START", n_grp
                 ));
    end
    if (rt_done < 0) env.fail($sformatf("channel %0d's measured frame never completed", rt_ch));
    else begin
      $display("%s: channel %0d's measured frame seen complete %0d core cycles after the doorbell",
               name, rt_ch, rt_done - db_cycle);
      if (release_cycle >= 0 && rt_done >= release_cycle)
        env.fail($sformatf(
                 "channel %0d's measured frame completed only after the rings were read (%0d %s)",
                 rt_ch,
                 rt_done - db_cycle,
                 "core cycles after its doorbell"
                 ));
    end
    foreach (pre_db[i])
    $display(
      "%s: preempting real-time frame %0d: doorbell at %0d, first MB %0d cycles later",
      name,
      i,
      pre_db[i],
      i < rt_disp.size() ? rt_disp[i] - pre_db[i] : -1
    );
    // Preemption, resumption after the ring read, completion of every best-effort frame
    foreach (be[k]) begin
      int    ch = be[k].ch;
      int    n_after = 0;
      string rs = "";
      if (!be_n.exists(ch)) begin
        env.fail($sformatf("channel %0d: no MB dispatched", ch));
        continue;
      end
      foreach (be_resume_cyc[ch][i]) begin
        if (release_cycle >= 0 && be_resume_cyc[ch][i] >= release_cycle) n_after++;
        rs = {rs, $sformatf(" %0d (MB row %0d)", be_resume_cyc[ch][i], be_resume_row[ch][i])};
      end
      $display("%s: channel %0d: %0d runs ended before the frame's end, %0d resumptions%s, %s",
               name, ch, be_early_end[ch], be_resume[ch], rs,
               $sformatf("%0d of them after the ring read", n_after));
      if (be_early_end[ch] == 0) env.fail($sformatf("channel %0d's frame was never preempted", ch));
      if (n_after == 0)
        env.fail($sformatf("channel %0d's frame was not resumed after its ring read", ch));
      if (be_n[ch] != be[k].frame_mbs[0])
        env.fail(
          $sformatf(
          "channel %0d: %0d MBs dispatched, the frame has %0d", ch, be_n[ch], be[k].frame_mbs[0]));
      if (be[k].n_done != 1)
        env.fail($sformatf("channel %0d: %0d frames completed of 1", ch, be[k].n_done));
    end
  endfunction

endclass
