// fv_venc_top_desc_test: descriptor ring test of fv_venc through its pins, for either
// configuration (doc/formats.rst: frame descriptor ring, descriptor checks, status area;
// doc/registers.rst: doorbell, interrupts, error capture; doc/sched.rst: descriptor fetch,
// frame start, operation without the pipeline units). Expected values come from those pages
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
// (b) Channel 1: a valid IDR descriptor is fetched (one 128-byte read of client DESC at the
//     entry's address), the channel reports BUSY and GSTATUS.IDLE falls; the frame never
//     completes (no status write, TAIL stays, no cause) and the next entry is not fetched (one
//     descriptor slot per channel); setup registers are locked while BUSY.
// (d) Channel 0 while the frame of channel 1 waits: failing descriptors complete (pre-checks),
//     a valid descriptor is fetched and waits (doc/sched.rst, operation without the pipeline
//     units: exactly what this revision does with valid descriptors).
// (e) CH_ABORT of channel 1 (started frame): EN cleared, ABORT stays 1, no ABORT_DONE, no
//     completion; CH_ABORT of channel 0 (no started frame): ABORT_DONE, descriptor dropped.
// Every ring burst is checked (client, size, QoS, once per submission) and no burst may fall
// outside the rings; the AXI memory model runs with random latency, reordering and
// backpressure. A cycle watchdog ends the test.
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
  // Match the monitor's completed bursts from the cursors on against the rings. Bursts outside
  // every ring are errors, also while a frame is started: in this revision only client desc is
  // connected (doc/sched.rst, operation without the pipeline units).
  function void take_bus();
    while (rd_cur < env.mem.monitor.rd_done.size()) begin
      fv_axi_pkg::fv_axi_txn t = env.mem.monitor.rd_done[rd_cur];
      bit                    mine = 1'b0;
      rd_cur++;
      foreach (rings[i]) if (!mine) mine = rings[i].take_burst(t);
      if (!mine) other.push_back(t);
    end
    while (wr_cur < env.mem.monitor.wr_done.size()) begin
      fv_axi_pkg::fv_axi_txn t = env.mem.monitor.wr_done[wr_cur];
      bit                    mine = 1'b0;
      wr_cur++;
      foreach (rings[i]) if (!mine) mine = rings[i].take_burst(t);
      if (!mine) other.push_back(t);
    end
    while (other.size() > 0) begin
      fv_axi_pkg::fv_axi_txn t = other.pop_front();
      env.fail({"AXI burst outside the descriptor rings: ", t.to_string()});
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

  // (b) valid descriptors are fetched and start a frame.
  task automatic part_valid(ring_t r);
    fv_venc_top_desc        b              [$];
    bit                     ok;
    bit              [31:0] v;
    int unsigned            tail0 = r.tail;
    b.push_back(base_desc());
    b[0].what = "valid IDR frame";
    if (r.is_rt) begin
      b[0].slice_h = 2'(fv_venc_top_desc::SliceFrame);
      b[0].what    = "valid IDR frame, one slice (real-time channel)";
    end
    b.push_back(base_desc());
    b[1].what = "second valid IDR frame";
    foreach (b[i])
      if (b[i].expected_code(
          env.rm, r.is_rt, r.ch_slice_h, 1'b1, env.cfg.max_width, env.cfg.max_height
        ) >= 0)
        env.fail({"test error: an invalid descriptor in the valid set: ", b[i].to_string()});
    r.push(b);
    ok = 1'b0;
    for (int unsigned i = 0; i < PollReads && !ok; i++) begin
      env.wait_pclk(8);
      take_bus();
      ok = (r.subs[0].n_rd == 1);
    end
    if (!ok)
      env.fail(
        $sformatf(
        "%s: entry %0d (a valid IDR frame) was not fetched after the doorbell", r.tag(), tail0));
    env.wait_core(4000);
    take_bus();
    if (r.subs[0].n_wr != 0)
      env.fail($sformatf(
               "%s: status of the valid frame of entry %0d written although the %s",
               r.tag(),
               tail0,
               "pipeline cannot have coded it"
               ));
    env.check(r.ca("CH_DESC_TAIL"), tail0, '1, "TAIL stays at a frame that has not finished");
    // One descriptor slot per channel (doc/sched.rst, descriptor fetch): the next entry is not
    // fetched while the started frame holds the slot
    if (r.subs[1].n_rd != 0)
      env.fail($sformatf(
               "%s: entry %0d fetched while the frame of entry %0d holds the slot",
               r.tag(),
               r.subs[1].idx,
               tail0
               ));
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
    env.check(r.ca("CH_INT_STATUS"), 0, '1, "no cause raised for a frame that has not finished");
    // Clearing CH_CTRL.EN lets the frame in flight go on: BUSY stays, and the lock rule
    // refuses setup writes while BUSY is 1 (doc/registers.rst, PSLVERR rule 3)
    env.wr_ok(r.ca("CH_CTRL"), 0, "CH_CTRL.EN cleared with a frame in flight");
    env.wait_core(200);
    env.check(r.ca("CH_STATUS"), 1, 32'h1, "BUSY kept after CH_CTRL.EN is cleared");
    env.wr_err(r.ca("CH_DESC_SIZE"), r.n + 1, "lock register while CH_STATUS.BUSY is 1");
    env.wr_err(r.ca("CH_CLASS"), 32'(!r.is_rt), "lock register while CH_STATUS.BUSY is 1");
    env.wr_err(r.ca("CH_BS_SIZE"), 32'h200, "lock register while CH_STATUS.BUSY is 1");
    env.check(r.ca("CH_DESC_SIZE"), r.n, '1, "ring size kept after the refused write");
    env.check(r.ca("CH_CLASS"), 32'(r.is_rt), '1, "class kept after the refused write");
    env.wr_ok(r.ca("CH_QOS"), 32'(r.qos), "a register without lock while BUSY is 1");
    env.wr_err(r.ca("CH_CTRL"), 1, "CH_CTRL.EN, full rule (PSTRB 0011)", 4'h3);
    env.note({
             r.tag(),
             ": the frame started; its completion (status OK, FRAME_DONE, slices, ",
             "BYTE_COUNT, CH_BS_WR_PTR) needs the pipeline units and is not checked"
             });
  endtask

  // (d) While the frame of channel rs waits, failing descriptors of channel r complete (the
  // start engine's pre-checks) and a valid descriptor of r is fetched and waits behind it: no
  // status write, TAIL stays, BUSY 0 (doc/sched.rst, frame start; operation without the pipeline
  // units).
  task automatic part_precheck(ring_t r, ring_t rs);
    fv_venc_top_desc        b                                             [$];
    bit                     ok;
    int unsigned            idx;
    bit              [31:0] busy = env.rm.bit_of("CH_STATUS.BUSY");
    bit              [31:0] empty = env.rm.bit_of("CH_STATUS.DESC_EMPTY");
    for (int unsigned i = 0; i < r.n - 1; i++) begin
      fv_venc_top_desc d = make_bad($urandom_range(NumBadKinds - 1));
      if (r.is_rt && d.slice_h == 2'(fv_venc_top_desc::SliceFrame)) d = make_bad(0);
      b.push_back(d);
    end
    run_batch(r, b, $urandom_range(2));
    env.check(rs.ca("CH_DESC_TAIL"), rs.tail, '1, "started frame waits during the pre-checks");
    env.check(rs.ca("CH_STATUS"), busy, busy, "started frame still BUSY during the pre-checks");
    b.delete();
    b.push_back(base_desc());
    b[0].what = "valid IDR frame behind the started frame of another channel";
    idx       = r.head;
    r.push(b);
    ok = 1'b0;
    for (int unsigned i = 0; i < PollReads && !ok; i++) begin
      env.wait_pclk(8);
      take_bus();
      ok = (r.subs[0].n_rd == 1);
    end
    if (!ok)
      env.fail($sformatf(
               "%s: entry %0d (a valid IDR frame) was not fetched after the doorbell", r.tag(), idx
               ));
    env.wait_core(4000);
    take_bus();
    if (r.subs[0].n_wr != 0)
      env.fail($sformatf(
               "%s: status of entry %0d written while it waits behind %s", r.tag(), idx, rs.tag()));
    env.check(r.ca("CH_DESC_TAIL"), idx, '1, "valid descriptor waiting: TAIL stays");
    env.check(r.ca("CH_STATUS"), 0, busy | empty,
              "valid descriptor waiting behind another channel: not BUSY, not DESC_EMPTY");
    env.check(r.ca("CH_INT_STATUS"), 0, '1, "no cause for a descriptor that waits");
  endtask

  // (e) CH_ABORT of channel rs, whose frame is started: its cause is ABORTED, but the drain needs
  // the pipeline, so the frame does not complete and ABORT_DONE is not raised. CH_ABORT of
  // channel r, which has no started frame: ABORT_DONE at once, and its fetched descriptor is
  // dropped (no status write, TAIL stays) (doc/sched.rst, operation without the pipeline units
  // and abort; doc/registers.rst, abort sequence).
  task automatic part_abort(ring_t rs, ring_t r);
    bit [31:0] v;
    bit        ok;
    bit [31:0] busy = env.rm.bit_of("CH_STATUS.BUSY");
    bit [31:0] done = env.rm.bit_of("CH_INT_STATUS.ABORT_DONE");
    env.wr_ok(rs.ca("CH_ABORT"), 1, "CH_ABORT of the channel with the started frame");
    env.wait_core(4000);
    take_bus();
    env.check(rs.ca("CH_ABORT"), 1, '1, "ABORT reads 1 while the aborted frame cannot drain");
    env.check(rs.ca("CH_INT_STATUS"), 0, '1, "no ABORT_DONE while the aborted frame is started");
    env.check(rs.ca("CH_DESC_TAIL"), rs.tail, '1, "aborted frame not completed: TAIL stays");
    env.check(rs.ca("CH_STATUS"), busy, busy, "aborted frame still BUSY");
    env.check(rs.ca("CH_CTRL"), 0, '1, "CH_CTRL.EN cleared by CH_ABORT");
    if (rs.subs.size() > 0 && rs.subs[0].n_wr != 0)
      env.fail($sformatf(
               "%s: status of the aborted frame written although it cannot drain", rs.tag()));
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
    env.check(r.ca("CH_DESC_TAIL"), r.tail, '1, "fetched descriptor dropped: TAIL stays");
    env.check(r.ca("CH_STATUS"), 0, busy, "channel without a started frame: not BUSY");
    take_bus();
    if (r.subs.size() > 0 && r.subs[0].n_wr != 0)
      env.fail($sformatf(
               "%s: status written for the dropped descriptor of entry %0d", r.tag(), r.subs[0].idx
               ));
    env.wr_ok(r.ca("CH_INT_STATUS"), done, "clear ABORT_DONE");
    env.check(rs.ca("CH_INT_STATUS"), 0, '1, "no ABORT_DONE on the other channel");
    env.check(env.ga("GSTATUS"), 0, 32'h1, "GSTATUS.IDLE stays 0 with a started frame");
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
    part_fetch_error(r0);
    check_irq_low("after the fetch errors");
    env.check(env.ga("GSTATUS"), 1, 32'h1, "GSTATUS.IDLE after the fetch errors");
    $display("%t %s: (b) valid descriptors on channel 1", $time, name);
    part_valid(r1);
    $display("%t %s: (d) pre-checks on channel 0 while the frame of channel 1 waits", $time, name);
    part_precheck(r0, r1);
    $display("%t %s: (e) CH_ABORT with and without a started frame", $time, name);
    part_abort(r1, r0);
    foreach (rings[i])
      env.note($sformatf(
               "%s: %0d entries completed, %0d fetches and %0d status writes matched",
               rings[i].tag(),
               rings[i].n_done,
               rings[i].n_fetch,
               rings[i].n_stat
               ));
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
