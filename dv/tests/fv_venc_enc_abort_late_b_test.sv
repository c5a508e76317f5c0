// fv_venc_enc_abort_late_b_test: CH_ABORT of a real-time frame while the memory answers the
// reconstruction writes late, so that the aborted frame's later RECW bursts complete locally
// behind AXI bursts whose responses are thousands of cycles away and the memory port would let
// dbf's RECW client hold more requests without a response than its tag FIFO has entries
// (doc/testplan.rst, abort sequence: fv_venc_enc_abort_late_b_*; doc/dbf.rst, parameters and
// ports; doc/interfaces.rst, memory-port client interface, response tracking; doc/mem.rst, write
// responses and checkers).
// Channels a (0) and b (1, fv_venc_enc_fault_chan), both real-time, one-group frames of 128x64
// (multi-camera) or 64x64 (sensor-node), one-row slices, fixed QP, default AXI latencies. a
// codes an IDR frame of testsrc2; then b an IDR frame of smptebars with noise, and at b's first
// source read on AXI a's P frame is rung behind it. When b's frame has issued 90 to 98 of its
// 112 RECW bursts on AXI (ID FV_CLI_RECW inside its REC buffers; 2 W H + 2 W (H - 1) bursts per
// frame, doc/dbf.rst, transactions of one MB; the same share of 56 at sensor-node; a's first
// frame must show that count) the memory model answers RECW writes 6,000 to 9,000 AXI cycles
// late (its write latency override), and 400 to 800 core cycles later CH_ABORT of b is written.
// With +late_b_early every RECW write from the start is 1,500 to 4,000 AXI cycles late and
// CH_ABORT is written at b's first to eighth RECW burst on AXI. The override ends 30,000 core
// cycles after the CH_ABORT write. Then b's IDR and P frames (after CH_CTRL.EN) and a's second P
// frame. Checks: b's frame ABORTED without FRAME_ERR, some of its RECW bursts completed locally;
// ABORT_DONE with CH_ABORT.ABORT 0 within 100,000 core cycles of the override's end (else the
// run stops there with both channels' state); the other frames bit-exact with the model and
// decoded by ffmpeg; no bound-checker assertion (it fails the run) and no protocol violation.
// A probe of dbf's RECW client port (request handshakes, write responses and mem's ready, each
// core cycle) prints the peak of requests without a response: it must never exceed the tag
// FIFO's 16 entries, and the case must be reached: multi-camera, 16 without a response while
// mem's RECW port is ready (mem would take one more); sensor-node, a peak above CFG_MAX_WR_OUT.
class fv_venc_enc_abort_late_b_test #(
  int DATA_W     = 128,
  int ADDR_W     = 40,
  int ID_W       = 4,
  int MAX_RD_OUT = 32,
  int MAX_WR_OUT = 16
) extends fv_venc_enc_test #(DATA_W, ADDR_W, ID_W, MAX_RD_OUT, MAX_WR_OUT);

  typedef fv_venc_enc_fault_chan#(DATA_W, ADDR_W, ID_W, MAX_RD_OUT, MAX_WR_OUT) fchan_t;
  typedef fv_env_pkg::fv_env_addr_t addr_t;

  localparam int NumFrames = 3;  // per channel
  localparam int TagFifoDepth = 16;  // dbf's RECW tag FIFO (doc/dbf.rst, parameters and ports)
  localparam longint AbortBound = 100000;  // core cycles from the override's end to ABORT_DONE
  localparam int unsigned RestoreDelay = 30000;  // core cycles from the CH_ABORT write to the end
  localparam int I = fv_env_pkg::FV_DSC_TYPE_I;
  localparam int P = fv_env_pkg::FV_DSC_TYPE_P;
  localparam int Ok = fv_regs_pkg::FV_FSTAT_OK;
  localparam int Ab = fv_regs_pkg::FV_FSTAT_ABORTED;
  localparam int Recw = int'(fv_env_pkg::FV_CLI_RECW);
  localparam int Src = int'(fv_env_pkg::FV_CLI_SRC);

  chan_t  ca;
  fchan_t cb;
  bit     early;
  int     frame_w;
  int     frame_h;
  int     n_frame_recw;  // RECW bursts of one frame (doc/dbf.rst)
  int     trigger;  // b's RECW bursts on AXI at the latency switch or the abort
  int     abort_delay;  // core cycles from the latency switch to the CH_ABORT write
  // AXI observation (watch_axi): RECW bursts of a's first and b's first frame, RECW bursts
  // without a response, b's first source read
  int     n_a0_recw;
  int     n_b0_recw;
  int     axi_recw_out;
  int     axi_recw_peak;
  bit     b_started;
  // At the CH_ABORT write
  bit     abort_written;
  longint abort_core_cycle;
  int     axi_wait_at_abort;
  int     b0_recw_at_abort;
  longint restore_core_cycle;  // the override's end (0: not yet)
  // dbf's RECW client port (recw_cycle): requests without a response, peak, cycles with
  // TagFifoDepth or more while mem's port is ready, requests above TagFifoDepth
  int     recw_out;
  int     recw_peak;
  int     n_full_ready;
  int     n_over_fifo;

  function new(virtual tb_fv_venc_top_if vif,
               virtual fv_axi_if #(
                 .DATA_W(DATA_W),
                 .ADDR_W(ADDR_W),
                 .ID_W  (ID_W)
               ) axi_vif,
               virtual fv_apb_if apb_vif, fv_venc_top_cfg cfg, string test_name);
    super.new(vif, axi_vif, apb_vif, cfg, test_name);
    cycles_per_mb      = 4000;
    early              = $test$plusargs("late_b_early");
    n_a0_recw          = 0;
    n_b0_recw          = 0;
    axi_recw_out       = 0;
    axi_recw_peak      = 0;
    b_started          = 1'b0;
    abort_written      = 1'b0;
    abort_core_cycle   = 0;
    axi_wait_at_abort  = 0;
    b0_recw_at_abort   = 0;
    restore_core_cycle = 0;
    recw_out           = 0;
    recw_peak          = 0;
    n_full_ready       = 0;
    n_over_fifo        = 0;
  endfunction

  // dbf's RECW client port in one core cycle (tb_fv_venc_top): req, a request handshake; rsp, a
  // write response event; ready, mem's recw_mem_aw_ready.
  function void recw_cycle(bit req, bit rsp, bit ready);
    if (recw_out >= TagFifoDepth && ready) n_full_ready++;
    recw_out = recw_out + int'(req) - int'(rsp);
    if (recw_out > recw_peak) recw_peak = recw_out;
    if (recw_out > TagFifoDepth) n_over_fifo++;
  endfunction

  function int add(chan_t c, string src, int i, int ftype, int outcome, string filters = "");
    fv_env_pkg::fv_env_frame  f = lavfi_frame(src, frame_w, frame_h, NumFrames, i, filters);
    fv_env_pkg::fv_env_layout lay;
    if (f == null) return -1;
    lay = new(1'b1, frame_w, frame_h, frame_w, frame_w, 0, 0, frame_w, frame_h, c.src_base(i));
    return c.add_frame(
      f, lay, ftype, ftype == I, fv_env_pkg::FV_DSC_SLICE_ROW, 1'b0, 0, 0, 0, 0, -1, outcome
    );
  endfunction

  virtual function int plan();
    int a_types  [NumFrames] = '{I, P, P};
    int b_types  [NumFrames] = '{I, I, P};
    int b_expects[NumFrames] = '{Ab, Ok, Ok};
    int w_mb;
    int h_mb;
    frame_w      = env.cfg.num_ch == 2 ? 64 : 128;
    frame_h      = 64;
    w_mb         = frame_w / 16;
    h_mb         = frame_h / 16;
    n_frame_recw = 2 * w_mb * h_mb + 2 * w_mb * (h_mb - 1);
    if (early) trigger = $urandom_range(8, 1);
    else trigger = $urandom_range((n_frame_recw * 98) / 112, (n_frame_recw * 90) / 112);
    abort_delay = $urandom_range(800, 400);
    if (early) env.mem_cfg.set_wr_override(Recw, 1500, 4000, 0, '1);
    ca               = add_chan(0, 1'b1);
    ca.hold_doorbell = 1'b1;
    cb               = new(env, sb, prod, cov, 1, 1'b1);
    cb.hold_doorbell = 1'b1;
    chans.push_back(cb);
    ca.model_setup();
    cb.model_setup();
    for (int i = 0; i < NumFrames; i++) if (add(ca, "testsrc2", i, a_types[i], Ok) != 0) return -1;
    for (int i = 0; i < NumFrames; i++)
    if (add(cb, "smptebars", i, b_types[i], b_expects[i], "noise=alls=20:allf=t") != 0) return -1;
    if (early)
      $display(
        "%s: %0dx%0d frames, %0d RECW bursts per frame; %s %0d",
        name,
        frame_w,
        frame_h,
        n_frame_recw,
        "RECW writes 1,500 to 4,000 AXI cycles late, CH_ABORT at b's burst",
        trigger
      );
    else
      $display(
        "%s: %0dx%0d frames, %0d RECW bursts per frame; %s %0d, CH_ABORT %0d %s",
        name,
        frame_w,
        frame_h,
        n_frame_recw,
        "RECW writes 6,000 to 9,000 AXI cycles late from b's burst",
        trigger,
        abort_delay,
        "core cycles later"
      );
    return 0;
  endfunction

  virtual function void check_plan();
    if (ca.n_p_inter == 0 || cb.n_p_inter == 0) env.fail("plan: P frames without inter MBs");
  endfunction

  function bit in_buf(addr_t a, addr_t lo, addr_t span);
    return a >= lo && a < lo + span;
  endfunction

  // AXI observation at every AXI clock edge until the end of the run.
  task automatic watch_axi();
    addr_t a0_rec = ca.descs[0].rec_y;
    addr_t b0_rec = cb.descs[0].rec_y;
    addr_t b0_src = cb.src_base(0);
    while (!done && !expired) begin
      bit src_rd;
      @(posedge env.axi_vif.aclk);
      if (env.axi_vif.awvalid && env.axi_vif.awready && int'(env.axi_vif.awid) == Recw) begin
        if (in_buf(addr_t'(env.axi_vif.awaddr), a0_rec, chan_t::RecSpan)) n_a0_recw++;
        if (in_buf(addr_t'(env.axi_vif.awaddr), b0_rec, chan_t::RecSpan)) n_b0_recw++;
        axi_recw_out++;
        if (axi_recw_out > axi_recw_peak) axi_recw_peak = axi_recw_out;
      end
      if (env.axi_vif.bvalid && env.axi_vif.bready && int'(env.axi_vif.bid) == Recw) axi_recw_out--;
      src_rd = env.axi_vif.arvalid && env.axi_vif.arready && int'(env.axi_vif.arid) == Src;
      if (src_rd && in_buf(addr_t'(env.axi_vif.araddr), b0_src, chan_t::SrcSpan)) b_started = 1'b1;
    end
  endtask

  // Ends the run when the abort has not completed in its bound: both channels' state.
  task automatic give_up(string why);
    bit [31:0] ab;
    bit [31:0] st;
    expired = 1'b1;  // the interrupt service stays off the APB from here
    env.fail(why);
    print_progress();
    env.rd_ok(cb.ca("CH_ABORT"), ab);
    env.rd_ok(cb.ca("CH_STATUS"), st);
    $display("%s: channel 1: CH_ABORT 0x%08h, CH_STATUS 0x%08h", name, ab, st);
    env.rd_ok(ca.ca("CH_STATUS"), st);
    $display("%s: channel 0: CH_STATUS 0x%08h", name, st);
    $display("%s: %0d RECW requests without a response at dbf's client port (peak %0d), %0d %s",
             name, recw_out, recw_peak, axi_recw_out, "RECW bursts without a response on AXI");
    sb.report();
    $display("TEST FAILED %s: %s (%0d errors)", name, why, env.errors);
    $finish;
  endtask

  // Frames rung in the order of the plan, the late responses, the abort and its bound.
  virtual task automatic background();
    fork
      watch_axi();
    join_none
    ca.ring_next();
    wait (ca.n_done >= 1 || done || expired);
    if (done || expired) return;
    cb.next_submit();
    wait (b_started || done || expired);
    if (done || expired) return;
    ca.ring_next();
    if (!early) begin
      wait (n_b0_recw >= trigger || done || expired);
      if (done || expired) return;
      env.mem_cfg.set_wr_override(Recw, 6000, 9000, env.mem.slave.cycle, '1);
      $display("%t %s: RECW writes 6,000 to 9,000 AXI cycles late from core cycle %0d (%s %0d)",
               $time, name, env.vif.core_cycle, "b's RECW bursts on AXI:", n_b0_recw);
      env.wait_core(abort_delay);
    end else begin
      wait (n_b0_recw >= trigger || done || expired);
      if (done || expired) return;
    end
    abort_core_cycle  = env.vif.core_cycle;
    axi_wait_at_abort = axi_recw_out;
    b0_recw_at_abort  = n_b0_recw;
    cb.abort_cycle    = abort_core_cycle;
    cb.fault_cycle.push_back(abort_core_cycle);
    cb.abort_wait  = 1'b1;
    cb.enable_next = 1'b1;
    env.wr_ok(cb.ca("CH_ABORT"), env.rm.bit_of("CH_ABORT.ABORT"), "abort with late RECW responses");
    abort_written = 1'b1;
    $display("%t %s: CH_ABORT of channel 1 at core cycle %0d: %0d of its %0d RECW bursts %s %0d %s",
             $time, name, abort_core_cycle, b0_recw_at_abort, n_frame_recw,
             "on AXI; RECW bursts without a response:", axi_wait_at_abort,
             $sformatf("on AXI, %0d at dbf's port", recw_out));
    env.wait_core(RestoreDelay);
    env.mem_cfg.wr_ovr_to = env.mem.slave.cycle;
    restore_core_cycle    = env.vif.core_cycle;
    $display("%t %s: RECW write latency back to the default at core cycle %0d", $time, name,
             restore_core_cycle);
    while (cb.n_abort_done == 0 && !done && !expired &&
           env.vif.core_cycle < restore_core_cycle + AbortBound)
      @(posedge env.vif.core_clk);
    if (done || expired) return;
    if (cb.n_abort_done == 0)
      give_up(
        $sformatf(
        "no ABORT_DONE %0d core cycles after the RECW latency returned to the default", AbortBound
        ));
    wait (ca.n_done >= 2 || done || expired);
    if (done || expired) return;
    ca.ring_next();
  endtask

  virtual function void check_end();
    longint done_at;
    $display("%s: RECW requests without a response at dbf's client port: peak %0d; %0d %s %0d %s",
             name, recw_peak, n_full_ready, "core cycles with", TagFifoDepth,
             "or more while mem's RECW port was ready");
    $display("%s: RECW bursts without a response on AXI: peak %0d, %0d at the CH_ABORT write",
             name, axi_recw_peak, axi_wait_at_abort);
    $display("%s: channel 0 frame 0: %0d RECW bursts on AXI; channel 1 frame 0: %0d on AXI, %s",
             name, n_a0_recw, n_b0_recw, $sformatf("%0d at the CH_ABORT write, of %0d",
                                                   b0_recw_at_abort, n_frame_recw));
    if (!abort_written) env.fail("CH_ABORT was not written");
    if (cb.n_abort_done != 1 || cb.drain_cycles.size() != 1) begin
      env.fail($sformatf(
               "%0d ABORT_DONE serviced, %0d drains measured, one abort planned",
               cb.n_abort_done,
               cb.drain_cycles.size()
               ));
    end else begin
      done_at = abort_core_cycle + cb.drain_cycles[0];
      $display("%s: ABORT_DONE serviced %0d core cycles after the CH_ABORT write; %s %0d", name,
               cb.drain_cycles[0], "the RECW latency returned to the default after",
               restore_core_cycle - abort_core_cycle);
      if (restore_core_cycle == 0 || done_at > restore_core_cycle + AbortBound)
        env.fail($sformatf(
                 "ABORT_DONE %0d core cycles after the RECW latency returned, bound %0d",
                 done_at - restore_core_cycle,
                 AbortBound
                 ));
    end
    if (cb.n_frame_err != 0) env.fail($sformatf("%0d FRAME_ERR on channel 1", cb.n_frame_err));
    if (n_a0_recw != n_frame_recw)
      env.fail($sformatf(
               "channel 0 frame 0: %0d RECW bursts on AXI, %0d expected", n_a0_recw, n_frame_recw));
    if (n_b0_recw >= n_frame_recw)
      env.fail($sformatf(
               "channel 1 frame 0: all %0d RECW bursts on AXI, none completed locally: %s",
               n_b0_recw,
               "the case was not reached"
               ));
    if (n_over_fifo != 0)
      env.fail($sformatf(
               "%0d core cycles with more than %0d RECW requests without a response %s",
               n_over_fifo,
               TagFifoDepth,
               "at dbf's client port (its tag FIFO's entries)"
               ));
    if (env.cfg.num_ch == 2) begin
      if (recw_peak <= MAX_WR_OUT)
        env.fail($sformatf(
                 "at most %0d RECW requests without a response, not above CFG_MAX_WR_OUT: %s",
                 recw_peak,
                 "the case was not reached"
                 ));
    end else if (n_full_ready == 0) begin
      env.fail($sformatf(
               "never %0d RECW requests without a response while mem's port was ready: %s",
               TagFifoDepth,
               "the case was not reached"
               ));
    end
    if (recw_out != 0)
      env.fail($sformatf("%0d RECW writes without a response at the end", recw_out));
  endfunction

endclass
