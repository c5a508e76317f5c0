// fv_venc_enc_rt_held_ring_test: real-time start while a best-effort channel's bitstream ring
// stays full (doc/testplan.rst, throughput and latency; doc/sched.rst, run end, group readiness,
// real-time start latency; doc/ec.rst, admission). Channel 0 is best-effort (CH_CLASS 0,
// CH_STG_SLOT_CNT 4, CH_BS_SIZE 2,048, one-row slices) and codes one IDR frame of 48x128 random
// noise at QP 10 (QP_OVR), two groups; with +rt_held_slots=8, CH_STG_SLOT_CNT 8 and 48x192 (three
// groups). Every row slice is under 2,048 bytes (from the model's stream, checked by the plan).
// Its software does not move CH_BS_RD_PTR, so the packer publishes what fits and waits for space
// (RING_STALL), the rows left in staging hold their slots and the channel's source reads stop at a
// group end. Channel 1 is real-time with one 32x32 IDR frame of testsrc (one-row slices), handed
// over by one doorbell whose CH_DESC_HEAD write starts 4,000 core cycles after channel 0's last
// source read (AR handshake of client SRC in channel 0's source area); 30,000 core cycles after
// the doorbell channel 0's software reads its ring, moves CH_BS_RD_PTR and from then on consumes
// it at every SLICE_DONE. Every read is answered 100 AXI cycles after its AR handshake, READY
// always high.
// Observed (probe of the harness, tb_fv_venc_top): every MB command taken by src, with its
// channel, flags and MB row. Definitions: the doorbell is the core cycle at which the CH_DESC_HEAD
// write completes on APB; T_START of a frame is the dispatch of its first MB (FRM_FIRST), and the
// status area's T_START tick must equal it up to one constant offset for both frames. Checks:
//  - at the doorbell channel 0's ring is stalled (CH_STATUS.RING_STALL) and its frame unfinished;
//  - channel 0's run stops where doc/sched.rst (run end) puts it: with 4 slots at the end of its
//    first group (RUN_LAST), before the doorbell; with 8 slots with its second group's last MB
//    held until the doorbell, then dispatched as the run's last before channel 1's first MB; no
//    group of channel 0 starts between the doorbell write and channel 1's first MB;
//  - channel 1's T_START at most 1,500 core cycles after the doorbell, and before the ring read;
//  - channel 1's frame completes (CH_DESC_TAIL seen moved) before the ring read;
//  - channel 0's CH_STATUS.PREEMPTED, polled on APB from the doorbell to the ring read, reads 1
//    in every read that starts once channel 1 has been dispatched or 1,500 cycles after the
//    doorbell and ends before channel 1's frame is seen complete (at least one such read);
//  - channel 0 resumes (a RUN_FIRST MB of its frame) after the ring read and its frame
//    completes with FSTAT OK; every stream, status area and reconstruction is checked as in the
//    other encoding tests (model, ffmpeg).
// Figures: doorbell to T_START, doorbell to channel 1's completion, channel 0's MBs dispatched
// before the doorbell, its resumption (MB row, cycles after the ring read), the largest gap
// between channel 0's source reads before the doorbell.
class fv_venc_enc_rt_held_ring_test #(
  int DATA_W     = 128,
  int ADDR_W     = 40,
  int ID_W       = 4,
  int MAX_RD_OUT = 32,
  int MAX_WR_OUT = 16
) extends fv_venc_enc_test #(DATA_W, ADDR_W, ID_W, MAX_RD_OUT, MAX_WR_OUT);

  typedef fv_env_pkg::fv_env_addr_t addr_t;

  localparam int BeCh = 0;
  localparam int RtCh = 1;
  localparam longint Bound = 1500;  // core cycles (the requirements' real-time start target)
  localparam int ReadLatency = 100;  // AXI cycles
  localparam longint DoorbellDelay = 4000;  // core cycles from channel 0's last source read
  localparam longint ReleaseDelay = 30000;  // core cycles from the doorbell to the ring read
  localparam int PollGap = 100;  // core cycles between two CH_STATUS reads of channel 0
  localparam int RingBytes = 2048;
  localparam int BeQp = 10;
  localparam int BeW = 48;
  localparam int RtW = 32;
  localparam int GrpRows = 4;
  localparam int SrcId = 1;  // AXI ID of client SRC (doc/interfaces.rst)
  localparam int FlgRunFirst = 2;  // FV_MBF_RUN_FIRST (doc/interfaces.rst, MB header flags)
  localparam int FlgRunLast = 3;  // FV_MBF_RUN_LAST
  localparam int FlgGrpFirst = 4;  // FV_MBF_GRP_FIRST

  int slots;  // CH_STG_SLOT_CNT of channel 0
  int be_h;
  chan_t be;
  chan_t rt;
  int slice_max;  // largest row slice of channel 0 (model)
  // Channel 0's source reads
  addr_t src_lo;
  addr_t src_hi;
  int n_src;
  longint last_src;
  longint max_src_gap;
  // Observed dispatches
  longint first_disp[int][$];  // per channel: dispatch of each frame's first MB
  int be_n;  // MBs of channel 0 dispatched
  longint be_cyc[$];  // per MB of channel 0 in dispatch order: cycle, flags, MB row
  int be_flg[$];
  int be_row[$];
  int be_n_at_db;  // MBs of channel 0 dispatched when the doorbell write starts
  longint rt_first;
  longint be_resume;  // dispatch of channel 0's first RUN_FIRST MB after the doorbell
  int be_resume_row;
  int be_resume_n;  // MBs of channel 0 dispatched before it
  // Doorbell (start of the CH_DESC_HEAD write, its completion) and ring read
  longint db_start;
  longint db_cycle;
  longint release_cycle;
  bit [31:0] st_at_db;  // channel 0's CH_STATUS read right after the doorbell
  int done_at_db;
  // CH_STATUS reads of channel 0 between the doorbell and the ring read
  longint pr_t0[$];
  longint pr_t1[$];
  bit pr_val[$];

  function new(virtual tb_fv_venc_top_if vif,
               virtual fv_axi_if #(
                 .DATA_W(DATA_W),
                 .ADDR_W(ADDR_W),
                 .ID_W  (ID_W)
               ) axi_vif,
               virtual fv_apb_if apb_vif, fv_venc_top_cfg cfg, string test_name);
    super.new(vif, axi_vif, apb_vif, cfg, test_name);
    if (!$value$plusargs("rt_held_slots=%d", slots)) slots = 4;
    be_h          = (slots == 8) ? 192 : 128;
    slice_max     = 0;
    n_src         = 0;
    last_src      = -1;
    max_src_gap   = 0;
    be_n          = 0;
    be_n_at_db    = -1;
    db_start      = -1;
    rt_first      = -1;
    be_resume     = -1;
    be_resume_row = -1;
    be_resume_n   = -1;
    db_cycle      = -1;
    release_cycle = -1;
    st_at_db      = 0;
    done_at_db    = -1;
    // 100-cycle reads take the pipeline well past the 240-cycle target per MB
    cycles_per_mb = 6000;
  endfunction

  // MB command taken by src (harness probe): channel, FV_MBF_* flags, MB row.
  function void mb_dispatch(int ch, int flags, bit f_frm_first, int mby, longint cyc);
    if (f_frm_first) first_disp[ch].push_back(cyc);
    if (ch == RtCh) begin
      if (rt_first < 0) rt_first = cyc;
      return;
    end
    if (ch != BeCh) begin
      env.fail($sformatf("MB of channel %0d dispatched, no frame planned there", ch));
      return;
    end
    be_cyc.push_back(cyc);
    be_flg.push_back(flags);
    be_row.push_back(mby);
    if (db_start >= 0 && be_resume < 0 && flags[FlgRunFirst]) begin
      be_resume     = cyc;
      be_resume_row = mby;
      be_resume_n   = be_n;
    end
    be_n++;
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
      env.fail("the held-ring real-time start test needs two channels");
      return -1;
    end
    if (slots != 4 && slots != 8) begin
      env.fail($sformatf("+rt_held_slots=%0d: 4 or 8", slots));
      return -1;
    end
    env.mem_cfg.set_ideal();
    env.mem_cfg.rd_lat_min = ReadLatency;
    env.mem_cfg.rd_lat_max = ReadLatency;
    be                     = add_chan(BeCh, 1'b0);
    be.bs_size             = RingBytes;
    be.slot_cnt            = slots;
    be.hold_rd             = 1'b1;
    be.model_setup();
    f   = noise_frame(BeW, be_h);
    lay = new(1'b1, BeW, be_h, BeW, BeW, 0, 0, BeW, be_h, be.src_base(0));
    if (be.add_frame(
        f, lay, fv_env_pkg::FV_DSC_TYPE_I, 1'b1, fv_env_pkg::FV_DSC_SLICE_ROW, 1'b1, BeQp
      ) != 0)
      return -1;
    for (int k = 0; k < fvm_dpi_pkg::fvm_dpi_slices(BeCh); k++) begin
      int len = fvm_dpi_pkg::fvm_dpi_slice(BeCh, k, fvm_dpi_pkg::FVM_SLC_LEN);
      if (len > slice_max) slice_max = len;
    end
    src_lo           = be.src_base(0);
    src_hi           = be.src_base(1) - 1;
    rt               = add_chan(RtCh, 1'b1);
    rt.hold_doorbell = 1'b1;
    rt.model_setup();
    if (add_ipp(
        rt, "testsrc", 1, 1'b1, RtW, RtW, RtW, RtW, 0, 0, RtW, RtW, fv_env_pkg::FV_DSC_SLICE_ROW
      ) != 0)
      return -1;
    return 0;
  endfunction

  virtual function void check_plan();
    $display("%s: channel 0: %0dx%0d noise at QP %0d, %0d staging slots, %0d-byte ring, %s %0d",
             name, BeW, be_h, BeQp, slots, RingBytes, "largest row slice (model)", slice_max);
    if (slice_max >= RingBytes)
      env.fail($sformatf(
               "plan: a row slice of %0d bytes does not fit the %0d-byte ring", slice_max, RingBytes
               ));
  endfunction

  // AR handshakes of client SRC in channel 0's source area.
  task automatic src_watch();
    while (!done) begin
      @(posedge env.axi_vif.aclk);
      if (env.axi_vif.arvalid && env.axi_vif.arready && int'(env.axi_vif.arid) == SrcId &&
          addr_t'(env.axi_vif.araddr) >= src_lo && addr_t'(env.axi_vif.araddr) <= src_hi) begin
        if (db_cycle < 0) begin
          if (n_src > 0 && env.vif.core_cycle - last_src > max_src_gap)
            max_src_gap = env.vif.core_cycle - last_src;
          last_src = env.vif.core_cycle;
        end
        n_src++;
      end
    end
  endtask

  // The ring read: channel 0's software consumes its ring (and, from then on, at every
  // SLICE_DONE), with the interrupt service held so that the two do not read the ring at once.
  task automatic release_ring();
    isr_hold = 1'b1;
    wait (waiting_irq || done);
    release_cycle = env.vif.core_cycle;
    $display("%t %s: ring read of channel 0 at core cycle %0d (%0d after the doorbell)", $time,
             name, release_cycle, release_cycle - db_cycle);
    be.hold_rd = 1'b0;
    be.consume();
    isr_hold = 1'b0;
  endtask

  virtual task automatic background();
    bit [31:0] st;
    fork
      src_watch();
    join_none
    // 4,000 core cycles without a source read of channel 0 after its last one
    wait (n_src > 0 || done);
    while (!done && env.vif.core_cycle - last_src < DoorbellDelay) @(posedge env.vif.core_clk);
    if (done) return;
    be_n_at_db = be_n;
    done_at_db = be.n_done;
    db_start   = env.vif.core_cycle;
    rt.ring_next();
    db_cycle = rt.ring_cycle[$];
    $display("%t %s: doorbell of channel 1 at core cycle %0d, %0d after channel 0's last %s %0d",
             $time, name, db_cycle, db_cycle - last_src, "source read; channel 0 MBs dispatched",
             be_n_at_db);
    env.rd_ok(be.ca("CH_STATUS"), st_at_db);
    // CH_STATUS of channel 0 until the ring read
    while (!done && env.vif.core_cycle + longint'(2 * PollGap) < db_cycle + ReleaseDelay) begin
      longint t0 = env.vif.core_cycle;
      env.rd_ok(be.ca("CH_STATUS"), st);
      pr_t0.push_back(t0);
      pr_t1.push_back(env.vif.core_cycle);
      pr_val.push_back(st[env.rm.lsb("CH_STATUS.PREEMPTED")]);
      env.wait_core(PollGap);
    end
    while (!done && env.vif.core_cycle < db_cycle + ReleaseDelay) @(posedge env.vif.core_clk);
    if (done) return;
    release_ring();
  endtask

  virtual function void report_expired();
    $display("%s: doorbell %0d, ring read %0d, channel 1 first MB %0d, channel 0 %0d MBs %s", name,
             db_cycle, release_cycle, rt_first, be_n, "dispatched");
  endfunction

  // MBs of channel 0 dispatched from the start of the doorbell write to channel 1's first MB.
  function int be_n_between();
    int n = 0;
    foreach (be_cyc[i]) if (be_cyc[i] >= db_start && (rt_first < 0 || be_cyc[i] < rt_first)) n++;
    return n;
  endfunction

  // Where channel 0's run stops (doc/sched.rst, run end). With 4 slots its next group needs every
  // slot of the channel and they are not free at the decision (rows held by the full ring): the
  // run ends at its first group, before the doorbell. With 8 slots the run continues past its
  // first group (its four slots are free) and holds the second group's last MB, as the third
  // group's slots are not free but CH_STG_SLOT_CNT - 1 covers it; the doorbell ends the run at
  // that MB, before channel 1's first MB. No further group of channel 0 starts between the
  // doorbell and channel 1's first MB (doc/sched.rst, real-time start latency).
  function void check_stop();
    int grp_mbs = BeW / 16 * GrpRows;
    int stop = (slots == 4) ? grp_mbs : 2 * grp_mbs - 1;
    if (be_n_at_db != stop) begin
      env.fail($sformatf(
               "channel 0 had %0d MBs dispatched at the doorbell; its run stops at %0d %s",
               be_n_at_db,
               stop,
               slots == 4 ? "(the end of its first group)" : "(its second group's last MB held)"
               ));
      return;
    end
    if (slots == 4 && !be_flg[stop-1][FlgRunLast])
      env.fail("channel 0's first group ended without RUN_LAST (the run did not end there)");
    if (slots == 8) begin
      if (be_cyc.size() <= stop || !be_flg[stop][FlgRunLast] ||
          (rt_first >= 0 && be_cyc[stop] > rt_first))
        env.fail("channel 0's held MB was not dispatched as its run's last before channel 1 ran");
      else
        $display(
          "%s: channel 0's held MB (the second group's last, RUN_LAST) dispatched at %s",
          name,
          $sformatf(
            "core cycle %0d; doorbell write from %0d to %0d", be_cyc[stop], db_start, db_cycle
          )
        );
    end
    foreach (be_cyc[i])
    if (be_cyc[i] >= db_start && rt_first >= 0 && be_cyc[i] < rt_first && be_flg[i][FlgGrpFirst])
      env.fail($sformatf("channel 0's MB %0d (a group's first) dispatched before channel 1 ran", i
               ));
  endfunction

  virtual function void check_end();
    longint off;
    bit     off_set = 1'b0;
    longint rt_done = -1;
    int     n_win = 0;
    int     n_zero = 0;
    longint first_zero = -1;
    int     be_mbs = be.frame_mbs[0];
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
    if (db_cycle < 0) begin
      env.fail("channel 1's doorbell was never rung");
      return;
    end
    if (release_cycle < 0) env.fail("channel 0's ring was never read");
    if (rt.done_cycle.size() > 0) rt_done = rt.done_cycle[0];
    // The race: channel 0 stalled on its ring, its frame unfinished, at the doorbell
    $display(
      "%s: at the doorbell: channel 0 CH_STATUS 0x%08h, %0d of %0d MBs dispatched %s %0d, %s", name,
      st_at_db, be_n_at_db, be_mbs, "(last in MB row", be_n_at_db > 0 ? be_row[be_n_at_db-1] : -1,
      $sformatf("%0d source reads, largest gap between them %0d core cycles)", n_src, max_src_gap));
    if (!st_at_db[env.rm.lsb("CH_STATUS.RING_STALL")])
      env.fail("channel 0's CH_STATUS.RING_STALL was 0 right after the doorbell");
    if (done_at_db != 0 || be_n_at_db >= be_mbs)
      env.fail($sformatf(
               "channel 0 had %0d of %0d MBs dispatched and %0d frames done at the doorbell",
               be_n_at_db,
               be_mbs,
               done_at_db
               ));
    check_stop();
    // Real-time start
    if (rt_first < 0) env.fail("channel 1's first MB was never dispatched");
    else begin
      $display("%s: measured real-time start: T_START %0d core cycles after the doorbell %s%0d%s",
               name, rt_first - db_cycle, "(bound ", Bound,
               $sformatf(
                 "), %0d before channel 0's ring read; status T_START %0d; %0d MBs of channel 0 %s",
                 release_cycle - rt_first, rt.t_start.size() > 0 ? rt.t_start[0] : 0,
                 be_n_between(), "dispatched from the doorbell write's start to it"));
      if (rt_first - db_cycle > Bound)
        env.fail($sformatf(
                 "channel 1: T_START %0d core cycles after its doorbell, bound %0d",
                 rt_first - db_cycle,
                 Bound
                 ));
      if (release_cycle >= 0 && rt_first >= release_cycle)
        env.fail("channel 1 started only after channel 0's ring was read");
    end
    if (rt_done < 0) env.fail("channel 1's frame never completed");
    else begin
      $display("%s: channel 1's frame seen complete %0d core cycles after the doorbell%s", name,
               rt_done - db_cycle, (release_cycle >= 0 && rt_done >= release_cycle) ? $sformatf
               (", %0d after channel 0's ring read", rt_done - release_cycle) : "");
      if (release_cycle >= 0 && rt_done >= release_cycle)
        env.fail($sformatf(
                 "channel 1's frame completed only after channel 0's ring was read (%0d %s)",
                 rt_done - db_cycle,
                 "core cycles after its doorbell"
                 ));
    end
    // CH_STATUS.PREEMPTED of channel 0 while channel 1 waits or runs
    foreach (pr_t0[i]) begin
      bit waits_or_runs = (rt_first >= 0 && pr_t0[i] >= rt_first) || pr_t0[i] >= db_cycle + Bound;
      if (!waits_or_runs || (rt_done >= 0 && pr_t1[i] >= rt_done)) continue;
      n_win++;
      if (!pr_val[i]) begin
        n_zero++;
        if (first_zero < 0) first_zero = pr_t0[i];
      end
    end
    $display("%s: channel 0 CH_STATUS.PREEMPTED: %0d reads from the doorbell to the ring read, %s",
             name, pr_t0.size(),
             $sformatf("%0d of them while channel 1 waited or ran, %0d of those read 0", n_win,
                       n_zero));
    if (n_win == 0) env.fail("no CH_STATUS read of channel 0 while channel 1 waited or ran");
    if (n_zero != 0)
      env.fail($sformatf(
               "channel 0's CH_STATUS.PREEMPTED read 0 while channel 1 %s (first at %0d, %0d %s",
               "waited or ran",
               first_zero,
               first_zero - db_cycle,
               "core cycles after the doorbell)"
               ));
    // Resumption of channel 0 after its ring read
    if (be_resume < 0)
      env.fail("channel 0's frame was never resumed (no RUN_FIRST MB after the doorbell)");
    else begin
      $display("%s: channel 0 resumed at MB row %0d (after %0d MBs) at core cycle %0d, %s", name,
               be_resume_row, be_resume_n, be_resume,
               $sformatf("%0d after its ring read, %0d after the doorbell",
                         be_resume - release_cycle, be_resume - db_cycle));
      if (release_cycle >= 0 && be_resume < release_cycle)
        env.fail("channel 0 resumed before its ring was read");
      if (rt_first >= 0 && be_resume < rt_first)
        env.fail("channel 0 resumed before channel 1 started");
    end
    if (be_n != be_mbs)
      env.fail($sformatf("channel 0: %0d MBs dispatched, the frame has %0d", be_n, be_mbs));
    if (be.n_done != 1) env.fail($sformatf("channel 0: %0d frames completed of 1", be.n_done));
  endfunction

endclass
