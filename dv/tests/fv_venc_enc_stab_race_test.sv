// fv_venc_enc_stab_race_test: an abort, or a bus error of another client of the frame, landing
// between a slice's last bitstream-ring write response and its slice-table record write
// (doc/testplan.rst, abort sequence: fv_venc_enc_stab_abort_multicam and
// fv_venc_enc_stab_bus_error_multicam; doc/formats.rst, slice table and bitstream ring;
// doc/ec.rst, abort; doc/registers.rst, abort sequence). One real-time channel
// (fv_venc_enc_fault_chan, frames handed over one at a time, 64 KB ring) codes 24 (abort) or 48
// (bus error) IDR frames of 32x96 (2 x 6 MBs, ffmpeg's testsrc2 at QP 12, QP_OVR, so that slice
// 0 takes three or four ring bursts) in one-row slices, then one more that must complete OK. Each
// frame has its own slice table (STAB_N = 8) filled beforehand with a marker. An AXI observer in
// the test takes every write burst's AW and B: per slice the B of the first ring burst holding
// its last byte, and the AW of each record; a probe hands over each rise of sch_abort (the
// fault's effect in the core). While a sweep frame codes, the interrupt service is held; d =
// 60 f / (frames - 1) core cycles (f the frame) after the B of the ring burst that precedes slice
// 0's last one (the burst holding the byte before the last byte's 256-byte block):
//  - abort variant: CH_ABORT.ABORT is written (all strobes); the frame must end ABORTED with
//    ABORT_DONE;
//  - bus-error variant: error windows (SLVERR, writes) are set over the frame's reconstruction
//    and colocated output and the channel's staging slots, so that the next write of RECW, COLW
//    or STGW fails; the frame must end BUS_ERROR with one of those clients, WRITE set
//    (FRAME_ERR), and CH_ERR_INFO is cleared.
// Checks, from the specification:
//  - whenever CH_BS_WR_PTR (read by the test at the start of each interrupt service, before the
//    channel's own service) covers slice k of the frame, record k is in memory, equal to the
//    record that doc/formats.rst gives for the model's slice k; at the frame's end records
//    0 .. SLICES - 1 are those records and records SLICES .. 7 still hold the marker;
//  - BYTE_COUNT is the bytes of slices 0 .. SLICES - 1 and RING_END the ring offset after them
//    (the scoreboard also compares every published byte with the model);
//  - nothing published past the abort point: every published slice's last ring response came
//    before sch_abort rose;
//  - the window: a frame hits it when sch_abort rose ReportCycles or more after slice 0's last
//    ring response and record 0 never reached AXI. The number of frames that hit it is printed;
//    none is a failure.
class fv_venc_enc_stab_race_test #(
  int DATA_W     = 128,
  int ADDR_W     = 40,
  int ID_W       = 4,
  int MAX_RD_OUT = 32,
  int MAX_WR_OUT = 16
) extends fv_venc_enc_test #(DATA_W, ADDR_W, ID_W, MAX_RD_OUT, MAX_WR_OUT);

  typedef fv_venc_enc_fault_chan#(DATA_W, ADDR_W, ID_W, MAX_RD_OUT, MAX_WR_OUT) fchan_t;
  typedef fv_env_pkg::fv_env_addr_t addr_t;

  localparam int AbortSweep = 24;  // sweep frames of the abort variant
  // Sweep frames of the bus-error variant: the failing response comes with the next write of
  // the three clients, so its time varies around the sweep's
  localparam int ErrorSweep = 48;
  localparam int MaxFrames = ErrorSweep + 1;
  localparam int RecBuffers = 32;  // reconstruction buffers of the channel's memory plan
  localparam int MaxDelay = 60;
  // Core cycles from a write response on AXI to the ring writer's report in the core (the
  // crossing and the report path, which the specification does not give in cycles): an abort
  // that takes effect at least this long after slice 0's last ring response is past the report
  localparam int ReportCycles = 7;
  localparam int W = 32;
  localparam int H = 96;
  localparam int Qp = 12;
  localparam int StabN = 8;
  localparam int RecBytes = 16;  // slice-table record (doc/formats.rst, slice table)
  localparam addr_t StabOfs = 64'hA0_0000;  // in the channel's staging span, past its slots
  localparam int BusBytes = DATA_W / 8;
  localparam int I = fv_env_pkg::FV_DSC_TYPE_I;
  localparam int Ok = fv_regs_pkg::FV_FSTAT_OK;
  localparam int Ab = fv_regs_pkg::FV_FSTAT_ABORTED;
  localparam int Be = fv_regs_pkg::FV_FSTAT_BUS_ERROR;
  localparam int Bsw = int'(fv_env_pkg::FV_CLI_BSW);
  localparam int Recw = int'(fv_env_pkg::FV_CLI_RECW);
  localparam int Stgw = int'(fv_env_pkg::FV_CLI_STGW);
  localparam int Colw = int'(fv_env_pkg::FV_CLI_COLW);

  bit bus_err;  // variant: a bus error of another client's write instead of CH_ABORT
  int sweep_frames;
  int frames;  // sweep frames and the last one
  bit shown[int];  // (frame, slice) pairs whose missing record has been reported
  fchan_t fc;
  // Model slices per frame: stream offset inside the frame, length, first MB, MBs, QP, SPS_PPS
  int s_ofs[MaxFrames][$];
  int s_len[MaxFrames][$];
  int s_first[MaxFrames][$];
  int s_mbs[MaxFrames][$];
  int s_qp[MaxFrames][$];
  int s_sps[MaxFrames][$];
  // Per frame at run time: ring offset of its first byte, the observer's times (core cycles)
  int base[MaxFrames];
  longint t_ring_b[MaxFrames][$];
  longint t_trig[MaxFrames];  // B of slice 0's ring burst before its last one
  longint t_rec_aw[MaxFrames][$];
  longint t_fault_start[MaxFrames];  // CH_ABORT write started, or error window set
  longint t_fault_end[MaxFrames];  // CH_ABORT write completed, or the failing response
  longint t_abort[MaxFrames];  // sch_abort of the frame's tag rose (the fault's effect)
  bit hit[MaxFrames];
  int n_hit;
  int n_stab_checked;  // records compared at publications
  int n_frames_checked;
  int n_slices_published;
  int cur;  // frame in flight (observer)

  function new(virtual tb_fv_venc_top_if vif,
               virtual fv_axi_if #(
                 .DATA_W(DATA_W),
                 .ADDR_W(ADDR_W),
                 .ID_W  (ID_W)
               ) axi_vif,
               virtual fv_apb_if apb_vif, fv_venc_top_cfg cfg, string test_name, bit bus_error);
    super.new(vif, axi_vif, apb_vif, cfg, test_name);
    bus_err            = bus_error;
    sweep_frames       = bus_error ? ErrorSweep : AbortSweep;
    frames             = sweep_frames + 1;
    n_hit              = 0;
    n_stab_checked     = 0;
    n_frames_checked   = 0;
    n_slices_published = 0;
    cur                = -1;
    foreach (base[f]) begin
      base[f]          = -1;
      t_fault_start[f] = -1;
      t_trig[f]        = -1;
      t_abort[f]       = -1;
      t_fault_end[f]   = -1;
      hit[f]           = 1'b0;
    end
  endfunction

  function addr_t stab_addr(int f);
    return fc.region + StabOfs + addr_t'(256 * f);
  endfunction

  function bit [7:0] marker(int f, int i);
    return 8'hC5 ^ 8'(i) ^ 8'(f << 4);
  endfunction

  virtual function int plan();
    fv_env_pkg::fv_env_frame src;
    fc = new(env, sb, prod, cov, 0, 1'b1);
    chans.push_back(fc);
    fc.desc_n = frames + 2;
    fc.model_setup();
    src = lavfi_frame("testsrc2", W, H, 1, 0);
    if (src == null) return -1;
    for (int f = 0; f < frames; f++) begin
      // Every frame codes the same picture from the same source buffer
      fv_env_pkg::fv_env_layout lay = new(1'b1, W, H, W, W, 0, 0, W, H, fc.src_base(0));
      int                       outcome = f == frames - 1 ? Ok : (bus_err ? Be : Ab);
      if (fc.add_frame(
          src, lay, I, 1'b1, fv_env_pkg::FV_DSC_SLICE_ROW, 1'b1, Qp, 0, 0, 0, -1, outcome
        ) != 0)
        return -1;
      fc.descs[f].stab_n = StabN;
      fc.descs[f].stab   = stab_addr(f);
      // Frames one at a time: later frames reuse the reconstruction buffers of earlier
      // (aborted) ones; only the last frame's reconstruction is compared
      if (f >= RecBuffers) begin
        int rb = f % RecBuffers;
        fc.descs[f].rec_y   = fc.region + chan_t::OfsRec + addr_t'(rb) * chan_t::RecSpan;
        fc.descs[f].rec_c   = fc.descs[f].rec_y + chan_t::RecChromaOfs;
        fc.descs[f].rec_col = fc.region + chan_t::OfsCol + addr_t'(rb) * chan_t::ColSpan;
      end
      for (int k = 0; k < fvm_dpi_pkg::fvm_dpi_slices(fc.ch); k++) begin
        s_ofs[f].push_back(fvm_dpi_pkg::fvm_dpi_slice(fc.ch, k, fvm_dpi_pkg::FVM_SLC_OFFSET));
        s_len[f].push_back(fvm_dpi_pkg::fvm_dpi_slice(fc.ch, k, fvm_dpi_pkg::FVM_SLC_LEN));
        s_first[f].push_back(fvm_dpi_pkg::fvm_dpi_slice(fc.ch, k, fvm_dpi_pkg::FVM_SLC_FIRST_MB));
        s_mbs[f].push_back(fvm_dpi_pkg::fvm_dpi_slice(fc.ch, k, fvm_dpi_pkg::FVM_SLC_MBS));
        s_qp[f].push_back(fvm_dpi_pkg::fvm_dpi_slice(fc.ch, k, fvm_dpi_pkg::FVM_SLC_QP));
        s_sps[f].push_back(fvm_dpi_pkg::fvm_dpi_slice(fc.ch, k, fvm_dpi_pkg::FVM_SLC_SPS_PPS));
        t_ring_b[f].push_back(-1);
        t_rec_aw[f].push_back(-1);
      end
      for (int i = 0; i < StabN * RecBytes; i++)
      env.mem.store.write_byte(stab_addr(f) + addr_t'(i), marker(f, i));
    end
    return 0;
  endfunction

  virtual function void check_plan();
    if (s_len[0].size() != H / 16 || s_len[0].size() > StabN)
      env.fail($sformatf("plan: %0d slices per frame, expected %0d", s_len[0].size(), H / 16));
    if (s_len[0][0] <= 256)
      env.fail($sformatf("plan: slice 0 of %0d bytes fits one ring burst", s_len[0][0]));
  endfunction

  // Record k of frame f as doc/formats.rst gives it, word by word.
  function bit [31:0] exp_word(int f, int k, int w);
    case (w)
      0: return 32'((base[f] + s_ofs[f][k]) % fc.bs_size);
      1: return 32'(s_len[f][k]);
      2: return {16'(s_mbs[f][k]), 16'(s_first[f][k])};
      default:
      return {
        16'(fc.desc_idx[f]), 6'd0, k == s_len[f].size() - 1, s_sps[f][k] != 0, 2'd0, 6'(s_qp[f][k])
      };
    endcase
  endfunction

  // Record k of frame f in memory: 1 equal to the expected record, 0 marker, -1 other.
  function int rec_state(int f, int k, output string got);
    bit all_marker = 1'b1;
    bit all_exp = 1'b1;
    got = "";
    for (int w = 0; w < 4; w++) begin
      bit [31:0] v = chan_t::word_at(env.mem.store, stab_addr(f) + addr_t'(RecBytes * k + 4 * w));
      got = {got, $sformatf(" %08h", v)};
      if (v != exp_word(f, k, w)) all_exp = 1'b0;
      for (int b = 0; b < 4; b++)
      if (v[8*b+:8] != marker(f, RecBytes * k + 4 * w + b)) all_marker = 1'b0;
    end
    return all_exp ? 1 : (all_marker ? 0 : -1);
  endfunction

  // Slices of frame f that a ring offset wp covers (-1: wp is no slice end of the frame).
  function int covered(int f, int wp);
    int n = (wp - base[f] + fc.bs_size) % fc.bs_size;
    int e = 0;
    if (n == 0) return 0;
    foreach (s_len[f][k]) begin
      e = s_ofs[f][k] + s_len[f][k];
      if (e == n) return k + 1;
    end
    return -1;
  endfunction

  // CH_BS_WR_PTR read before each service: every slice it covers has its record in memory.
  virtual task automatic service();
    bit [31:0] v;
    int        f = fc.n_done;
    env.rd_ok(fc.ca("CH_BS_WR_PTR"), v);
    if (f < frames && base[f] >= 0) begin
      int n = covered(f, int'(v[27:0]));
      for (int k = 0; k < n && k < StabN; k++) begin
        string got;
        if (rec_state(f, k, got) != 1 && !shown.exists(f * StabN + k)) begin
          shown[f*StabN+k] = 1'b1;
          env.fail(
            $sformatf(
            "frame %0d: CH_BS_WR_PTR %0d covers slice %0d, its record reads%s", f, v[27:0], k, got
            ));
        end
        n_stab_checked++;
      end
    end
    super.service();
  endtask

  // The channel codes alone, so any sch_abort bit rising belongs to the frame in flight.
  virtual function void abort_event(int bits, longint cycle);
    if (bits != 0 && cur >= 0 && cur < frames && t_abort[cur] < 0) t_abort[cur] = cycle;
  endfunction

  // Ring offset of the byte before the 256-byte block of slice 0's last byte (write bursts
  // never cross a 256-byte boundary, so the burst that holds it precedes the slice's last burst);
  // slice 0's first byte when the slice lies in one block.
  function int trigger_ofs(int f);
    int first = base[f] + s_ofs[f][0];
    int last = first + s_len[f][0] - 1;
    int pen = (last & ~255) - 1;
    if (pen < first) pen = first;
    return pen % fc.bs_size;
  endfunction

  // AW and B of every write burst: ring bursts holding a slice's last byte, record writes.
  task automatic observe();
    addr_t aw_lo                              [16][$];
    addr_t aw_hi                              [16][$];
    int    aw_f                               [16][$];
    addr_t ring = fc.region + chan_t::OfsRing;
    while (!done) begin
      @(posedge env.axi_vif.aclk);
      if (env.axi_vif.awvalid === 1'b1 && env.axi_vif.awready === 1'b1) begin
        int    id = int'(env.axi_vif.awid) & 15;
        addr_t lo = addr_t'(env.axi_vif.awaddr);
        addr_t hi = lo + addr_t'(unsigned'((int'(env.axi_vif.awlen) + 1) * BusBytes)) - 1;
        aw_lo[id].push_back(lo);
        aw_hi[id].push_back(hi);
        aw_f[id].push_back(cur);
        if (cur >= 0 && cur < frames)
          foreach (t_rec_aw[cur][k])
          if (t_rec_aw[cur][k] < 0 && lo <= stab_addr(
              cur
            ) + addr_t'(RecBytes * k) && hi >= stab_addr(
              cur
            ) + addr_t'(RecBytes * k))
            t_rec_aw[cur][k] = env.vif.core_cycle;
      end
      if (env.axi_vif.bvalid === 1'b1 && env.axi_vif.bready === 1'b1) begin
        int id = int'(env.axi_vif.bid) & 15;
        if (aw_lo[id].size() > 0) begin
          addr_t lo = aw_lo[id].pop_front();
          addr_t hi = aw_hi[id].pop_front();
          int    f = aw_f[id].pop_front();
          if (id == Bsw && f >= 0 && f < frames && base[f] >= 0 && t_trig[f] < 0) begin
            addr_t pen = ring + addr_t'(unsigned'(trigger_ofs(f)));
            if (lo <= pen && hi >= pen) t_trig[f] = env.vif.core_cycle;
          end
          if (id == Bsw && f >= 0 && f < frames && base[f] >= 0)
            foreach (t_ring_b[f][k]) begin
              int    o = (base[f] + s_ofs[f][k] + s_len[f][k] - 1) % fc.bs_size;
              addr_t last = ring + addr_t'(unsigned'(o));
              if (t_ring_b[f][k] < 0 && lo <= last && hi >= last)
                t_ring_b[f][k] = env.vif.core_cycle;
            end
          if (bus_err && (id == Recw || id == Stgw || id == Colw) && env.axi_vif.bresp != 0 &&
              f == cur && f >= 0 && f < sweep_frames && t_fault_end[f] < 0)
            t_fault_end[f] = env.vif.core_cycle;
        end
      end
    end
  endtask

  virtual task automatic background();
    fork
      observe();
    join_none
    for (int f = 0; f < sweep_frames; f++) begin
      int d = (MaxDelay * f) / (sweep_frames - 1);
      wait (fc.n_sub > f || done);
      if (done) return;
      isr_hold = 1'b1;
      wait (waiting_irq);
      // The frame starts at the previous frame's RING_END
      if (f == 0) base[f] = 0;
      else
        base[f] = int'(chan_t::word_at(
          env.mem.store,
          prod.desc_addr(
            fc.ch, fc.desc_idx[f-1]) + addr_t'(fv_env_pkg::FV_DSC_RING_END_OFS)
        ) & 32'h0FFF_FFFF);
      cur = f;
      wait (t_trig[f] >= 0 || fc.n_done > f);
      if (fc.n_done > f) begin
        env.fail($sformatf("frame %0d completed before the ring response of its trigger", f));
        isr_hold = 1'b0;
        continue;
      end
      env.wait_core(d);
      t_fault_start[f] = env.vif.core_cycle;
      if (bus_err) begin
        // The frame's reconstruction and colocated output and every staging slot: the next
        // write of RECW, COLW or STGW fails
        addr_t stg = fc.region + chan_t::OfsStg;
        env.mem.cfg.add_err_window(fc.descs[f].rec_y, fc.descs[f].rec_y + chan_t::RecSpan - 1, 2'd2,
                                   1'b0, 1'b1);
        env.mem.cfg.add_err_window(fc.descs[f].rec_col, fc.descs[f].rec_col + chan_t::ColSpan - 1,
                                   2'd2, 1'b0, 1'b1);
        env.mem.cfg.add_err_window(stg, stg + addr_t'(fc.slot_cnt * fc.slot_size) - 1, 2'd2, 1'b0,
                                   1'b1);
      end else begin
        fc.abort_wait  = 1'b1;
        fc.enable_next = 1'b1;
        fc.abort_cycle = env.vif.core_cycle;
        fc.fault_cycle.push_back(fc.abort_cycle);
        env.wr_ok(fc.ca("CH_ABORT"), env.rm.bit_of("CH_ABORT.ABORT"), "abort in the record window");
        t_fault_end[f] = env.vif.core_cycle;
      end
      isr_hold = 1'b0;
      wait (fc.n_done > f || done);
      frame_end(f, d);
    end
    // The last frame codes with the same observer
    wait (fc.n_sub >= frames || done);
    if (done) return;
    base[frames-1] = int'(chan_t::word_at(
      env.mem.store,
      prod.desc_addr(
        fc.ch, fc.desc_idx[frames-2]) + addr_t'(fv_env_pkg::FV_DSC_RING_END_OFS)
    ) & 32'h0FFF_FFFF);
    cur = frames - 1;
  endtask

  // Frame f has completed (status written, CH_DESC_TAIL past it).
  task automatic frame_end(int f, int d);
    addr_t da = prod.desc_addr(fc.ch, fc.desc_idx[f]);
    bit [31:0] st0 = chan_t::word_at(env.mem.store, da + addr_t'(fv_env_pkg::FV_DSC_STAT0_OFS));
    int n = int'(chan_t::word_at(
      env.mem.store, da + addr_t'(fv_env_pkg::FV_DSC_STAT3_OFS)
    ) & 32'hFFFF);
    longint t_rec0 = t_rec_aw[f][0];
    string why = "";
    check_records(f);
    if (bus_err) begin
      int cl = int'(st0[fv_env_pkg::FV_DSC_CLIENT_LSB+:4]);
      if ((cl != Recw && cl != Stgw && cl != Colw) || !st0[fv_env_pkg::FV_DSC_WRITE_BIT])
        env.fail($sformatf(
                 "frame %0d: STAT0 0x%08h, expected a RECW, COLW or STGW write error", f, st0));
      env.wr_ok(fc.ca("CH_ERR_INFO"), env.rm.bit_of("CH_ERR_INFO.VALID"), "clear the capture");
    end
    // The window: the abort took effect after slice 0's last ring response, and record 0 never
    // reached AXI
    if (t_abort[f] >= 0 && t_ring_b[f][0] >= 0 &&
        t_abort[f] - t_ring_b[f][0] >= longint'(ReportCycles) && t_rec0 < 0) begin
      hit[f] = 1'b1;
      n_hit++;
    end
    if (t_abort[f] < 0) env.fail($sformatf("frame %0d: sch_abort never rose", f));
    // Nothing published past the abort point
    for (int k = 0; k < n && k < t_ring_b[f].size(); k++) begin
      if (t_abort[f] < 0) break;
      if (t_ring_b[f][k] < 0 || t_ring_b[f][k] >= t_abort[f])
        why = {why, $sformatf(" slice %0d (last ring response at %0d)", k, t_ring_b[f][k])};
    end
    if (why != "")
      env.fail(
        $sformatf(
        "frame %0d: published after the abort took effect at core cycle %0d:%s", f, t_abort[f], why
        ));
    n_slices_published += n;
    $display(
      "%s: frame %0d: delay %0d after %0d, slice 0 last ring response %0d, %s %0d..%0d, %s%s",
      name, f, d, t_trig[f], t_ring_b[f][0], "fault", t_fault_start[f], t_fault_end[f],
      $sformatf("sch_abort %0d, record 0 AW %0d", t_abort[f], t_rec0),
      $sformatf(", %0d slices published, STAT0 0x%08h%s", n, st0, hit[f] ? ", in the window" : ""));
  endtask

  // Records of frame f at its end against SLICES, BYTE_COUNT and RING_END of its status area.
  function void check_records(int f);
    addr_t da = prod.desc_addr(fc.ch, fc.desc_idx[f]);
    int n = int'(chan_t::word_at(
      env.mem.store, da + addr_t'(fv_env_pkg::FV_DSC_STAT3_OFS)
    ) & 32'hFFFF);
    int bc = int'(chan_t::word_at(env.mem.store, da + addr_t'(fv_env_pkg::FV_DSC_BYTES_OFS)));
    int re = int'(chan_t::word_at(
      env.mem.store, da + addr_t'(fv_env_pkg::FV_DSC_RING_END_OFS)
    ) & 32'h0FFF_FFFF);
    int exp_bc = 0;
    if (n > s_len[f].size()) begin
      env.fail($sformatf("frame %0d: SLICES %0d of %0d", f, n, s_len[f].size()));
      return;
    end
    for (int k = 0; k < n; k++) exp_bc += s_len[f][k];
    if (bc != exp_bc || re != (base[f] + exp_bc) % fc.bs_size)
      env.fail($sformatf(
               "frame %0d: SLICES %0d, BYTE_COUNT %0d (expected %0d), RING_END %0d (expected %0d)",
               f,
               n,
               bc,
               exp_bc,
               re,
               (base[f] + exp_bc) % fc.bs_size
               ));
    for (int k = 0; k < StabN; k++) begin
      string got;
      int    s = rec_state(f, k, got);
      if (k < n && s != 1)
        env.fail($sformatf(
                 "frame %0d: slice %0d published (SLICES %0d), its record reads%s", f, k, n, got));
      if (k >= n && s != 0)
        env.fail(
          $sformatf(
          "frame %0d: record %0d written for a slice not published (SLICES %0d):%s", f, k, n, got));
    end
    n_frames_checked++;
  endfunction

  virtual function void check_end();
    if (base[frames-1] >= 0) check_records(frames - 1);
    $display("%s: %0d of %0d sweep frames hit the window between slice 0's last ring %s", name,
             n_hit, sweep_frames, "response and its record write");
    $display("%s: %0d frames' slice tables checked, %0d records checked at publications, %s %0d",
             name, n_frames_checked, n_stab_checked, "slices published in all", n_slices_published);
    if (n_frames_checked != frames)
      env.fail($sformatf("%0d of %0d frames' slice tables checked", n_frames_checked, frames));
    if (n_hit == 0)
      env.fail("no frame hit the window between the last ring response and the record");
    if (!bus_err && fc.n_abort_done != sweep_frames)
      env.fail($sformatf("%0d ABORT_DONE serviced, %0d aborts", fc.n_abort_done, sweep_frames));
    if (bus_err && fc.n_frame_err != sweep_frames)
      env.fail($sformatf("%0d FRAME_ERR serviced, %0d bus errors", fc.n_frame_err, sweep_frames));
  endfunction

endclass
