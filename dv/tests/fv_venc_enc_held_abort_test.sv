// fv_venc_enc_held_abort_test: CH_ABORT or CTRL.SOFT_RST of a best-effort frame whose next group's
// staging slots are held by rows that its full bitstream ring cannot take (doc/testplan.rst,
// abort sequence: fv_venc_enc_held_abort_* and fv_venc_enc_held_soft_rst_*; doc/sched.rst, run
// end and retirement; doc/registers.rst, abort sequence and soft reset). Channel 1 (b,
// best-effort, quantum 255, one-row slices, CH_BS_SIZE 2,048) codes a frame of uniform random
// noise at QP 10 (QP_OVR 1), IDR; its software leaves the ring unread, so the packer publishes
// what fits and waits for ring space (RING_STALL) while the rows stay in staging. Variants
// (+held_slots=<n>):
//  - 8 (held): CH_STG_SLOT_CNT 8, 48x192 (three four-row groups). After the second group the
//    third cannot get its slots; CH_STG_SLOT_CNT - 1 covers it, so the run holds the second
//    group's last MB (doc/sched.rst, run end). The state is taken when b's source reads have been
//    quiet for QuietCycles: that MB's source bytes and rows 8 to 11 unread, CH_STATUS BUSY and
//    RING_STALL 1, PREEMPTED 0. Channel 0 (o, best-effort) is then rung; b's run must hold on
//    (its quantum is not reached): no source read of o, b still held, OtherHoldCycles later.
//  - 4 (preempted): CH_STG_SLOT_CNT 4, 48x128 (two groups). The run ends at its first group and
//    the frame is preempted: CH_STATUS.PREEMPTED and RING_STALL of b must both read 1 within
//    StateCycles, rows 4 to 7 unread. Channel 0 (o, real-time) is then rung and its frames
//    must complete while b stays preempted with its ring full.
// End (+held_end=<abort|soft_rst>):
//  - abort: CH_ABORT of b. ABORT_DONE within T_AD = 400 + ceil(L / B) + 4 P + 16 R + 8 Q + 2 M
//    core cycles (doc/registers.rst, abort sequence; L and P of the waiting slice, the one that
//    starts at b's CH_BS_WR_PTR, from the model; R = 1; Q the rows of the aborted run after it;
//    M = 100, the specification's figure for an interconnect answering within 24 AXI cycles),
//    counted from the CH_ABORT write or, when later, from the arrival of the run's last row
//    record (RUN_LAST) in the packer (the group's drain); no read started after the bound may
//    find the cause 0. b's ring stays unread until ABORT_DONE. Then FSTAT ABORTED with a prefix
//    of the slices (scoreboard), CH_CTRL.EN 0, NEED_IDR 1, BUSY 0 and PREEMPTED 0
//    (fv_venc_enc_fault_chan and this test); no row record and no source read of b's rows after
//    the aborted run; then b enabled again codes an IDR frame and o two more frames, bit-exact;
//  - soft_rst: CTRL.SOFT_RST with b's ring still unread (the published prefix read from the ring
//    without moving CH_BS_RD_PTR). Checked as fv_venc_enc_soft_rst_test does: no write beat with
//    strobes DrainAxiCycles AXI cycles after the write, the bit reads 0 within the polling
//    limit, no AXI burst open, CTRL, CH_CTRL, CH_DESC_TAIL, CH_BS_WR_PTR and CH_STATUS at their
//    reset values; frames cut by it may have published a prefix only; then both channels
//    restarted (rings rewritten, CTRL.EN, CH_CTRL.EN) code their held-back frames bit-exact.
// Every frame that completes OK is compared with the model and ffmpeg's decode.
class fv_venc_enc_held_abort_test #(
  int DATA_W     = 128,
  int ADDR_W     = 40,
  int ID_W       = 4,
  int MAX_RD_OUT = 32,
  int MAX_WR_OUT = 16
) extends fv_venc_enc_test #(DATA_W, ADDR_W, ID_W, MAX_RD_OUT, MAX_WR_OUT);

  typedef fv_venc_enc_fault_chan#(DATA_W, ADDR_W, ID_W, MAX_RD_OUT, MAX_WR_OUT) fchan_t;
  typedef fv_env_pkg::fv_env_addr_t addr_t;

  // ABORT_DONE bound terms (doc/registers.rst, abort sequence)
  localparam int AdFixedCycles = 400;
  localparam int MemRoundTripCycles = 100;  // M
  localparam int BeatBytes = DATA_W / 8;  // B
  localparam int RowsPerGroup = 4;
  localparam int RingBytes = 2048;
  localparam int NoiseQp = 10;
  localparam int FrameW = 48;
  localparam int BCh = 1;
  localparam int OCh = 0;
  localparam int OtherFrames = 4;  // o: two frames at the state, two after the end
  localparam int OtherBatch = 2;
  localparam int OtherW = 32;
  localparam int OtherH = 32;
  // Waits (core cycles)
  localparam int PollStep = 200;
  localparam longint QuietCycles = 6000;  // b's source reads quiet: the last MB held
  localparam longint StateCycles = 60000;  // doorbell to the held or preempted state
  localparam longint OtherHoldCycles = 3000;  // o rung, b must still hold
  localparam longint OtherDoneCycles = 60000;  // o's frames complete while b is preempted
  localparam longint AbortPollCycles = 20000;
  localparam int PollReads = 2000;  // CTRL reads polled for the soft reset
  localparam longint DrainAxiCycles = 16;
  localparam int I = fv_env_pkg::FV_DSC_TYPE_I;
  localparam int P = fv_env_pkg::FV_DSC_TYPE_P;
  localparam int Ok = fv_regs_pkg::FV_FSTAT_OK;
  localparam int Ab = fv_regs_pkg::FV_FSTAT_ABORTED;

  int slots;  // CH_STG_SLOT_CNT of b (+held_slots)
  bit by_reset;  // +held_end=soft_rst
  bit held_var;  // slots 8: the held MB; else the preempted frame
  int frame_h;
  int run_last_row;  // last MB row of b's run at the state
  chan_t bc;  // b (fv_venc_enc_fault_chan for the abort)
  fchan_t bf;
  chan_t oc;  // o
  // b's noise frame from the model: slice lengths and I_PCM MBs per row
  int slice_len[$];
  int row_pcm[$];
  // State and end
  bit state_ok;
  bit stall_ok;
  longint state_cycle;
  longint pre_cycle;  // first read of CH_STATUS.PREEMPTED = 1 of b, from its doorbell
  int wp_before;
  int wait_slice;  // slice that starts at b's CH_BS_WR_PTR
  longint t_ad;
  longint t_write;  // core cycle at or before the first PCLK edge of the CH_ABORT write
  longint t_last_row;  // arrival of b's last RUN_LAST row record (-1: none seen)
  longint t_done;  // start of the read that saw ABORT_DONE
  longint t_ref;
  longint no_done_reads[$];  // starts of the reads that found no ABORT_DONE
  bit abort_ok;
  bit watch_rows;  // count b's row records from the CH_ABORT write to ABORT_DONE
  int late_rows;  // of those, rows after the aborted run
  int rows_after;
  // Soft reset
  bit watching;
  longint w_after;
  int n_w_late_strobed;
  int n_w_late;
  int n_w_early;
  int n_cut;
  bit reset_done;

  function new(virtual tb_fv_venc_top_if vif,
               virtual fv_axi_if #(
                 .DATA_W(DATA_W),
                 .ADDR_W(ADDR_W),
                 .ID_W  (ID_W)
               ) axi_vif,
               virtual fv_apb_if apb_vif, fv_venc_top_cfg cfg, string test_name);
    string e;
    super.new(vif, axi_vif, apb_vif, cfg, test_name);
    if (!$value$plusargs("held_slots=%d", slots)) slots = 8;
    if (!$value$plusargs("held_end=%s", e)) e = "abort";
    by_reset         = e == "soft_rst";
    held_var         = slots != 4;
    frame_h          = held_var ? 192 : 128;
    run_last_row     = held_var ? 2 * RowsPerGroup - 1 : RowsPerGroup - 1;
    state_ok         = 1'b0;
    stall_ok         = 1'b0;
    state_cycle      = -1;
    pre_cycle        = -1;
    wp_before        = -1;
    wait_slice       = -1;
    t_ad             = 0;
    t_write          = -1;
    t_last_row       = -1;
    t_done           = -1;
    t_ref            = -1;
    abort_ok         = 1'b0;
    watch_rows       = 1'b0;
    late_rows        = 0;
    rows_after       = 0;
    watching         = 1'b0;
    w_after          = 0;
    n_w_late_strobed = 0;
    n_w_late         = 0;
    n_w_early        = 0;
    n_cut            = 0;
    reset_done       = 1'b0;
    if (e != "abort" && e != "soft_rst") env.fail({"+held_end=", e, ": abort or soft_rst"});
    if (slots != 4 && slots != 8) env.fail($sformatf("+held_slots=%0d: 4 or 8", slots));
  endfunction

  // Frame of w x h uniform random samples (every plane), from the run's seed.
  function fv_env_pkg::fv_env_frame noise_frame(int w, int h);
    fv_env_pkg::fv_env_frame f = new(w, h);
    for (int p = 0; p < 3; p++)
    for (int y = 0; y < f.plane_h(p); y++)
    for (int x = 0; x < f.plane_w(p); x++) f.set(p, x, y, 8'($urandom));
    return f;
  endfunction

  function int add(chan_t c, fv_env_pkg::fv_env_frame f, int w, int h, int i, int ftype,
                   int qp_ovr_qp, int outcome);
    fv_env_pkg::fv_env_layout lay;
    if (f == null) return -1;
    lay = new(1'b1, w, h, w, w, 0, 0, w, h, c.src_base(i));
    return c.add_frame(
      f,
      lay,
      ftype,
      ftype == I,
      fv_env_pkg::FV_DSC_SLICE_ROW,
      qp_ovr_qp >= 0,
      qp_ovr_qp >= 0 ? qp_ovr_qp : 0,
      0,
      0,
      0,
      -1,
      outcome
    );
  endfunction

  // Monitor windows over b's frame 0 (NV12 at src_base(0), stride FrameW): all of it; MB rows
  // r0 .. r1 - 1; the MB at (x, y).
  function void src_windows();
    fv_env_pkg::fv_env_layout lay = new(
      1'b1, FrameW, frame_h, FrameW, FrameW, 0, 0, FrameW, frame_h, bc.src_base(0)
    );
    int r0 = run_last_row + 1;
    int xl = FrameW / 16 - 1;
    env.mem.monitor.add_window("b_src", lay.src_y, lay.src_y + lay.footprint() - 1);
    env.mem.monitor.add_window("b_late_y", lay.y_addr(0, 16 * r0), lay.y_addr(0, frame_h) - 1);
    env.mem.monitor.add_window("b_late_c", lay.cb_addr(0, 8 * r0), lay.cb_addr(0, frame_h / 2) - 1);
    for (int l = 0; l < 16; l++)
    env.mem.monitor.add_window($sformatf("b_last_y%0d", l), lay.y_addr(
                               16 * xl, 16 * run_last_row + l), lay.y_addr(
                               16 * xl, 16 * run_last_row + l) + 15);
    for (int l = 0; l < 8; l++)
    env.mem.monitor.add_window($sformatf("b_last_c%0d", l), lay.cb_addr(8 * xl, 8 * run_last_row + l
                               ), lay.cb_addr(8 * xl, 8 * run_last_row + l) + 15);
    env.mem.monitor.add_window("o_src", oc.src_base(0), oc.src_base(OtherFrames) - 1);
  endfunction

  function longint unsigned win(string n);
    return env.mem.monitor.bytes_read_win(n);
  endfunction

  function longint unsigned late_src();
    return win("b_late_y") + win("b_late_c");
  endfunction

  function longint unsigned last_mb_src();
    longint unsigned n = 0;
    for (int l = 0; l < 16; l++) n += win($sformatf("b_last_y%0d", l));
    for (int l = 0; l < 8; l++) n += win($sformatf("b_last_c%0d", l));
    return n;
  endfunction

  virtual function int plan();
    if (env.cfg.num_ch < 2) begin
      env.fail("the held-abort test needs two channels");
      return -1;
    end
    if (by_reset) begin
      bc = add_chan(BCh, 1'b0);
    end else begin
      bf = new(env, sb, prod, cov, BCh, 1'b0);
      chans.push_back(bf);
      bc = bf;
    end
    oc               = add_chan(OCh, !held_var);
    bc.bs_size       = RingBytes;
    bc.slot_cnt      = slots;
    bc.quantum       = 255;
    bc.hold_rd       = 1'b1;
    bc.vary_idr_id   = 1'b1;
    oc.vary_idr_id   = 1'b1;
    oc.hold_doorbell = 1'b1;
    oc.n_first       = OtherBatch;
    if (by_reset) bc.n_first = 1;
    bc.model_setup();
    oc.model_setup();
    if (by_reset) begin
      sb.set_deferred(bc.ch);
      sb.set_deferred(oc.ch);
    end
    if (add(bc, noise_frame(FrameW, frame_h), FrameW, frame_h, 0, I, NoiseQp, Ab) != 0) return -1;
    for (int k = 0; k < fvm_dpi_pkg::fvm_dpi_slices(bc.ch); k++)
    slice_len.push_back(fvm_dpi_pkg::fvm_dpi_slice(bc.ch, k, fvm_dpi_pkg::FVM_SLC_LEN));
    for (int r = 0; r < frame_h / 16; r++) begin
      int n = 0;
      for (int x = 0; x < FrameW / 16; x++)
      if (bc.mb_field(
          r * (FrameW / 16) + x, fvm_dpi_pkg::FVM_MBF_MBK, 0
        ) == int'(fv_env_pkg::FV_MBK_IPCM))
        n++;
      row_pcm.push_back(n);
    end
    if (add(bc, lavfi_frame("testsrc2", FrameW, frame_h, 1, 0), FrameW, frame_h, 1, I, -1, Ok) != 0)
      return -1;
    for (int i = 0; i < OtherFrames; i++)
    if (add(
        oc,
        lavfi_frame(
          "smptebars", OtherW, OtherH, OtherFrames, i, "noise=alls=20:allf=t"
        ),
        OtherW,
        OtherH,
        i,
        (i % OtherBatch) == 0 ? I : P,
        -1,
        Ok
      ) != 0)
      return -1;
    src_windows();
    return 0;
  endfunction

  virtual function void check_plan();
    int    sum = 0;
    string v = "preempted frame";
    string e = "CH_ABORT";
    string o = "best-effort";
    if (held_var) v = "held MB";
    if (by_reset) e = "CTRL.SOFT_RST";
    if (oc.is_rt) o = "real-time";
    $display("%s: variant %s, CH_STG_SLOT_CNT %0d, %0dx%0d, end by %s; channel 0 %s", name, v,
             slots, FrameW, frame_h, e, o);
    if (slice_len.size() != frame_h / 16)
      env.fail($sformatf("plan: %0d slices in b's noise frame, one per row", slice_len.size()));
    foreach (slice_len[k]) begin
      $display("%s: b frame 0 slice %0d: %0d bytes (model), %0d I_PCM MBs", name, k, slice_len[k],
               row_pcm[k]);
      if (slice_len[k] >= RingBytes)
        env.fail($sformatf("plan: slice %0d of %0d bytes does not fit the ring", k, slice_len[k]));
      if (k <= run_last_row) sum += slice_len[k];
    end
    // The run's slices cannot all be published: the ring holds at most RingBytes - 1
    if (sum < RingBytes)
      env.fail(
        $sformatf(
        "plan: the run's %0d slices take %0d bytes, the ring holds them", run_last_row + 1, sum));
  endfunction

  // Row record of vlc to nal seen by the harness (run_last: its RUN_LAST flag).
  virtual function void row_event(int ch, int mby, bit run_last, longint cycle);
    if (ch != BCh || t_write < 0 || abort_ok) return;
    if (run_last) t_last_row = cycle;
    if (watch_rows) begin
      rows_after++;
      if (mby > run_last_row) late_rows++;
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // The held or preempted state
  // ---------------------------------------------------------------------------------------------
  task automatic reach_state();
    bit              [31:0] st;
    longint                 t0 = env.vif.core_cycle;
    longint                 quiet_from = t0;
    longint unsigned        seen = 0;
    if (held_var) begin
      while (!state_ok && env.vif.core_cycle - t0 < StateCycles) begin
        env.wait_core(PollStep);
        if (win("b_src") != seen) begin
          seen       = win("b_src");
          quiet_from = env.vif.core_cycle;
        end else if (seen != 0 && env.vif.core_cycle - quiet_from >= QuietCycles) begin
          state_ok = 1'b1;
        end
      end
      if (!state_ok)
        env.fail($sformatf("b's source reads did not stop within %0d core cycles", StateCycles));
    end else begin
      // PREEMPTED rises at the first group's last MB (the group's own rows hold slots), before
      // the ring fills; the state is taken once RING_STALL is 1 as well
      while (!state_ok && env.vif.core_cycle - t0 < StateCycles) begin
        env.wait_core(PollStep);
        env.rd_ok(bc.ca("CH_STATUS"), st);
        if (st[env.rm.lsb("CH_STATUS.PREEMPTED")] && pre_cycle < 0)
          pre_cycle = env.vif.core_cycle - t0;
        state_ok = st[env.rm.lsb("CH_STATUS.PREEMPTED")] && st[env.rm.lsb("CH_STATUS.RING_STALL")];
      end
      if (!state_ok)
        env.fail($sformatf(
                 "CH_STATUS 0x%08h of b %0d core cycles after its doorbell: %s",
                 st,
                 StateCycles,
                 "PREEMPTED and RING_STALL not both 1"
                 ));
      else
        $display(
          "%t %s: CH_STATUS.PREEMPTED of b read 1 %0d core cycles after its doorbell",
          $time,
          name,
          pre_cycle
        );
    end
    state_cycle = env.vif.core_cycle - t0;
    check_state("at the state");
  endtask

  // b's registers and source reads in the held or preempted state.
  task automatic check_state(string when);
    bit [31:0] st;
    bit        pre;
    env.rd_ok(bc.ca("CH_STATUS"), st);
    pre      = st[env.rm.lsb("CH_STATUS.PREEMPTED")];
    stall_ok = st[env.rm.lsb("CH_STATUS.BUSY")] && st[env.rm.lsb("CH_STATUS.RING_STALL")];
    $display("%t %s: %s: b CH_STATUS 0x%08h, source bytes %0d (last MB of the run %0d, %s %0d)",
             $time, name, when, st, win("b_src"), last_mb_src(), "rows after the run", late_src());
    if (!stall_ok)
      env.fail($sformatf("%s: b not BUSY with RING_STALL (CH_STATUS 0x%08h)", when, st));
    if (late_src() != 0)
      env.fail($sformatf(
               "%s: %0d source bytes of b's rows after row %0d read", when, late_src(), run_last_row
               ));
    if (held_var) begin
      if (pre) env.fail({when, ": b's frame preempted, its run should hold its last MB"});
      if (last_mb_src() != 0)
        env.fail($sformatf(
                 "%s: %0d source bytes of the last MB of b's group read: the MB is not held",
                 when,
                 last_mb_src()
                 ));
    end else if (!pre) begin
      env.fail({when, ": CH_STATUS.PREEMPTED of b is 0"});
    end
  endtask

  // o's first frames: held behind b's run (held MB) or coded while b is preempted.
  task automatic other_frames();
    longint t0;
    for (int i = 0; i < OtherBatch; i++) oc.ring_next();
    t0 = env.vif.core_cycle;
    if (held_var) begin
      env.wait_core(32'(OtherHoldCycles));
      if (win("o_src") != 0)
        env.fail(
          $sformatf(
          "channel 0 read %0d source bytes while b's run holds its MB (quantum 255)", win("o_src")
          ));
      check_state("channel 0 waiting");
    end else begin
      while (oc.n_done < OtherBatch && env.vif.core_cycle - t0 < OtherDoneCycles)
      env.wait_core(PollStep);
      if (oc.n_done < OtherBatch)
        env.fail($sformatf(
                 "channel 0 completed %0d of %0d frames within %0d core cycles of its doorbells",
                 oc.n_done,
                 OtherBatch,
                 OtherDoneCycles
                 ));
      else
        $display(
          "%t %s: channel 0 completed %0d frames %0d core cycles after its doorbells",
          $time,
          name,
          OtherBatch,
          env.vif.core_cycle - t0
        );
      check_state("channel 0's frames done");
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Abort
  // ---------------------------------------------------------------------------------------------
  // The slice that starts at CH_BS_WR_PTR of b and the bound for it.
  function void bound_at(int wp);
    int pos = 0;
    int q;
    int bound;
    wait_slice = -1;
    for (int k = 0; k < slice_len.size(); k++) begin
      if (pos == wp) begin
        wait_slice = k;
        break;
      end
      pos += slice_len[k];
    end
    if (wait_slice < 1 || wait_slice > run_last_row) begin
      env.fail($sformatf(
               "b's CH_BS_WR_PTR %0d is no slice start of rows 1 to %0d (model)", wp, run_last_row
               ));
      wait_slice = wait_slice < 0 ? 1 : wait_slice;
    end
    q = run_last_row - wait_slice;
    if (q < 0) q = 0;
    bound = AdFixedCycles + (slice_len[wait_slice] + BeatBytes - 1) / BeatBytes +
      4 * row_pcm[wait_slice] + 16 + 8 * q + 2 * MemRoundTripCycles;
    t_ad = longint'(bound);
    $display("%s: waiting slice %0d; T_AD = %0d core cycles (L %0d, B %0d, P %0d, R 1, Q %0d, %s)",
             name, wait_slice, t_ad, slice_len[wait_slice], BeatBytes, row_pcm[wait_slice], q,
             $sformatf("M %0d", MemRoundTripCycles));
  endfunction

  task automatic abort_b();
    bit    [31:0] st;
    bit    [31:0] v;
    string        ref_name;
    isr_hold = 1'b1;
    wait (waiting_irq);
    env.rd_ok(bc.ca("CH_BS_WR_PTR"), v);
    wp_before = int'(v[27:0]);
    bound_at(wp_before);
    bf.abort_wait  = 1'b1;
    bf.enable_next = 1'b1;
    bf.abort_cycle = env.vif.core_cycle;
    bf.fault_cycle.push_back(bf.abort_cycle);
    t_write    = env.vif.core_cycle;
    watch_rows = 1'b1;
    env.wr_ok(bc.ca("CH_ABORT"), env.rm.bit_of("CH_ABORT.ABORT"), "abort b");
    while (!abort_ok && env.vif.core_cycle - t_write <= AbortPollCycles) begin
      longint t_rd = env.vif.core_cycle;
      env.rd_ok(bc.ca("CH_INT_STATUS"), v);
      if ((v & env.rm.bit_of("CH_INT_STATUS.ABORT_DONE")) != 0) begin
        abort_ok = 1'b1;
        t_done   = t_rd;
      end else begin
        no_done_reads.push_back(t_rd);
      end
    end
    watch_rows = 1'b0;
    t_ref      = t_last_row > t_write ? t_last_row : t_write;
    ref_name   = "the CH_ABORT write";
    if (t_last_row > t_write) ref_name = "the run's last row record";
    foreach (no_done_reads[k])
      if (no_done_reads[k] - t_ref > t_ad) begin
        env.fail($sformatf(
                 "CH_INT_STATUS.ABORT_DONE of b 0 in a read started %0d core cycles after %s %0d",
                 no_done_reads[k] - t_ref,
                 {
                   ref_name, "; T_AD"
                 },
                 t_ad
                 ));
        break;
      end
    if (!abort_ok) begin
      env.rd_ok(bc.ca("CH_ABORT"), v);
      env.rd_ok(bc.ca("CH_STATUS"), st);
      env.fail($sformatf(
               "no ABORT_DONE of b %0d core cycles after CH_ABORT (CH_ABORT 0x%08h, %s%08h)",
               AbortPollCycles,
               v,
               "CH_STATUS 0x",
               st
               ));
      print_progress();
      sb.report();
      env.finish();
      return;
    end
    $display(
      "%t %s: ABORT_DONE read %0d core cycles after the CH_ABORT write, %0d after %s (%s %0d)",
      $time, name, t_done - t_write, t_done - t_ref, ref_name, "bound T_AD", t_ad);
    env.rd_ok(bc.ca("CH_STATUS"), st);
    if (st[env.rm.lsb("CH_STATUS.PREEMPTED")])
      env.fail($sformatf("b's CH_STATUS 0x%08h after ABORT_DONE: PREEMPTED still 1", st));
    env.rd_ok(bc.ca("CH_BS_WR_PTR"), v);
    if (int'(v[27:0]) != wp_before)
      env.fail($sformatf("b's CH_BS_WR_PTR %0d after the abort, %0d before", v[27:0], wp_before));
    // Software reads the published prefix now; the service completes the frame and starts the
    // IDR frame (CH_CTRL.EN, doorbell)
    bc.hold_rd = 1'b0;
    isr_hold   = 1'b0;
    for (int i = OtherBatch; i < OtherFrames; i++) oc.ring_next();
  endtask

  // ---------------------------------------------------------------------------------------------
  // Soft reset (the sequence of fv_venc_enc_soft_rst_test)
  // ---------------------------------------------------------------------------------------------
  task automatic watch_w();
    while (watching) begin
      @(posedge env.axi_vif.aclk);
      w_after++;
      if (env.axi_vif.wvalid === 1'b1 && env.axi_vif.wready === 1'b1) begin
        if (w_after <= DrainAxiCycles) n_w_early++;
        else begin
          n_w_late++;
          if (env.axi_vif.wstrb != 0) n_w_late_strobed++;
        end
      end
    end
  endtask

  // Frames of channel c handed over before the reset and not seen complete.
  task automatic settle(chan_t c);
    bit cut = 1'b0;
    while (c.n_done < c.n_sub && c.n_done < c.n_first) begin
      int k = c.n_done;
      addr_t da = prod.desc_addr(c.ch, c.desc_idx[k]);
      bit [31:0] st0 = chan_t::word_at(env.mem.store, da + addr_t'(fv_env_pkg::FV_DSC_STAT0_OFS));
      if (!cut && st0[fv_env_pkg::FV_DSC_DONE_BIT]) begin
        int re = int'(chan_t::word_at(
          env.mem.store, da + addr_t'(fv_env_pkg::FV_DSC_RING_END_OFS)
        ) & 32'h0FFF_FFFF);
        if (re != c.rd_ptr) begin
          void'(sb.publish(c.ch, re));
          c.rd_ptr = re;
        end
        if (int'(st0[7:0]) == Ab) sb.set_next_code(c.ch, Ab);
        sb.check_frame(c.ch, c.descs[k], da, c.desc_idx[k]);
        env.note($sformatf("%s frame %0d completed before the reset, STAT0 0x%08h", c.tag(), k, st0
                 ));
      end else begin
        if (st0[fv_env_pkg::FV_DSC_DONE_BIT])
          env.fail($sformatf(
                   "%s frame %0d: status written after an earlier frame was cut", c.tag(), k));
        sb.drop_frame(c.ch, c.desc_idx[k]);
        cut = 1'b1;
        n_cut++;
      end
      c.t_start.push_back(0);
      c.t_end.push_back(0);
      c.done_cycle.push_back(env.vif.core_cycle);
      c.n_done++;
    end
    // Frames never handed over are pushed again at the restart
    if (c.n_done < c.n_first) c.n_done = c.n_first;
  endtask

  task automatic restart(chan_t c);
    prod.set_ring(c.ch, c.region + chan_t::OfsDesc, c.desc_n);
    env.wr_ok(c.ca("CH_DESC_SIZE"), unsigned'(c.desc_n), "ring size rewritten: HEAD, TAIL 0");
    env.wr_ok(c.ca("CH_BS_SIZE"), unsigned'(c.bs_size), "bitstream ring size rewritten");
    sb.restart_ring(c.ch);
    c.tail   = 0;
    c.rd_ptr = 0;
    for (int k = c.n_first; k < c.descs.size(); k++) begin
      int idx = prod.push_desc(c.ch, c.descs[k], 0);
      if (idx < 0) env.fail({c.tag(), ": descriptor ring full at the restart"});
      c.desc_idx[k] = idx;
    end
    env.wr_ok(c.ca("CH_INT_STATUS"), 32'h3F, "clear the causes");
    env.wr_ok(c.ca("CH_CTRL"), 32'h1, "CH_CTRL.EN after the soft reset");
    c.hold_doorbell = 1'b0;
    c.n_sub         = c.descs.size();
    env.wr_ok(c.ca("CH_DESC_HEAD"), unsigned'(prod.desc_head[c.ch]), "doorbell after the reset");
  endtask

  task automatic soft_reset();
    bit [31:0] v;
    bit        ok;
    isr_hold = 1'b1;
    wait (waiting_irq);
    oc.consume();
    // b's published prefix read without moving CH_BS_RD_PTR: the ring stays full
    env.rd_ok(bc.ca("CH_BS_WR_PTR"), v);
    wp_before = int'(v[27:0]);
    if (wp_before != bc.rd_ptr) begin
      void'(sb.publish(bc.ch, wp_before));
      bc.rd_ptr = wp_before;
    end
    $display("%t %s: CTRL.SOFT_RST at core cycle %0d; b CH_BS_WR_PTR %0d (unread), %s %0d", $time,
             name, env.vif.core_cycle, wp_before, "channel 0 frames completed", oc.n_done);
    env.wr_ok(env.ga("CTRL"), 32'h7 | env.rm.bit_of("CTRL.SOFT_RST"), "CTRL.SOFT_RST");
    watching = 1'b1;
    fork
      watch_w();
    join_none
    ok = 1'b0;
    for (int i = 0; i < PollReads && !ok; i++) begin
      env.rd_ok(env.ga("CTRL"), v);
      ok = (v & env.rm.bit_of("CTRL.SOFT_RST")) == 0;
    end
    watching = 1'b0;
    if (!ok) begin
      env.fail("CTRL.SOFT_RST still reads 1 after the polling limit");
      print_progress();
      sb.report();
      env.finish();
      return;
    end
    if (!env.mem.slave.idle()) env.fail("AXI bursts still open when CTRL.SOFT_RST reads 0");
    env.check(env.ga("CTRL"), 32'h6, 32'h7 | env.rm.bit_of("CTRL.SOFT_RST"),
              "CTRL after the soft reset: EN 0, IRQ_EN and FME_EN kept");
    foreach (chans[k]) begin
      chan_t c = chans[k];
      env.check(c.ca("CH_CTRL"), 32'h0, 32'h1, "CH_CTRL.EN cleared by the soft reset");
      env.check(c.ca("CH_DESC_TAIL"), 32'h0, '1, "CH_DESC_TAIL at reset");
      env.check(c.ca("CH_BS_WR_PTR"), 32'h0, '1, "CH_BS_WR_PTR at reset");
      env.rd_ok(c.ca("CH_STATUS"), v);
      if (!v[env.rm.lsb(
          "CH_STATUS.NEED_IDR"
        )] || v[env.rm.lsb(
          "CH_STATUS.BUSY"
        )] || v[env.rm.lsb(
          "CH_STATUS.PREEMPTED"
        )])
        env.fail(
          $sformatf(
          "%s: CH_STATUS 0x%08h after the soft reset (NEED_IDR 1, BUSY 0, PREEMPTED 0)", c.tag(), v
          ));
      settle(c);
    end
    bc.hold_rd = 1'b0;
    env.wr_ok(env.ga("CTRL"), 32'h7, "CTRL.EN after the soft reset");
    foreach (chans[k]) restart(chans[k]);
    reset_done = 1'b1;
    isr_hold   = 1'b0;
  endtask

  virtual task automatic background();
    reach_state();
    other_frames();
    if (by_reset) soft_reset();
    else abort_b();
  endtask

  virtual function void check_end();
    if (state_ok)
      $display("%s: state reached %0d core cycles after the doorbell", name, state_cycle);
    else env.fail("the held or preempted state was not reached");
    if (!stall_ok) env.fail("b was not BUSY with RING_STALL in the state");
    if (bc.n_stall == 0) env.fail("no RING_STALL interrupt on b");
    if (late_src() != 0)
      env.fail($sformatf(
               "%0d source bytes of b's frame 0 after row %0d read", late_src(), run_last_row));
    if (by_reset) begin
      $display(
        "%s: W beats after the CTRL.SOFT_RST write: %0d within %0d AXI cycles, %0d later, %s %0d",
        name, n_w_early, DrainAxiCycles, n_w_late, "of which with strobes", n_w_late_strobed);
      $display("%s: %0d frames cut by the reset", name, n_cut);
      if (!reset_done) env.fail("the soft reset was not applied");
      if (n_w_late_strobed != 0)
        env.fail($sformatf(
                 "%0d write beats with strobes set %0d AXI cycles or more after CTRL.SOFT_RST",
                 n_w_late_strobed,
                 DrainAxiCycles + 1
                 ));
      if (n_cut == 0) env.fail("the soft reset cut no frame");
    end else begin
      $display("%s: %0d row records of b from the CH_ABORT write to ABORT_DONE, %0d after row %0d",
               name, rows_after, late_rows, run_last_row);
      if (!abort_ok) env.fail("the abort did not complete");
      if (late_rows != 0)
        env.fail(
          $sformatf(
          "%0d row records of b's rows after the aborted run (row %0d)", late_rows, run_last_row));
      if (bf.n_abort_done != 1) env.fail($sformatf("%0d ABORT_DONE serviced", bf.n_abort_done));
      if (bf.n_frame_err != 0) env.fail($sformatf("%0d FRAME_ERR on b", bf.n_frame_err));
    end
  endfunction

endclass
