// fv_venc_top_desc_test: descriptor ring test of fv_venc through its pins, for either
// configuration (doc/formats.rst: frame descriptor ring, descriptor checks, status area;
// doc/registers.rst: doorbell, interrupts, error capture; doc/sched.rst: descriptor fetch,
// frame start, abort). Expected values come from those pages
// (fv_venc_top_desc, fv_venc_top_ring) and the register description, never from the design.
// (a) Every channel (even ones best-effort, odd ones real-time) at the same time; each gets
//     descriptors with every invalid field class of the descriptor checks (IDR frames, so that
//     NEED_IDR cannot decide) and non-IDR frames while NEED_IDR is set, in batches with one
//     doorbell (or two back-to-back), the ring wrapping. Each must end with its FSTAT code in
//     the status area, CH_DESC_TAIL passing it after the status write's response, FRAME_ERR and
//     DESC_EMPTY raised, irq high, CH_STATUS reporting the last frame; and the next descriptor
//     processed.
// (c) Channel 0: fetches answered with SLVERR and DECERR: status BUS_ERROR with client DESC,
//     response and address, the first error captured in CH_ERR_* until VALID is cleared, the
//     next descriptor processed (the requirements: an error aborts only the owning frame); a
//     status write answered with SLVERR is only captured (WRITE = 1), TAIL advances.
// (b) Channel 1: two valid IDR frames are fetched (one 128-byte read of client DESC per
//     entry), BUSY and GSTATUS.IDLE low; CH_CTRL.EN cleared: setup registers locked while BUSY,
//     CH_CTRL.EN set while BUSY refused (PSLVERR), the frame in flight completes, BUSY read 0
//     only with TAIL advanced, the next entry is not fetched until CH_CTRL.EN is set again; both complete with FSTAT OK, TAIL, SLICE_DONE, FRAME_DONE, GSTATUS.IDLE back to 1.
// (d) Channel 1's frame slice waits for an empty bitstream ring (RING_STALL) while channel 0's
//     failing descriptors complete (pre-checks) and a valid frame of channel 0 is coded; the
//     ring consumed, it completes. Then a frame of channel 0 started after one of channel 1
//     completes after it (status write order, T_END).
// (e) CH_ABORT of channel 1 with a frame waiting for ring space (FSTAT ABORTED, nothing
//     published) and with a frame being coded (ABORTED, or OK when it finished first): the
//     frame drains, ABORT_DONE with TAIL past it, CH_ABORT reads 0, NEED_IDR, no FRAME_ERR;
//     CH_ABORT of channel 0 (no started frame): ABORT_DONE at once.
// A valid frame's status area: OK (ABORTED), SLICES the frame's slices, BYTE_COUNT the bytes
// from the write pointer before it to RING_END, and those ring bytes hold SPS, PPS and SLICES
// slice NAL units (start codes, emulation prevention, header bytes, first_mb_in_slice) that the
// slice-table records match (fv_venc_top_ring). Every ring burst is checked (client, size,
// QoS, once per submission); every other burst must come from a pipeline client and lie in
// that client's buffers of a valid frame or in the channel's staging, save or bitstream area;
// the AXI memory model runs with random latency, reordering and backpressure. A cycle watchdog
// ends the test.
class fv_venc_top_desc_test #(
  int DATA_W     = 128,
  int ADDR_W     = 40,
  int ID_W       = 4,
  int MAX_RD_OUT = 32,
  int MAX_WR_OUT = 16
);

  typedef fv_venc_top_env#(DATA_W, ADDR_W, ID_W, MAX_RD_OUT, MAX_WR_OUT) env_t;
  typedef fv_venc_top_ring#(DATA_W, ADDR_W, ID_W, MAX_RD_OUT, MAX_WR_OUT) ring_t;
  typedef fv_venc_top_desc fv_venc_top_desc_q_t[$];

  localparam longint unsigned WatchdogCycles = 3000000;
  localparam int unsigned PollReads = 400;  // reads of one poll loop (about 60,000 core cycles)
  localparam int unsigned FramePollReads = 8000;  // poll reads while valid frames are coded
  localparam int unsigned TimerDiv = 49;  // TIMER_PRESCALE.DIV of the test
  localparam int unsigned NumBadKinds = 20;  // invalid field classes of make_bad()
  localparam int unsigned NumIdrKinds = 4;  // NEED_IDR cases of make_need_idr()

  env_t env;
  string name;
  ring_t rings[$];
  int unsigned rd_cur;
  int unsigned wr_cur;
  fv_axi_pkg::fv_axi_txn other[$];  // completed bursts outside every ring
  int unsigned n_busy;  // rings still running part (a)
  int unsigned n_pipe[16];  // accepted bursts of the pipeline clients, per AXI ID

  function new(virtual tb_fv_venc_top_if vif,
               virtual fv_axi_if #(
                 .DATA_W(DATA_W),
                 .ADDR_W(ADDR_W),
                 .ID_W  (ID_W)
               ) axi_vif,
               virtual fv_apb_if apb_vif, fv_venc_top_cfg cfg, string name);
    env       = new(vif, axi_vif, apb_vif, cfg, name);
    this.name = name;
    rd_cur    = 0;
    wr_cur    = 0;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Descriptors
  // ---------------------------------------------------------------------------------------------
  function fv_venc_top_desc base_desc();
    int unsigned     w = 16 * $urandom_range(4, 1);
    int unsigned     h = 16 * $urandom_range(3, 1);
    fv_venc_top_desc d = new(w, h);
    return d;
  endfunction

  // An IDR descriptor with one field class of the descriptor checks made invalid.
  function fv_venc_top_desc make_bad(int unsigned kind);
    fv_venc_top_desc       d = base_desc();
    bit              [3:0] bad4            [$] = '{4'h7, 4'h9, 4'h8};  // +7, -7, -8
    case (kind)
      0: begin
        d.frame_type = 2'd3;
        d.what       = "TYPE 3";
      end
      1: begin
        d.frame_type = 2'(fv_venc_top_desc::TypeP);
        d.what       = "IDR with TYPE P";
      end
      2: begin
        d.frame_type = 2'(fv_venc_top_desc::TypeB);
        d.what       = "IDR with TYPE B";
      end
      3: begin
        d.dbf_idc = 2'd3;
        d.what    = "DBF_IDC 3";
      end
      4: begin
        d.alpha = bad4[$urandom_range(2)];
        d.what  = "ALPHA outside -6..6";
      end
      5: begin
        d.beta = bad4[$urandom_range(2)];
        d.what = "BETA outside -6..6";
      end
      6: begin
        d.qp_ovr = 1'b1;
        d.qp     = 6'($urandom_range(63, 52));
        d.what   = "QP_OVR with QP above 51";
      end
      7: begin
        d.slice_h = 2'(fv_venc_top_desc::SliceFrame);
        d.what    = "SLICE_H whole frame (invalid on a best-effort channel only)";
      end
      8: begin
        d.crop_w = 16'd0;
        d.what   = "CROP_W zero";
      end
      9: begin
        d.crop_h = 16'd0;
        d.what   = "CROP_H zero";
      end
      10: begin
        d.crop_w = d.crop_w - 16'd1;
        d.what   = "CROP_W odd";
      end
      11: begin
        d.crop_h = d.crop_h - 16'd1;
        d.what   = "CROP_H odd";
      end
      12: begin
        d.crop_x   = 16'(2 * $urandom_range(4) + 1);
        d.y_stride = d.y_stride + 16'd16;
        d.what     = "CROP_X odd";
      end
      13: begin
        d.crop_y = 16'(2 * $urandom_range(4) + 1);
        d.what   = "CROP_Y odd";
      end
      14: begin
        d.crop_x   = 16'd0;
        d.crop_w   = 16'(env.cfg.max_width + 2 * $urandom_range(8, 1));
        d.y_stride = 16'((int'(d.crop_w) + 15) / 16 * 16);
        d.what     = "16 W_mb above CFG_MAX_WIDTH";
      end
      15: begin
        d.crop_h = 16'(env.cfg.max_height + 2 * $urandom_range(8, 1));
        d.what   = "16 H_mb above CFG_MAX_HEIGHT";
      end
      16: begin
        d.y_stride = d.y_stride + 16'(2 * $urandom_range(7, 1));
        d.what     = "Y_STRIDE not a multiple of 16";
      end
      17: begin
        d.c_stride = d.c_stride + 16'(2 * $urandom_range(7, 1));
        d.what     = "C_STRIDE not a multiple of 16";
      end
      18: begin
        d.crop_x   = 16'(16 * $urandom_range(2, 1));
        d.y_stride = 16'((int'(d.crop_x) + int'(d.crop_w)) / 16 * 16 - 16);
        d.what     = "Y_STRIDE below CROP_X + CROP_W";
      end
      default: begin
        d.crop_x   = 16'(2 * $urandom_range(3, 1));
        d.y_stride = 16'(d.crop_w);
        d.what     = "Y_STRIDE below CROP_X + CROP_W (by an even CROP_X below 16)";
      end
    endcase
    return d;
  endfunction

  // A non-IDR descriptor with valid fields: NEED_IDR while the channel needs an IDR frame.
  // Kind 3 puts every field at a legal limit. The size is 16x16 (W_mb = H_mb = 1) except in
  // kind 2, which uses the limits of the configuration.
  function fv_venc_top_desc make_need_idr(int unsigned kind);
    fv_venc_top_desc d = new(16, 16);
    d.idr = 1'b0;
    case (kind)
      0: begin
        d.frame_type = 2'(fv_venc_top_desc::TypeP);
        d.what       = "non-IDR P frame while NEED_IDR";
      end
      1: begin
        d.frame_type = 2'(fv_venc_top_desc::TypeB);
        d.what       = "non-IDR B frame while NEED_IDR";
      end
      2: begin
        d.frame_type = 2'(fv_venc_top_desc::TypeP);
        d.crop_x     = 16'd0;
        d.crop_y     = 16'd0;
        d.crop_w     = 16'(env.cfg.max_width);
        d.crop_h     = 16'(env.cfg.max_height);
        d.y_stride   = 16'(env.cfg.max_width);
        d.c_stride   = 16'(env.cfg.max_width);
        d.what       = "non-IDR P frame of the largest size while NEED_IDR";
      end
      default: begin
        d.frame_type = 2'(fv_venc_top_desc::TypeI);
        d.alpha      = 4'hA;  // -6
        d.beta       = 4'h6;
        d.dbf_idc    = 2'd2;
        d.qp_ovr     = 1'b1;
        d.qp         = 6'd51;
        d.y_stride   = 16'(((int'(d.crop_x) + int'(d.crop_w) + 15) / 16) * 16);
        d.what       = "non-IDR I frame with fields at their limits while NEED_IDR";
      end
    endcase
    return d;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Ring service
  // ---------------------------------------------------------------------------------------------
  // One completed burst: a ring's own, or a pipeline client's inside its buffers (counted),
  // or an error.
  function void take_one(fv_axi_pkg::fv_axi_txn t);
    bit mine = 1'b0;
    foreach (rings[i]) if (!mine) mine = rings[i].take_burst(t);
    if (mine) return;
    foreach (rings[i]) if (!mine) mine = rings[i].in_buffers(t);
    if (mine && t.id < 16) n_pipe[t.id]++;
    else other.push_back(t);
  endfunction

  // Match the monitor's completed bursts from the cursors on against the rings and the valid
  // frames' buffers, reads and writes merged in completion order (a fetch completes before
  // its entry's status write; a status response comes before the next entry's fetch).
  function void take_bus();
    while (rd_cur < env.mem.monitor.rd_done.size() || wr_cur < env.mem.monitor.wr_done.size()) begin
      bit take_rd = wr_cur >= env.mem.monitor.wr_done.size();
      if (!take_rd && rd_cur < env.mem.monitor.rd_done.size())
        take_rd = env.mem.monitor.rd_done[rd_cur].done_cycle <=
            env.mem.monitor.wr_done[wr_cur].done_cycle;
      if (take_rd) begin
        take_one(env.mem.monitor.rd_done[rd_cur]);
        rd_cur++;
      end else begin
        take_one(env.mem.monitor.wr_done[wr_cur]);
        wr_cur++;
      end
    end
    while (other.size() > 0) begin
      fv_axi_pkg::fv_axi_txn t = other.pop_front();
      env.fail(
        {"AXI burst outside the descriptor rings and the valid frames' buffers: ", t.to_string()});
    end
  endfunction

  task automatic read_tick(output bit [31:0] tick);
    env.rd_ok(env.ga("TIMER"), tick);
  endtask

  // Submit ds on ring r and wait until CH_DESC_TAIL reaches HEAD, checking every completed
  // entry. mode 0: poll CH_DESC_TAIL; mode 1: poll CH_INT_STATUS.DESC_EMPTY, then TAIL must
  // already equal HEAD; mode 2: two doorbells back-to-back, poll TAIL.
  task automatic run_batch(ring_t r, fv_venc_top_desc ds[$], int unsigned mode,
                           bit [1:0] err_resp[$] = '{});
    bit              [31:0] tick_lo;
    bit              [31:0] tick_hi;
    bit              [31:0] wp;
    bit              [31:0] v;
    bit                     ok;
    bit              [31:0] ist;
    fv_venc_top_desc        first                                                              [$];
    bit              [ 1:0] first_err                                                          [$];
    bit              [31:0] desc_empty = 32'd1 << fv_regs_pkg::FV_CH_INT_STATUS_DESC_EMPTY_LSB;
    env.rd_ok(r.ca("CH_BS_WR_PTR"), wp);
    read_tick(tick_lo);
    if (mode == 2 && ds.size() >= 2) begin
      int half = ds.size() / 2;
      for (int i = 0; i < half; i++) begin
        first.push_back(ds.pop_front());
        first_err.push_back((err_resp.size() > 0) ? err_resp.pop_front() : 2'd0);
      end
      r.push(first, first_err);
    end
    r.push(ds, err_resp);
    ok = 1'b0;
    if (mode == 1) begin
      for (int unsigned i = 0; i < PollReads && !ok; i++) begin
        env.rd_ok(r.ca("CH_INT_STATUS"), ist);
        ok = (ist & desc_empty) != 0;
        if (!ok) env.wait_pclk(8);
      end
      if (!ok) env.fail($sformatf("%s: no DESC_EMPTY after the doorbell", r.tag()));
      env.rd_ok(r.ca("CH_DESC_TAIL"), v);
      read_tick(tick_hi);
      take_bus();
      void'(r.advance(v, tick_lo, tick_hi, wp));
      if (ok && v != r.head)
        env.fail($sformatf(
                 "%s: DESC_EMPTY seen, but CH_DESC_TAIL reads %0d, HEAD is %0d", r.tag(), v, r.head
                 ));
    end else begin
      for (int unsigned i = 0; i < PollReads && !ok; i++) begin
        env.rd_ok(r.ca("CH_DESC_TAIL"), v);
        if (v != r.tail) begin
          read_tick(tick_hi);
          take_bus();
          void'(r.advance(v, tick_lo, tick_hi, wp));
        end
        ok = (r.tail == r.head);
        if (!ok) env.wait_pclk(8);
      end
      if (!ok)
        env.fail($sformatf(
                 "%s: CH_DESC_TAIL stayed at %0d, HEAD is %0d; entry %0d (%s, %s)",
                 r.tag(),
                 r.tail,
                 r.head,
                 r.tail,
                 (r.subs.size() > 0) ? r.subs[0].d.to_string() : "none",
                 "expected to complete at once"
                 ));
    end
    if (ok) check_after_batch(r);
  endtask

  // Status, interrupts and irq after a batch whose frames all ended with errors.
  task automatic check_after_batch(ring_t r);
    bit [31:0] ist;
    bit [31:0] exp_ist = (32'd1 << fv_regs_pkg::FV_CH_INT_STATUS_FRAME_ERR_LSB) |
        (32'd1 << fv_regs_pkg::FV_CH_INT_STATUS_DESC_EMPTY_LSB);
    bit [31:0] exp_sts = (32'd1 << fv_regs_pkg::FV_CH_STATUS_NEED_IDR_LSB) |
        (32'd1 << fv_regs_pkg::FV_CH_STATUS_DESC_EMPTY_LSB) |
        (32'(r.last_code) << fv_regs_pkg::FV_CH_STATUS_LAST_STATUS_LSB) |
        (32'(r.last_idx) << fv_regs_pkg::FV_CH_STATUS_LAST_DESC_LSB);
    bit [31:0] sum;
    env.check(r.ca("CH_STATUS"), exp_sts, '1,
              "after a batch of failing frames: idle, NEED_IDR, DESC_EMPTY, last frame");
    env.rd_ok(r.ca("CH_INT_STATUS"), ist);
    if (ist != exp_ist)
      env.fail($sformatf(
               "%s: CH_INT_STATUS %s after a batch of failing frames, expected %s %s",
               r.tag(),
               env.hex(
                 ist
               ),
               env.hex(
                 exp_ist
               ),
               "(FRAME_ERR and DESC_EMPTY)"
               ));
    env.rd_ok(env.ga("IRQ_SUMMARY"), sum);
    if (!sum[fv_regs_pkg::FV_IRQ_SUMMARY_PEND_LSB+r.ch] ||
        !sum[fv_regs_pkg::FV_IRQ_SUMMARY_RAW_LSB+r.ch])
      env.fail($sformatf("%s: IRQ_SUMMARY %s without its PEND and RAW bits", r.tag(), env.hex(sum)
               ));
    if (env.vif.irq !== 1'b1)
      env.fail($sformatf(
               "%s: irq %b with an enabled cause pending and CTRL.IRQ_EN", r.tag(), env.vif.irq));
    // Service: clear exactly what was read
    env.wr_ok(r.ca("CH_INT_STATUS"), ist, "service: clear the causes read");
    env.check(r.ca("CH_INT_STATUS"), 0, '1, "after the service write");
  endtask

  task automatic check_irq_low(string what);
    bit [31:0] sum;
    env.rd_ok(env.ga("IRQ_SUMMARY"), sum);
    if (sum != 0) env.fail($sformatf("IRQ_SUMMARY %s (%s), expected 0", env.hex(sum), what));
    env.check_irq(1'b0, what);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Parts of the test
  // ---------------------------------------------------------------------------------------------
  // (a) every invalid field class and the NEED_IDR cases on one ring, in random batches.
  task automatic part_bad(ring_t r);
    fv_venc_top_desc all       [$];
    int unsigned     batch = 0;
    for (int unsigned rep = 0; rep < 2; rep++) begin
      for (int unsigned k = 0; k < NumBadKinds; k++) begin
        fv_venc_top_desc d = make_bad(k);
        // SLICE_H whole frame is legal on a real-time channel: it would start a frame
        if (k == 7 && r.is_rt) continue;
        all.push_back(d);
      end
      for (int unsigned k = 0; k < NumIdrKinds; k++) all.push_back(make_need_idr(k));
    end
    all.shuffle();
    while (all.size() > 0) begin
      fv_venc_top_desc b                                [$];
      int unsigned     cnt = $urandom_range(r.n - 1, 1);
      for (int unsigned i = 0; i < cnt && all.size() > 0; i++) b.push_back(all.pop_front());
      foreach (b[i])
      if (b[i].expected_code(
          env.rm, r.is_rt, r.ch_slice_h, 1'b1, env.cfg.max_width, env.cfg.max_height
        ) < 0)
        env.fail({"test error: a valid descriptor in the failing set: ", b[i].to_string()});
      run_batch(r, b, batch % 3);
      batch++;
    end
    // The channel default SLICE_H = 2 (whole frame) with descriptor SLICE_H = 3
    begin
      bit              [31:0] stream;
      fv_venc_top_desc        d = base_desc();
      fv_venc_top_desc        b               [$];
      env.rd_ok(r.ca("CH_STREAM"), stream);
      stream[fv_regs_pkg::FV_CH_STREAM_SLICE_H_LSB+:2] = 2'(fv_venc_top_desc::SliceFrame);
      env.wr_ok(r.ca("CH_STREAM"), stream, "CH_STREAM.SLICE_H whole frame");
      r.ch_slice_h = fv_venc_top_desc::SliceFrame;
      d.slice_h    = 2'(fv_venc_top_desc::SliceDefault);
      d.what       = "SLICE_H 3 with CH_STREAM.SLICE_H whole frame";
      if (r.is_rt) d = make_bad(3);  // the default is legal on a real-time channel
      b.push_back(d);
      b.push_back(make_need_idr(0));
      run_batch(r, b, 0);
      stream[fv_regs_pkg::FV_CH_STREAM_SLICE_H_LSB+:2] = 2'(fv_venc_top_desc::SliceRow);
      env.wr_ok(r.ca("CH_STREAM"), stream, "CH_STREAM.SLICE_H one row");
      r.ch_slice_h = fv_venc_top_desc::SliceRow;
    end
    env.note($sformatf("%s: %0d failing descriptors completed", r.tag(), r.n_done));
  endtask

  task automatic check_err_capture(ring_t r, longint unsigned a, bit [1:0] resp, string what,
                                   bit wr = 1'b0);
    bit [31:0] info = env.rm.bit_of(
      "CH_ERR_INFO.VALID"
    ) | (32'(resp) << env.rm.lsb(
      "CH_ERR_INFO.RESP"
    )) | (32'(wr) << env.rm.lsb(
      "CH_ERR_INFO.WRITE"
    )) | (32'(ring_t::CliDesc) << env.rm.lsb(
      "CH_ERR_INFO.CLIENT"
    ));
    env.check(r.ca("CH_ERR_ADDR_LO"), a[31:0], '1, {what, ": CH_ERR_ADDR_LO"});
    env.check(r.ca("CH_ERR_ADDR_HI"), 32'(a[39:32]), '1, {what, ": CH_ERR_ADDR_HI"});
    env.check(r.ca("CH_ERR_INFO"), info, '1, {
              what, ": CH_ERR_INFO client DESC, RESP, direction, VALID"});
  endtask

  // (c) descriptor fetches answered with an error.
  task automatic part_fetch_error(ring_t r);
    fv_venc_top_desc       b       [$];
    bit              [1:0] e       [$];
    longint unsigned       a_first;
    longint unsigned       a_third;
    env.check(r.ca("CH_ERR_INFO"), 0, '1, "no bus error captured before the error part");
    // Two failing fetches (SLVERR, then DECERR), a bad descriptor, a NEED_IDR frame
    a_first = r.base + 128 * longint'(r.head);
    b.push_back(base_desc());
    b[0].what = "fetch answered with SLVERR";
    b.push_back(base_desc());
    b[1].what = "fetch answered with DECERR while VALID is 1";
    b.push_back(make_bad($urandom_range(NumBadKinds - 1, 8)));
    b.push_back(make_need_idr(0));
    e = '{fv_axi_pkg::FV_AXI_RESP_SLVERR, fv_axi_pkg::FV_AXI_RESP_DECERR, 2'd0, 2'd0};
    run_batch(r, b, 0, e);
    check_err_capture(r, a_first, fv_axi_pkg::FV_AXI_RESP_SLVERR,
                      "first error kept while VALID is 1");
    // VALID is W1C: writing 0 keeps the capture, writing 1 clears it
    env.wr_ok(r.ca("CH_ERR_INFO"), 32'h0, "CH_ERR_INFO write of 0");
    check_err_capture(r, a_first, fv_axi_pkg::FV_AXI_RESP_SLVERR, "after a write of 0");
    env.wr_ok(r.ca("CH_ERR_INFO"), 32'h8000_0000, "CH_ERR_INFO.VALID cleared");
    env.check(r.ca("CH_ERR_INFO"), 0, 32'h8000_0000, "VALID cleared by W1C");
    // A new error is captured again; the channel goes on with the next descriptor
    b.delete();
    a_third = r.base + 128 * longint'(r.head);
    b.push_back(base_desc());
    b[0].what = "fetch answered with DECERR after VALID was cleared";
    b.push_back(make_bad($urandom_range(7, 0)));
    if (r.is_rt && b[1].slice_h == 2'(fv_venc_top_desc::SliceFrame)) b[1] = make_bad(0);
    e = '{fv_axi_pkg::FV_AXI_RESP_DECERR, 2'd0};
    run_batch(r, b, 1, e);
    check_err_capture(r, a_third, fv_axi_pkg::FV_AXI_RESP_DECERR, "error after VALID cleared");
    env.wr_ok(r.ca("CH_ERR_INFO"), 32'h8000_0000, "CH_ERR_INFO.VALID cleared");
    // A status write answered with an error: its response is not inspected (TAIL advances, the
    // frame keeps its code), the error is captured with WRITE = 1 (doc/sched.rst, descriptor
    // fetch and status write-back; error capture)
    b.delete();
    a_third = r.base + 128 * longint'(r.head) + longint'(fv_venc_top_desc::OfsStatus);
    b.push_back(make_bad($urandom_range(NumBadKinds - 1, 8)));
    b[0].what = {b[0].what, ", status write answered with SLVERR"};
    b.push_back(make_need_idr(0));
    r.stat_err.push_back(fv_axi_pkg::FV_AXI_RESP_SLVERR);
    run_batch(r, b, 0);
    check_err_capture(r, a_third, fv_axi_pkg::FV_AXI_RESP_SLVERR, "status write error", 1'b1);
    env.wr_ok(r.ca("CH_ERR_INFO"), 32'h8000_0000, "CH_ERR_INFO.VALID cleared");
    env.check(r.ca("CH_ERR_INFO"), 0, env.rm.bit_of("CH_ERR_INFO.VALID"), "VALID cleared by W1C");
    env.check(r.ca("CH_CTRL"), 1, '1, "CH_CTRL.EN kept after bus errors of single frames");
  endtask

  // Bursts of the pipeline clients and ring matches, per ring.
  function void report_counts();
    foreach (rings[i])
    env.note($sformatf(
             "%s: %0d entries done (%0d OK, %0d aborted), %0d fetches and %s %0d; %s %0d, %0d",
             rings[i].tag(),
             rings[i].n_done,
             rings[i].n_ok,
             rings[i].n_aborted,
             rings[i].n_fetch,
             "status writes matched:",
             rings[i].n_stat,
             "NAL units and slice-table records checked:",
             rings[i].n_nal,
             rings[i].n_rec
             ));
    begin
      string l = "pipeline bursts per AXI ID 1 to 10:";
      for (int unsigned i = 1; i <= 10; i++) l = {l, $sformatf(" %0d", n_pipe[i])};
      env.note(l);
    end
  endfunction

  // Push valid descriptors on r (after reading CH_BS_WR_PTR, the start of their bytes) and wait
  // until the first is fetched; ok is 0 (and the test failed) when it is not.
  task automatic push_valid(ring_t r, fv_venc_top_desc b[$], output bit ok);
    int unsigned idx = r.head;
    foreach (b[i])
      if (b[i].expected_code(
          env.rm, r.is_rt, r.ch_slice_h, 1'b1, env.cfg.max_width, env.cfg.max_height
        ) >= 0)
        env.fail({"test error: an invalid descriptor in the valid set: ", b[i].to_string()});
    env.rd_ok(r.ca("CH_BS_WR_PTR"), r.bs_ptr);
    r.push(b);
    ok = 1'b0;
    for (int unsigned i = 0; i < PollReads && !ok; i++) begin
      env.wait_pclk(8);
      take_bus();
      ok = (r.subs.size() > 0 && r.subs[0].n_rd == 1);
    end
    if (!ok)
      env.fail($sformatf(
               "%s: entry %0d (a valid IDR frame) was not fetched after the doorbell", r.tag(), idx
               ));
  endtask

  // A valid IDR frame of 64x48 pixels (the largest of base_desc(), so that it is in flight for
  // several thousand cycles); one slice on a real-time channel (a frame slice waits for an
  // empty bitstream ring, doc/formats.rst, bitstream ring).
  function fv_venc_top_desc big_desc(ring_t r, string what);
    fv_venc_top_desc d = new(64, 48);
    d.what = what;
    if (r.is_rt) d.slice_h = 2'(fv_venc_top_desc::SliceFrame);
    return d;
  endfunction

  // Poll CH_DESC_TAIL of r until it reaches HEAD (or, with upto > 0, until upto more entries
  // have completed), checking every entry it passes.
  task automatic wait_tail(ring_t r, bit [31:0] tick_lo, string what, output bit ok,
                           input int unsigned upto = 0);
    bit          [31:0] v;
    bit          [31:0] tick_hi;
    bit          [31:0] wp;
    int unsigned        n0 = r.n_done;
    ok = (r.tail == r.head);
    for (int unsigned i = 0; i < FramePollReads && !ok; i++) begin
      env.rd_ok(r.ca("CH_DESC_TAIL"), v);
      if (v != r.tail) begin
        read_tick(tick_hi);
        env.rd_ok(r.ca("CH_BS_WR_PTR"), wp);
        take_bus();
        void'(r.advance(v, tick_lo, tick_hi, wp));
      end
      ok = (r.tail == r.head) || (upto > 0 && r.n_done >= n0 + upto);
      if (!ok) env.wait_pclk(8);
    end
    if (!ok)
      env.fail($sformatf(
               "%s: CH_DESC_TAIL stayed at %0d, HEAD is %0d (%s)", r.tag(), r.tail, r.head, what));
  endtask

  // Poll CH_STATUS of r back to back until BUSY reads 0, then read CH_DESC_TAIL: it must have
  // moved past the frame BUSY reported (doc/registers.rst, descriptor ring: BUSY falls with the
  // TAIL advance, never before). The bound checker fv_sch_chk checks the same at every cycle.
  task automatic busy_tail(ring_t r, string what);
    bit [31:0] v;
    bit [31:0] t;
    bit        low = 1'b0;
    for (int unsigned i = 0; i < 4 * FramePollReads && !low; i++) begin
      env.rd_ok(r.ca("CH_STATUS"), v);
      low = !v[fv_regs_pkg::FV_CH_STATUS_BUSY_LSB];
    end
    if (!low) begin
      env.fail($sformatf("%s: CH_STATUS.BUSY never fell (%s)", r.tag(), what));
      return;
    end
    env.rd_ok(r.ca("CH_DESC_TAIL"), t);
    if (t[15:0] == 16'(r.tail))
      env.fail($sformatf(
               "%s: CH_STATUS.BUSY read 0 with CH_DESC_TAIL still %0d (%s)", r.tag(), r.tail, what
               ));
  endtask

  // Poll until (CH_STATUS & mask) of r is exp; fails with what when it never is.
  task automatic wait_status(ring_t r, bit [31:0] mask, bit [31:0] exp, string what);
    bit [31:0] v;
    bit        ok;
    env.poll(r.ca("CH_STATUS"), mask, exp, FramePollReads, v, ok);
    if (!ok) env.fail($sformatf("%s: CH_STATUS %s: %s", r.tag(), env.hex(v), what));
  endtask

  // Software consumes every published byte of r's bitstream ring (doc/registers.rst, bitstream
  // ring consumption).
  task automatic consume(ring_t r);
    bit [31:0] wp;
    env.rd_ok(r.ca("CH_BS_WR_PTR"), wp);
    env.wr_ok(r.ca("CH_BS_RD_PTR"), wp, "bitstream consumed");
  endtask

  // After the valid frames of r completed OK: causes, status, bitstream pointer and, with
  // want_idle, the idle block; with do_consume the published bytes are consumed (else the ring
  // keeps them).
  task automatic check_after_coded(ring_t r, int unsigned n_src_before, bit do_consume = 1'b1,
                                   bit want_idle = 1'b1);
    bit [31:0] ist;
    bit [31:0] v;
    bit ok;
    bit [31:0] need = env.rm.bit_of(
      "CH_INT_STATUS.FRAME_DONE"
    ) | env.rm.bit_of(
      "CH_INT_STATUS.SLICE_DONE"
    ) | env.rm.bit_of(
      "CH_INT_STATUS.DESC_EMPTY"
    );
    bit [31:0] bad = env.rm.bit_of(
      "CH_INT_STATUS.FRAME_ERR"
    ) | env.rm.bit_of(
      "CH_INT_STATUS.ABORT_DONE"
    );
    bit [31:0] exp_sts = (32'd1 << fv_regs_pkg::FV_CH_STATUS_DESC_EMPTY_LSB) |
        (32'(env.rm.enum_value(
      "FSTAT", "OK"
    )) << fv_regs_pkg::FV_CH_STATUS_LAST_STATUS_LSB) |
      (32'(r.last_idx) << fv_regs_pkg::FV_CH_STATUS_LAST_DESC_LSB);
    env.rd_ok(r.ca("CH_INT_STATUS"), ist);
    if ((ist & need) != need || (ist & bad) != 0)
      env.fail($sformatf(
               "%s: CH_INT_STATUS %s after coded frames, expected FRAME_DONE, SLICE_DONE and %s",
               r.tag(),
               env.hex(
                 ist
               ),
               "DESC_EMPTY without FRAME_ERR and ABORT_DONE"
               ));
    env.check(
      r.ca("CH_STATUS"), exp_sts, '1,
      "after coded frames: not BUSY, no NEED_IDR, no RING_STALL, DESC_EMPTY, last frame OK");
    env.check(r.ca("CH_BS_WR_PTR"), r.bs_ptr, '1, "CH_BS_WR_PTR at RING_END of the last frame");
    if (want_idle) begin
      env.poll(env.ga("GSTATUS"), 32'h1, 32'h1, PollReads, v, ok);
      if (!ok)
        env.fail($sformatf("GSTATUS %s: IDLE not back to 1 after the coded frames", env.hex(v)));
    end
    if (n_pipe[ring_t::CliSrc] <= n_src_before)
      env.fail($sformatf("%s: frames coded OK without a source burst (client SRC)", r.tag()));
    if (r.n_ok == 0) env.fail($sformatf("%s: no frame completed with FSTAT OK", r.tag()));
    // Software consumes the published bytes and services the causes
    if (do_consume) env.wr_ok(r.ca("CH_BS_RD_PTR"), r.bs_ptr, "bitstream consumed");
    env.wr_ok(r.ca("CH_INT_STATUS"), ist, "service: clear the causes read");
  endtask

  // (b) valid descriptors are fetched, start frames and complete. With do_consume = 0 the
  // ring keeps the frames' bytes (part (d) needs a ring that is not empty).
  task automatic part_valid(ring_t r, bit do_consume = 1'b1);
    fv_venc_top_desc        b                                      [$];
    bit                     ok;
    bit              [31:0] v;
    bit              [31:0] tick_lo;
    int unsigned            src0 = n_pipe[ring_t::CliSrc];
    int unsigned            ok0 = r.n_ok;
    bit              [31:0] busy = env.rm.bit_of("CH_STATUS.BUSY");
    b.push_back(big_desc(r, "first valid IDR frame, in flight during the lock checks"));
    b.push_back(base_desc());
    b[1].what = "second valid IDR frame";
    read_tick(tick_lo);
    push_valid(r, b, ok);
    env.rd_ok(r.ca("CH_STATUS"), v);
    if (!v[fv_regs_pkg::FV_CH_STATUS_BUSY_LSB])
      env.fail($sformatf(
               "%s: CH_STATUS %s without BUSY after a valid frame was fetched", r.tag(), env.hex(v)
               ));
    if (v[fv_regs_pkg::FV_CH_STATUS_DESC_EMPTY_LSB])
      env.fail($sformatf(
               "%s: CH_STATUS %s with DESC_EMPTY while TAIL differs from HEAD", r.tag(), env.hex(v)
               ));
    env.check(env.ga("GSTATUS"), 0, 32'h1, "GSTATUS.IDLE low while a frame is started");
    // Clearing CH_CTRL.EN lets the frame in flight go on: BUSY stays, and the lock rule
    // refuses setup writes while BUSY is 1 (doc/registers.rst, PSLVERR rule 3)
    env.wr_ok(r.ca("CH_CTRL"), 0, "CH_CTRL.EN cleared with a frame in flight");
    env.wait_core(200);
    env.check(r.ca("CH_STATUS"), busy, busy, "BUSY kept after CH_CTRL.EN is cleared");
    env.wr_err(r.ca("CH_DESC_SIZE"), r.n + 1, "lock register while CH_STATUS.BUSY is 1");
    env.wr_err(r.ca("CH_CLASS"), 32'(!r.is_rt), "lock register while CH_STATUS.BUSY is 1");
    env.wr_err(r.ca("CH_BS_SIZE"), 32'h200, "lock register while CH_STATUS.BUSY is 1");
    env.check(r.ca("CH_DESC_SIZE"), r.n, '1, "ring size kept after the refused write");
    env.check(r.ca("CH_CLASS"), 32'(r.is_rt), '1, "class kept after the refused write");
    env.wr_ok(r.ca("CH_QOS"), 32'(r.qos), "a register without lock while BUSY is 1");
    env.wr_err(r.ca("CH_CTRL"), 1, "CH_CTRL.EN, full rule (PSTRB 0011)", 4'h3);
    // Setting EN would reset the context of the frame in flight: refused while BUSY is 1
    // (doc/registers.rst, PSLVERR rule 8), EN stays 0
    env.wr_err(r.ca("CH_CTRL"), 1, "CH_CTRL.EN set while CH_STATUS.BUSY is 1");
    env.check(r.ca("CH_CTRL"), 0, 32'h1, "CH_CTRL.EN still 0 after the refused write");
    // The lock checks above are only conclusive while the frame is still in flight
    env.check(r.ca("CH_STATUS"), busy, busy, "BUSY still 1 after the lock checks");
    // The frame in flight completes with CH_CTRL.EN 0; the next entry is not fetched while the
    // channel is disabled (doc/sched.rst, descriptor fetch). CH_CTRL.EN is set again only after
    // that: its rising edge resets the channel's context (doc/sched.rst, register copies)
    busy_tail(r, "first valid frame, CH_CTRL.EN 0");
    wait_tail(r, tick_lo, "first valid frame, CH_CTRL.EN 0", ok, 1);
    env.wait_core(1000);
    take_bus();
    if (r.subs.size() > 0 && r.subs[0].n_rd != 0)
      env.fail($sformatf("%s: entry %0d fetched while CH_CTRL.EN is 0", r.tag(), r.subs[0].idx));
    env.wr_ok(r.ca("CH_CTRL"), 1, "CH_CTRL.EN set again: the second frame may start");
    wait_tail(r, tick_lo, "two valid IDR frames", ok);
    if (ok) begin
      if (r.n_ok != ok0 + 2)
        env.fail($sformatf("%s: %0d of 2 valid frames completed OK", r.tag(), r.n_ok - ok0));
      check_after_coded(r, src0, do_consume);
    end
  endtask

  // (d) rs is a real-time channel whose bitstream ring holds bytes not yet consumed.
  // 1. A frame slice of rs waits for an empty ring (doc/formats.rst, bitstream ring; doc/ec.rst,
  //    admission): CH_STATUS.RING_STALL and the RING_STALL cause are raised and the frame stays
  //    in flight. Meanwhile failing descriptors of r complete (the start engine's pre-checks,
  //    doc/sched.rst, frame start), and a valid frame of r is coded and completes: a full ring
  //    holds only its own channel's packing. Software then consumes rs's ring and its frame
  //    completes.
  // 2. Ordering: a frame of rs, then (once it is started) a frame of r: r's frame completes after
  //    rs's, its status write after rs's (runs are coded one at a time, the pipeline and the
  //    packer keep their order, status writes leave in completion order: doc/sched.rst, MB
  //    sequencer, retirement, frame ordering; doc/ec.rst, slice sequence). rs's ring keeps the
  //    bytes of that frame for part (e).
  task automatic part_precheck(ring_t r, ring_t rs);
    fv_venc_top_desc        b                                                     [$];
    fv_venc_top_desc        bs                                                    [$];
    bit                     ok;
    bit                     ok_s;
    bit                     ok_r;
    bit              [31:0] v;
    bit              [31:0] tick_lo;
    bit              [31:0] tick_hi;
    bit              [31:0] wp;
    int unsigned            src0 = n_pipe[ring_t::CliSrc];
    bit              [31:0] busy = env.rm.bit_of("CH_STATUS.BUSY");
    bit              [31:0] stall = env.rm.bit_of("CH_STATUS.RING_STALL");
    bit              [31:0] stall_int = env.rm.bit_of("CH_INT_STATUS.RING_STALL");
    if (!rs.is_rt) env.fail("test error: part (d) needs a real-time channel for the frame slice");
    // 1. The frame of rs held by its ring
    read_tick(tick_lo);
    bs.push_back(big_desc(rs, "valid IDR frame slice waiting for an empty ring"));
    push_valid(rs, bs, ok);
    wait_status(rs, stall, stall, "no RING_STALL for a frame slice while the ring holds bytes");
    env.check(rs.ca("CH_INT_STATUS"), stall_int, stall_int, "RING_STALL cause of the held frame");
    for (int unsigned i = 0; i < r.n - 1; i++) begin
      fv_venc_top_desc d = make_bad($urandom_range(NumBadKinds - 1));
      if (r.is_rt && d.slice_h == 2'(fv_venc_top_desc::SliceFrame)) d = make_bad(0);
      b.push_back(d);
    end
    run_batch(r, b, $urandom_range(2));
    env.check(rs.ca("CH_DESC_TAIL"), rs.tail, '1,
              "held frame still in flight after the pre-checks");
    env.check(rs.ca("CH_STATUS"), busy, busy, "held frame still BUSY after the pre-checks");
    b.delete();
    b.push_back(base_desc());
    b[0].what = "valid IDR frame while the frame of another channel waits for ring space";
    read_tick(tick_hi);
    push_valid(r, b, ok);
    wait_tail(r, tick_hi, "valid frame beside a frame waiting for ring space", ok);
    if (ok) check_after_coded(r, src0, 1'b1, 1'b0);
    env.check(rs.ca("CH_DESC_TAIL"), rs.tail, '1,
              "held frame still in flight after the other frame");
    env.check(rs.ca("CH_STATUS"), busy | stall, busy | stall,
              "held frame still BUSY and RING_STALL after the other channel's frame");
    consume(rs);
    wait_tail(rs, tick_lo, "held frame after its ring was consumed", ok);
    if (ok) check_after_coded(rs, src0);
    // 2. Ordering of a frame of rs and a frame of r started after it
    read_tick(tick_lo);
    bs.delete();
    bs.push_back(big_desc(rs, "valid IDR frame started before the other channel's frame"));
    push_valid(rs, bs, ok);
    wait_status(rs, busy, busy, "no BUSY after a valid frame was fetched");
    b.delete();
    b.push_back(base_desc());
    b[0].what = "valid IDR frame behind the started frame of another channel";
    push_valid(r, b, ok);
    ok_s = 1'b0;
    ok_r = 1'b0;
    for (int unsigned i = 0; i < FramePollReads && !(ok_s && ok_r); i++) begin
      foreach (rings[j]) begin
        ring_t q = rings[j];
        if (q != r && q != rs) continue;
        if (q.tail == q.head) continue;
        env.rd_ok(q.ca("CH_DESC_TAIL"), v);
        if (v != q.tail) begin
          read_tick(tick_hi);
          env.rd_ok(q.ca("CH_BS_WR_PTR"), wp);
          take_bus();
          void'(q.advance(v, tick_lo, tick_hi, wp));
        end
      end
      ok_s = (rs.tail == rs.head);
      ok_r = (r.tail == r.head);
      if (!(ok_s && ok_r)) env.wait_pclk(8);
    end
    if (!ok_s) env.fail($sformatf("%s: the started frame did not complete", rs.tag()));
    if (!ok_r) env.fail($sformatf("%s: the valid frame did not complete", r.tag()));
    if (ok_s && ok_r) begin
      if (r.last_st_cycle <= rs.last_st_cycle)
        env.fail($sformatf(
                 "%s: status write of the later frame answered in AXI cycle %0d, %s %0d (%s)",
                 r.tag(),
                 r.last_st_cycle,
                 "not after the earlier frame's status write in cycle",
                 rs.last_st_cycle,
                 rs.tag()
                 ));
      if (int'(r.last_t_end - rs.last_t_end) < 0)
        env.fail($sformatf(
                 "%s: T_END %0d before T_END %0d of the frame of %s started before it",
                 r.tag(),
                 r.last_t_end,
                 rs.last_t_end,
                 rs.tag()
                 ));
      check_after_coded(rs, src0, 1'b0);
      check_after_coded(r, src0);
    end
  endtask

  // CH_ABORT of ring r whose valid frame is started (doc/registers.rst, abort sequence). With
  // held, the frame is a frame slice waiting for an empty ring (r real-time, its ring not
  // empty), so it is certainly in flight: it must end ABORTED with nothing published. Else the
  // abort comes 0 to 400 core cycles after the fetch, and the frame may also have ended OK
  // first. Then: ABORT_DONE, CH_ABORT reads 0, CH_CTRL.EN 0, TAIL already past the entry, FSTAT
  // ABORTED without FRAME_ERR (or OK with FRAME_DONE), NEED_IDR set after ABORTED, not BUSY.
  task automatic abort_started(ring_t r, bit held = 1'b0);
    fv_venc_top_desc        b                                                [$];
    bit              [31:0] v;
    bit                     ok;
    bit              [31:0] tick_lo;
    bit              [31:0] tick_hi;
    bit              [31:0] wp;
    bit              [31:0] ist;
    bit              [31:0] exp_ist;
    bit              [31:0] busy = env.rm.bit_of("CH_STATUS.BUSY");
    bit              [31:0] need_idr = env.rm.bit_of("CH_STATUS.NEED_IDR");
    bit              [31:0] done = env.rm.bit_of("CH_INT_STATUS.ABORT_DONE");
    bit              [31:0] stall = env.rm.bit_of("CH_STATUS.RING_STALL");
    int unsigned            n0 = r.n_ok + r.n_aborted;
    bit                     aborted;
    env.rd_ok(r.ca("CH_INT_STATUS"), v);
    env.wr_ok(r.ca("CH_INT_STATUS"), v, "clear the causes before the abort");
    read_tick(tick_lo);
    b.push_back(big_desc(
                r,
                held ? "valid IDR frame aborted while it waits for ring space" :
                         "valid IDR frame aborted while in flight"
                ));
    push_valid(r, b, ok);
    if (held) wait_status(r, stall, stall, "no RING_STALL for a frame slice on a ring not empty");
    else env.wait_core($urandom_range(400));
    if (r.subs.size() > 0) r.subs[0].aborted = 1'b1;
    env.wr_ok(r.ca("CH_ABORT"), 1, "CH_ABORT of the channel with the started frame");
    env.poll(r.ca("CH_INT_STATUS"), done, done, FramePollReads, v, ok);
    if (!ok) begin
      bit [31:0] sts;
      bit [31:0] tl;
      bit [31:0] ab;
      env.rd_ok(r.ca("CH_STATUS"), sts);
      env.rd_ok(r.ca("CH_DESC_TAIL"), tl);
      env.rd_ok(r.ca("CH_ABORT"), ab);
      env.fail($sformatf(
               "%s: CH_INT_STATUS %s: no ABORT_DONE after CH_ABORT of a started frame %s",
               r.tag(),
               env.hex(
                 v
               ),
               $sformatf(
                 "(CH_STATUS %s, CH_DESC_TAIL %0d, CH_ABORT %0d); its drain checks are skipped",
                 env.hex(
                   sts
                 ),
                 tl,
                 ab
               )
               ));
      return;
    end
    env.check(r.ca("CH_ABORT"), 0, '1, "ABORT reads 0 after ABORT_DONE");
    env.check(r.ca("CH_CTRL"), 0, '1, "CH_CTRL.EN cleared by CH_ABORT");
    // At ABORT_DONE the aborted frame's status is written and TAIL has passed it
    env.rd_ok(r.ca("CH_DESC_TAIL"), v);
    read_tick(tick_hi);
    env.rd_ok(r.ca("CH_BS_WR_PTR"), wp);
    take_bus();
    void'(r.advance(v, tick_lo, tick_hi, wp));
    if (r.tail != r.head)
      env.fail($sformatf(
               "%s: ABORT_DONE raised with CH_DESC_TAIL %0d, HEAD %0d", r.tag(), r.tail, r.head));
    if (r.n_ok + r.n_aborted != n0 + 1)
      env.fail($sformatf("%s: aborted frame passed without a coded-frame status", r.tag()));
    aborted = (r.last_code == env.rm.enum_value("FSTAT", "ABORTED"));
    if (held && !aborted)
      env.fail($sformatf(
               "%s: frame aborted while it waited for ring space ended with FSTAT %0d",
               r.tag(),
               r.last_code
               ));
    env.check(r.ca("CH_STATUS"), aborted ? need_idr : 0, aborted ? (busy | need_idr) : busy,
              "aborted frame drained: not BUSY; NEED_IDR after FSTAT ABORTED");
    // Causes: ABORT_DONE and DESC_EMPTY; FRAME_DONE only for a frame that ended OK, never
    // FRAME_ERR; SLICE_DONE and RING_STALL not compared
    exp_ist = done | env.rm.bit_of("CH_INT_STATUS.DESC_EMPTY") |
      (aborted ? 32'd0 : env.rm.bit_of("CH_INT_STATUS.FRAME_DONE"));
    env.rd_ok(r.ca("CH_INT_STATUS"), ist);
    if ((ist & ~(env.rm.bit_of(
        "CH_INT_STATUS.SLICE_DONE"
      ) | env.rm.bit_of(
        "CH_INT_STATUS.RING_STALL"
      ))) != exp_ist || (held && (ist & env.rm.bit_of(
        "CH_INT_STATUS.SLICE_DONE"
      )) != 0))
      env.fail($sformatf(
               "%s: CH_INT_STATUS %s after the abort (FSTAT %0d), expected %s (held %0d: %s)",
               r.tag(),
               env.hex(
                 ist
               ),
               r.last_code,
               env.hex(
                 exp_ist
               ),
               held,
               "RING_STALL not compared, SLICE_DONE only when not held"
               ));
    env.note($sformatf("%s: aborted frame ended with FSTAT %0d", r.tag(), r.last_code));
    env.wr_ok(r.ca("CH_INT_STATUS"), ist, "clear the causes of the aborted frame");
    if (!held) consume(r);
  endtask

  // (e) CH_ABORT of channel rs, real-time with bytes left in its ring: first of a frame slice
  // waiting for ring space (certainly in flight), then, after the ring is consumed and the
  // channel enabled again, of a frame being coded; both drain and complete. CH_ABORT of channel
  // r, which has no started frame: ABORT_DONE at once, nothing written (doc/sched.rst, abort;
  // doc/registers.rst, abort sequence).
  task automatic part_abort(ring_t rs, ring_t r);
    bit          [31:0] v;
    bit                 ok;
    bit          [31:0] busy = env.rm.bit_of("CH_STATUS.BUSY");
    bit          [31:0] done = env.rm.bit_of("CH_INT_STATUS.ABORT_DONE");
    int unsigned        n_stat0 = r.n_stat;
    abort_started(rs, 1'b1);
    consume(rs);
    env.wr_ok(rs.ca("CH_CTRL"), 1, "CH_CTRL.EN set again after the abort");
    abort_started(rs, 1'b0);
    env.wr_ok(r.ca("CH_ABORT"), 1, "CH_ABORT of a channel without a started frame");
    env.poll(r.ca("CH_INT_STATUS"), '1, done, PollReads, v, ok);
    if (!ok)
      env.fail($sformatf(
               "%s: CH_INT_STATUS %s, expected ABORT_DONE alone after CH_ABORT %s",
               r.tag(),
               env.hex(
                 v
               ),
               "without a started frame"
               ));
    env.check(r.ca("CH_ABORT"), 0, '1, "ABORT reads 0 after ABORT_DONE");
    env.check(r.ca("CH_CTRL"), 0, '1, "CH_CTRL.EN cleared by CH_ABORT");
    env.check(r.ca("CH_DESC_TAIL"), r.tail, '1, "no entry pending: TAIL stays");
    env.check(r.ca("CH_STATUS"), 0, busy, "channel without a started frame: not BUSY");
    take_bus();
    if (r.n_stat != n_stat0)
      env.fail($sformatf("%s: status written after CH_ABORT without a started frame", r.tag()));
    env.wr_ok(r.ca("CH_INT_STATUS"), done, "clear ABORT_DONE");
    env.check(rs.ca("CH_INT_STATUS"), 0, '1, "no cause left on the other channel");
    env.poll(env.ga("GSTATUS"), 32'h1, 32'h1, PollReads, v, ok);
    if (!ok) env.fail($sformatf("GSTATUS %s: IDLE not back to 1 after the aborts", env.hex(v)));
  endtask

  virtual task automatic run();
    ring_t       r0;
    ring_t       r1;
    int unsigned n0 = $urandom_range(7, 5);
    int unsigned n1 = $urandom_range(6, 3);
    $display("%s: starting (%s, %0d channels)", name, env.cfg.name, env.cfg.num_ch);
    fork
      env.watchdog(WatchdogCycles);
    join_none
    env.assert_resets();
    env.start();
    env.release_resets();
    // Rings: 40-bit bases above 4 GB, 128-byte aligned, one region per channel. Channels 0
    // (best-effort) and 1 (real-time) carry every part; the others, alternately best-effort and
    // real-time, run part (a) at the same time.
    r0 = new(env, 0, 64'h02_4000_0000 + 64'h80 * $urandom_range(255), n0, 1'b0);
    r1 = new(env, 1, 64'h02_8000_0000 + 64'h80 * $urandom_range(255), n1, 1'b1);
    rings.push_back(r0);
    rings.push_back(r1);
    for (int unsigned c = 2; c < env.cfg.num_ch; c++) begin
      ring_t rc = new(
        env,
        c,
        64'h02_C000_0000 + 64'h0010_0000 * c + 64'h80 * $urandom_range(
          255
        ),
        $urandom_range(
          6, 3
        ),
        1'(c % 2)
      );
      rings.push_back(rc);
    end
    // Wider latency spread and more backpressure than the model's default
    env.mem_cfg.rd_lat_max  = 64;
    env.mem_cfg.wr_lat_max  = 64;
    env.mem_cfg.arready_pct = 60;
    env.mem_cfg.awready_pct = 60;
    env.mem_cfg.wready_pct  = 60;
    env.wr_ok(env.ga("TIMER_PRESCALE"), TimerDiv, "timer prescaler");
    env.wr_ok(env.ga("CTRL"), env.rm.get("CTRL").rst | 32'h3, "CTRL.EN and IRQ_EN");
    foreach (rings[i]) rings[i].setup();
    check_irq_low("after setup");
    $display("%t %s: (a) invalid descriptors on all %0d channels", $time, name, rings.size());
    $fflush();
    n_busy = rings.size();
    foreach (rings[i]) begin
      automatic ring_t rr = rings[i];
      fork
        begin
          part_bad(rr);
          n_busy--;
        end
      join_none
    end
    wait (n_busy == 0);
    check_irq_low("after the invalid descriptors");
    env.check(env.ga("GSTATUS"), 1, 32'h1, "GSTATUS.IDLE after the invalid descriptors");
    $display("%t %s: (c) descriptor fetch errors on channel 0", $time, name);
    $fflush();
    part_fetch_error(r0);
    check_irq_low("after the fetch errors");
    env.check(env.ga("GSTATUS"), 1, 32'h1, "GSTATUS.IDLE after the fetch errors");
    $display("%t %s: (b) valid descriptors on channel 1", $time, name);
    $fflush();
    part_valid(r1, 1'b0);
    $display("%t %s: (d) pre-checks on channel 0 while a frame of channel 1 waits, order", $time,
             name);
    $fflush();
    part_precheck(r0, r1);
    $display("%t %s: (e) CH_ABORT with and without a started frame", $time, name);
    $fflush();
    part_abort(r1, r0);
    report_counts();
    if (env.mem.monitor.n_wr_err < 1)
      env.fail(
        $sformatf(
        "%0d write bursts with an error response, the test injects 1", env.mem.monitor.n_wr_err));
    if (env.mem.monitor.n_rd_err < 3)
      env.fail(
        $sformatf(
        "%0d read bursts with an error response, the test injects 3", env.mem.monitor.n_rd_err));
    if (env.mem.store.uninit_reads != 0)
      env.note($sformatf("%0d reads of memory never written", env.mem.store.uninit_reads));
    env.finish();
  endtask

endclass
