// fv_venc_enc_big_slice_test: a slice larger than its bitstream ring, ended by CH_ABORT while
// another channel codes (doc/testplan.rst, abort sequence: fv_venc_enc_big_slice_multicam and
// _sensor; doc/formats.rst, bitstream ring; doc/registers.rst, abort sequence). Channel 0
// (real-time, fv_venc_enc_fault_chan, frames handed over one at a time) has a 512-byte ring and
// one-row slices: a 16x16 IDR frame at QP 40 (QP_OVR) first, consumed, so that WR_PTR = RD_PTR is
// not 0; then an IDR frame of 48x32 random noise at QP 0, every one-row slice of which is larger
// than the ring (from the model's stream, checked by the plan). Channel 1 (best-effort, 64 KB
// ring) gets four 32x32 frames (I P P P of ffmpeg's smptebars with temporal noise, so that its P
// frames code more than skipped MBs) right after that frame's doorbell.
// 8,000 core cycles after channel 1's doorbell (every MB of the large frame has left the MB
// pipeline by then) the interrupt service is held and, with channel 0's CH_STATUS showing BUSY
// and RING_STALL, CH_ABORT.ABORT of channel 0 is written; then CH_INT_STATUS.ABORT_DONE is
// polled. Checks:
//  - ABORT_DONE within T_AD = 400 + ceil(L / B) + 4 P + 16 R + 8 Q + 2 M core cycles of the
//    CH_ABORT write (doc/registers.rst, abort sequence; L, P from the model's slice, R = 1,
//    Q = 1, M = MemRoundTripCycles): no read started later than that may find the cause 0;
//    CH_ABORT.ABORT, CH_CTRL.EN 0 and NEED_IDR then (fv_venc_enc_fault_chan); a RING_STALL
//    interrupt on channel 0;
//  - CH_BS_WR_PTR unchanged by the abort, the noise frame ABORTED with BYTE_COUNT 0 and SLICES 0
//    and RING_END at the old WR_PTR (scoreboard and check_end), no FRAME_ERR;
//  - channel 1's four frames bit-exact with the model and ffmpeg's decode;
//  - then a 16x16 IDR frame on channel 0 (the next testsrc2 frame at QP 40, inside the ring; the
//    channel's decoded stream keeps one picture size) coded bit-exact, its first byte at the old
//    WR_PTR.
// When no ABORT_DONE comes within AbortPollCycles core cycles the test fails and, as software
// would, writes CTRL.SOFT_RST and polls it for SoftRstBoundCycles core cycles (doc/registers.rst,
// soft reset: the bit reads 1 until the reset is complete), reports whether the reset completed,
// and ends; the test's cycle watchdog covers every other wait.
class fv_venc_enc_big_slice_test #(
  int DATA_W     = 128,
  int ADDR_W     = 40,
  int ID_W       = 4,
  int MAX_RD_OUT = 32,
  int MAX_WR_OUT = 16
) extends fv_venc_enc_test #(DATA_W, ADDR_W, ID_W, MAX_RD_OUT, MAX_WR_OUT);

  typedef fv_venc_enc_fault_chan#(DATA_W, ADDR_W, ID_W, MAX_RD_OUT, MAX_WR_OUT) fchan_t;
  typedef fv_env_pkg::fv_env_addr_t addr_t;

  // ABORT_DONE bound of doc/registers.rst (abort sequence, a slice waiting for ring space):
  // T_AD = 400 + ceil(L / B) + 4 P + 16 R + 8 Q + 2 M core cycles. M, the longest memory-port
  // round trip, is the specification's figure for an interconnect that answers within 24 AXI
  // cycles without contention, as the memory model does (latency 1 to 24 AXI cycles).
  localparam int AdFixedCycles = 400;
  localparam int MemRoundTripCycles = 100;
  localparam int BeatBytes = DATA_W / 8;  // B
  // Core cycles the test polls for ABORT_DONE before it takes the abort as hung
  localparam longint AbortPollCycles = 20000;
  // Core cycles the test polls CTRL.SOFT_RST after an abort that did not complete
  localparam longint SoftRstBoundCycles = 30000;
  localparam longint AbortDelayCycles = 8000;  // channel 1's doorbell to the CH_ABORT write
  localparam int RingBytes = 512;
  localparam int OtherRingBytes = 64 * 1024;
  localparam int OtherFrames = 4;
  localparam int BigFrame = 1;  // channel 0's frame with the slices larger than the ring
  localparam int I = fv_env_pkg::FV_DSC_TYPE_I;
  localparam int P = fv_env_pkg::FV_DSC_TYPE_P;
  localparam int Ok = fv_regs_pkg::FV_FSTAT_OK;
  localparam int Ab = fv_regs_pkg::FV_FSTAT_ABORTED;

  fchan_t fc;
  chan_t oc;
  int slice_max[3];  // largest slice of each of channel 0's frames (model)
  int slice_min[3];  // smallest slice of each of channel 0's frames (model)
  bit abort_ok;
  longint abort_cycles;  // CH_ABORT write start to the read that saw ABORT_DONE
  bit stalled;  // CH_STATUS.BUSY and RING_STALL of channel 0 before the abort
  int wp_before;  // CH_BS_WR_PTR of channel 0 before the abort
  int wp_after;
  int other_done_at_abort;
  int big_len;  // L: bytes of the waiting slice (slice 0 of the large frame, model)
  int big_pcm;  // P: its I_PCM MBs (model)
  int big_rows;  // R: its MB rows
  int run_rows;  // Q: rows of the aborted run after it
  longint t_ad;  // the bound
  longint late_read;  // start of the last read that found no ABORT_DONE after the bound

  function new(virtual tb_fv_venc_top_if vif,
               virtual fv_axi_if #(
                 .DATA_W(DATA_W),
                 .ADDR_W(ADDR_W),
                 .ID_W  (ID_W)
               ) axi_vif,
               virtual fv_apb_if apb_vif, fv_venc_top_cfg cfg, string test_name);
    super.new(vif, axi_vif, apb_vif, cfg, test_name);
    abort_ok            = 1'b0;
    abort_cycles        = -1;
    stalled             = 1'b0;
    wp_before           = -1;
    wp_after            = -1;
    other_done_at_abort = -1;
    big_len             = 0;
    big_pcm             = 0;
    big_rows            = 1;
    run_rows            = 0;
    t_ad                = 0;
    late_read           = -1;
  endfunction

  // Frame of w x h uniform random samples (every plane), from the run's seed.
  function fv_env_pkg::fv_env_frame noise_frame(int w, int h);
    fv_env_pkg::fv_env_frame f = new(w, h);
    for (int p = 0; p < 3; p++)
    for (int y = 0; y < f.plane_h(p); y++)
    for (int x = 0; x < f.plane_w(p); x++) f.set(p, x, y, 8'($urandom));
    return f;
  endfunction

  // Largest and smallest slice of the frame the model has just coded on channel ch.
  function void model_slices(int ch, output int mx, output int mn);
    mx = 0;
    mn = 1 << 30;
    for (int k = 0; k < fvm_dpi_pkg::fvm_dpi_slices(ch); k++) begin
      int len = fvm_dpi_pkg::fvm_dpi_slice(ch, k, fvm_dpi_pkg::FVM_SLC_LEN);
      if (len > mx) mx = len;
      if (len < mn) mn = len;
    end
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

  virtual function int plan();
    int bound;
    fc = new(env, sb, prod, cov, 0, 1'b1);
    chans.push_back(fc);
    oc               = add_chan(1, 1'b0);
    fc.bs_size       = RingBytes;
    oc.bs_size       = OtherRingBytes;
    oc.hold_doorbell = 1'b1;
    fc.model_setup();
    oc.model_setup();
    if (add(fc, lavfi_frame("testsrc2", 16, 16, 2, 0), 16, 16, 0, I, 40, Ok) != 0) return -1;
    model_slices(fc.ch, slice_max[0], slice_min[0]);
    if (add(fc, noise_frame(48, 32), 48, 32, 1, I, 0, Ab) != 0) return -1;
    model_slices(fc.ch, slice_max[1], slice_min[1]);
    big_len  = fvm_dpi_pkg::fvm_dpi_slice(fc.ch, 0, fvm_dpi_pkg::FVM_SLC_LEN);
    run_rows = fc.descs[BigFrame].h_mb() - big_rows;
    for (int a = 0; a < fc.descs[BigFrame].w_mb(); a++)
    if (fc.mb_field(a, fvm_dpi_pkg::FVM_MBF_MBK, 0) == int'(fv_env_pkg::FV_MBK_IPCM)) big_pcm++;
    bound = AdFixedCycles + (big_len + BeatBytes - 1) / BeatBytes + 4 * big_pcm + 16 * big_rows +
      8 * run_rows + 2 * MemRoundTripCycles;
    t_ad = longint'(bound);
    if (add(fc, lavfi_frame("testsrc2", 16, 16, 2, 1), 16, 16, 2, I, 40, Ok) != 0) return -1;
    model_slices(fc.ch, slice_max[2], slice_min[2]);
    for (int i = 0; i < OtherFrames; i++)
    if (add(
        oc,
        lavfi_frame(
          "smptebars", 32, 32, OtherFrames, i, "noise=alls=20:allf=t"
        ),
        32,
        32,
        i,
        i == 0 ? I : P,
        -1,
        Ok
      ) != 0)
      return -1;
    return 0;
  endfunction

  virtual function void check_plan();
    $display(
      "%s: channel 0 slices (model): frame 0 %0d bytes, frame 1 %0d to %0d, frame 2 up to %0d; %s",
      name, slice_max[0], slice_min[1], slice_max[1], slice_max[2], $sformatf("ring %0d bytes",
                                                                              RingBytes));
    if (slice_min[1] < RingBytes)
      env.fail($sformatf(
               "plan: frame %0d has a slice of %0d bytes, inside the %0d-byte ring",
               BigFrame,
               slice_min[1],
               RingBytes
               ));
    if (slice_max[0] >= RingBytes || slice_max[2] >= RingBytes)
      env.fail("plan: a slice of frame 0 or 2 does not fit the ring");
    if (oc.n_p_inter == 0) env.fail("plan: channel 1's P frames hold no inter MB");
    $display(
      "%s: ABORT_DONE bound T_AD = %0d core cycles (L %0d, B %0d, P %0d, R %0d, Q %0d, M %0d)",
      name, t_ad, big_len, BeatBytes, big_pcm, big_rows, run_rows, MemRoundTripCycles);
  endfunction

  // Core cycles polled: CTRL.SOFT_RST until it reads 0; 1 when it did within the bound.
  task automatic soft_reset();
    bit     [31:0] v;
    longint        t0;
    bit            ok = 1'b0;
    t0 = env.vif.core_cycle;
    env.wr_ok(env.ga("CTRL"), 32'h7 | env.rm.bit_of("CTRL.SOFT_RST"), "CTRL.SOFT_RST");
    while (!ok && env.vif.core_cycle - t0 < SoftRstBoundCycles) begin
      env.rd_ok(env.ga("CTRL"), v);
      ok = (v & env.rm.bit_of("CTRL.SOFT_RST")) == 0;
    end
    if (ok)
      $display(
        "%s: CTRL.SOFT_RST completed %0d core cycles after its write", name, env.vif.core_cycle - t0
      );
    else
      env.fail($sformatf(
               "CTRL.SOFT_RST still reads 1 %0d core cycles after its write", SoftRstBoundCycles));
  endtask

  virtual task automatic background();
    bit     [31:0] st;
    bit     [31:0] v;
    longint        t0;
    // Frame 0 completed and consumed: the next doorbell hands the large frame to hardware
    wait (fc.n_sub > BigFrame || done);
    if (done) return;
    oc.ring_held_doorbell();
    env.wait_core(32'(AbortDelayCycles));
    isr_hold = 1'b1;
    wait (waiting_irq);
    env.rd_ok(fc.ca("CH_STATUS"), st);
    env.rd_ok(fc.ca("CH_BS_WR_PTR"), v);
    wp_before = int'(v[27:0]);
    stalled = st[env.rm.lsb("CH_STATUS.BUSY")] && st[env.rm.lsb("CH_STATUS.RING_STALL")];
    other_done_at_abort = oc.n_done;
    $display("%t %s: before the abort: channel 0 CH_STATUS 0x%08h, CH_BS_WR_PTR %0d (%s %0d); %s",
             $time, name, st, wp_before, "consumed up to", fc.rd_ptr,
             $sformatf("channel 1 has completed %0d of %0d frames", oc.n_done, OtherFrames));
    if (!stalled) env.fail("channel 0 is not BUSY with RING_STALL before the abort");
    if (wp_before != fc.rd_ptr || wp_before == 0)
      env.fail($sformatf(
               "channel 0: CH_BS_WR_PTR %0d before the abort, %0d consumed (must be equal, not 0)",
               wp_before,
               fc.rd_ptr
               ));
    // The fault channel's service takes ABORT_DONE (its checks, then CH_CTRL.EN and the IDR frame)
    fc.abort_wait  = 1'b1;
    fc.enable_next = 1'b1;
    fc.abort_cycle = env.vif.core_cycle;
    fc.fault_cycle.push_back(fc.abort_cycle);
    // t0 is at or before the first PCLK edge of the write's setup phase; a read whose setup
    // starts after t0 + T_AD samples the cause after the bound
    t0 = env.vif.core_cycle;
    env.wr_ok(fc.ca("CH_ABORT"), env.rm.bit_of("CH_ABORT.ABORT"), "abort the stalled frame");
    while (!abort_ok && env.vif.core_cycle - t0 <= AbortPollCycles) begin
      longint t_rd = env.vif.core_cycle;
      env.rd_ok(fc.ca("CH_INT_STATUS"), v);
      if ((v & env.rm.bit_of("CH_INT_STATUS.ABORT_DONE")) != 0) begin
        abort_ok     = 1'b1;
        abort_cycles = env.vif.core_cycle - t0;
      end else if (t_rd - t0 > t_ad) begin
        late_read = t_rd - t0;
      end
    end
    if (late_read >= 0)
      env.fail($sformatf(
               "CH_INT_STATUS.ABORT_DONE still 0 in a read started %0d core cycles after %s %0d",
               late_read,
               "the CH_ABORT write; bound T_AD",
               t_ad
               ));
    if (!abort_ok) begin
      env.rd_ok(fc.ca("CH_ABORT"), v);
      env.rd_ok(fc.ca("CH_STATUS"), st);
      env.fail($sformatf(
               "no ABORT_DONE %0d core cycles after the CH_ABORT write (CH_ABORT 0x%08h, %s%08h)",
               AbortPollCycles,
               v,
               "channel 0 CH_STATUS 0x",
               st
               ));
      soft_reset();
      print_progress();
      sb.report();
      env.finish();
      return;
    end
    $display("%t %s: ABORT_DONE read %0d core cycles after the CH_ABORT write (bound T_AD %0d)",
             $time, name, abort_cycles, t_ad);
    env.rd_ok(fc.ca("CH_BS_WR_PTR"), v);
    wp_after = int'(v[27:0]);
    if (wp_after != wp_before)
      env.fail($sformatf(
               "channel 0: CH_BS_WR_PTR %0d after the abort, %0d before", wp_after, wp_before));
    isr_hold = 1'b0;
  endtask

  virtual function void check_end();
    addr_t        da = prod.desc_addr(fc.ch, fc.desc_idx[BigFrame]);
    bit    [31:0] bc = chan_t::word_at(env.mem.store, da + addr_t'(fv_env_pkg::FV_DSC_BYTES_OFS));
    bit    [31:0] s3 = chan_t::word_at(env.mem.store, da + addr_t'(fv_env_pkg::FV_DSC_STAT3_OFS));
    $display("%s: channel 1 completed %0d frames before the abort; %0d core cycles to ABORT_DONE",
             name, other_done_at_abort, abort_cycles);
    if (!abort_ok) env.fail("the abort did not complete");
    if (fc.n_abort_done != 1 || fc.drain_cycles.size() != 1)
      env.fail($sformatf(
               "%0d ABORT_DONE serviced, %0d drains measured, one abort written",
               fc.n_abort_done,
               fc.drain_cycles.size()
               ));
    if (fc.n_frame_err != 0) env.fail($sformatf("%0d FRAME_ERR on channel 0", fc.n_frame_err));
    if (fc.n_stall == 0) env.fail("no RING_STALL interrupt on channel 0");
    if (bc != 0 || s3[15:0] != 0)
      env.fail($sformatf(
               "frame %0d: BYTE_COUNT %0d and SLICES %0d after its abort (nothing published)",
               BigFrame,
               bc,
               s3[15:0]
               ));
  endfunction

endclass
