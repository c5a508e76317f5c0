// fv_venc_top_ring: software side and checker of one channel's descriptor ring for the
// top-level descriptor and reset tests (doc/registers.rst: descriptor ring and doorbell;
// doc/formats.rst: frame descriptor ring, status area). setup() programs the channel as the
// bring-up sequence of doc/integration.rst does; push() writes descriptors into free entries
// through the memory model's backdoor and rings the doorbell; advance() takes a CH_DESC_TAIL
// value read by the test. take_burst() matches an AXI burst the monitor has completed against
// the ring: each entry that belongs to hardware is read once per submission with one 128-byte
// burst of client DESC (AXI ID 0) and AxQOS = CH_QOS, and its status area is written once,
// with one 32-byte burst at offset 0x60 with all strobes set, before CH_DESC_TAIL passes it,
// and answered with the response the test set for it (stat_err: OKAY, or an error that the
// block only captures). check_status() compares the status area and the untouched descriptor
// bytes with the expectation of each completed entry. Expected values come from
// doc/formats.rst, doc/sched.rst and the register description only.
class fv_venc_top_ring #(
  int DATA_W     = 128,
  int ADDR_W     = 40,
  int ID_W       = 4,
  int MAX_RD_OUT = 32,
  int MAX_WR_OUT = 16
);

  typedef fv_venc_top_env#(DATA_W, ADDR_W, ID_W, MAX_RD_OUT, MAX_WR_OUT) env_t;

  localparam int unsigned BusBytes = DATA_W / 8;
  localparam int unsigned CliDesc = 0;  // AXI ID of the descriptor client (doc/interfaces.rst)

  // One submitted descriptor
  typedef struct {
    int unsigned     idx;
    fv_venc_top_desc d;
    int              code;          // expected FSTAT code; -1: a valid frame (not completed here)
    bit [1:0]        err_resp;      // the fetch is answered with this error (0: none)
    bit [1:0]        stat_err;      // the status write is answered with this error (0: none)
    bit [7:0]        stat_data[$];  // the status write's data as seen on the bus
    bit [7:0]        bytes[$];      // the 128 bytes written by software
    int unsigned     n_rd;          // fetches seen
    int unsigned     n_wr;          // status writes seen (with their responses)
    bit              done;          // CH_DESC_TAIL has passed it
  } sub_t;

  env_t env;
  int unsigned ch;
  bit is_rt;
  longint unsigned base;  // byte address of entry 0
  int unsigned n;  // CH_DESC_SIZE.ENTRIES
  int unsigned head;
  int unsigned tail;
  int unsigned ch_slice_h;
  bit need_idr;
  bit [3:0] qos;
  sub_t subs[$];  // submissions not yet completed, in ring order
  int unsigned n_done;
  int unsigned n_fetch;  // descriptor fetches matched
  int unsigned n_stat;  // status writes matched
  int last_code;
  int unsigned last_idx;
  bit [1:0] stat_err[$];  // status-write errors of the next descriptors pushed (0: none)

  function new(env_t env, int unsigned ch, longint unsigned base, int unsigned n, bit is_rt);
    this.env   = env;
    this.ch    = ch;
    this.base  = base;
    this.n     = n;
    this.is_rt = is_rt;
    head       = 0;
    tail       = 0;
    need_idr   = 1'b1;
    n_done     = 0;
    n_fetch    = 0;
    n_stat     = 0;
    last_code  = -1;
    last_idx   = 0;
  endfunction

  function bit [31:0] ca(string reg_name);
    return env.ca(reg_name, ch);
  endfunction

  function string tag();
    return $sformatf("channel %0d", ch);
  endfunction

  // Program the channel while it is disabled (doc/integration.rst, bring-up step 5) and set
  // CH_CTRL.EN. The staging, save and bitstream areas lie in a region of their own per channel.
  task automatic setup();
    longint unsigned        area = 64'h04_0000_0000 + 64'(ch) * 64'h0100_0000;
    bit              [31:0] stream;
    qos = 4'($urandom);
    ch_slice_h = $urandom_range(1, 0);
    stream = 32'(env.cfg.level_min + $urandom_range(52 - env.cfg.level_min)) |
      (32'(ch_slice_h) << fv_regs_pkg::FV_CH_STREAM_SLICE_H_LSB);
    env.wr_ok(ca("CH_CLASS"), 32'(is_rt), "setup: class");
    env.wr_ok(ca("CH_QOS"), 32'(qos), "setup: QoS");
    env.wr_ok(ca("CH_DESC_BASE_LO"), base[31:0], "setup: ring base");
    env.wr_ok(ca("CH_DESC_BASE_HI"), 32'(base[39:32]), "setup: ring base");
    env.wr_ok(ca("CH_DESC_SIZE"), n, "setup: ring size");
    env.wr_ok(ca("CH_STG_BASE_LO"), area[31:0], "setup: staging base");
    env.wr_ok(ca("CH_STG_BASE_HI"), 32'(area[39:32]), "setup: staging base");
    env.wr_ok(ca("CH_STG_SLOT_SIZE"), 32'h0000_2400, "setup: slot size 9,216 bytes");
    env.wr_ok(ca("CH_STG_SLOT_CNT"), 8, "setup: eight slots");
    env.wr_ok(ca("CH_SAVE_BASE_LO"), area[31:0] + 32'h0010_0000, "setup: save area");
    env.wr_ok(ca("CH_SAVE_BASE_HI"), 32'(area[39:32]), "setup: save area");
    env.wr_ok(ca("CH_BS_BASE_LO"), area[31:0] + 32'h0020_0000, "setup: bitstream ring");
    env.wr_ok(ca("CH_BS_BASE_HI"), 32'(area[39:32]), "setup: bitstream ring");
    env.wr_ok(ca("CH_BS_SIZE"), 32'h0001_0000, "setup: bitstream ring size");
    env.wr_ok(ca("CH_STREAM"), stream, "setup: stream parameters");
    env.wr_ok(ca("CH_INT_STATUS"), 32'h3F, "setup: clear causes");
    env.wr_ok(ca("CH_INT_ENABLE"), 32'h3F, "setup: enable every cause");
    env.wr_ok(ca("CH_CTRL"), 32'h1, "setup: CH_CTRL.EN");
    head     = 0;
    tail     = 0;
    need_idr = 1'b1;
    subs.delete();
  endtask

  function int unsigned free_entries();
    return (tail + n - head - 1) % n;
  endfunction

  // Write descriptors into the entries from HEAD on and ring the doorbell once. err_resp[i]
  // (when given) makes the memory model answer the fetch of descriptor i with that error.
  task automatic push(fv_venc_top_desc ds[$], bit [1:0] err_resp[$] = '{});
    if (ds.size() > free_entries()) begin
      env.fail($sformatf(
               "%s: %0d descriptors do not fit in %0d free entries (HEAD %0d, %s %0d)",
               tag(),
               ds.size(),
               free_entries(),
               head,
               "TAIL",
               tail
               ));
      return;
    end
    foreach (ds[i]) begin
      sub_t            s;
      longint unsigned a = base + 128 * longint'(head);
      s.idx = head;
      s.d = ds[i];
      s.err_resp = (i < err_resp.size()) ? err_resp[i] : 2'd0;
      s.stat_err = (stat_err.size() > 0) ? stat_err.pop_front() : 2'd0;
      s.code = ds[i].expected_code(env.rm, is_rt, ch_slice_h, need_idr, env.cfg.max_width,
                                   env.cfg.max_height);
      if (s.err_resp != 0) s.code = env.rm.enum_value("FSTAT", "BUS_ERROR");
      // Every frame that codes nothing, or fails, leaves the channel needing an IDR frame
      if (s.code >= 0) need_idr = 1'b1;
      else need_idr = 1'b0;
      s.n_rd = 0;
      s.n_wr = 0;
      s.done = 1'b0;
      ds[i].pack(s.bytes);
      env.mem.write_bytes(a, s.bytes);
      if (s.err_resp != 0) env.mem_cfg.add_err_window(a, a + 127, s.err_resp, 1'b1, 1'b0);
      if (s.stat_err != 0)
        env.mem_cfg.add_err_window(a + longint'(fv_venc_top_desc::OfsStatus), a + 127, s.stat_err,
                                   1'b0, 1'b1);
      subs.push_back(s);
      head = (head + 1) % n;
    end
    env.wr_ok(ca("CH_DESC_HEAD"), head, "doorbell");
  endtask

  // Entry of the ring at a byte address, or -1.
  function int entry_of(longint unsigned a);
    if (a < base || a >= base + 128 * longint'(n)) return -1;
    return int'((a - base) / 128);
  endfunction

  function int sub_of(int unsigned idx);
    foreach (subs[i]) if (subs[i].idx == idx && !subs[i].done) return i;
    return -1;
  endfunction

  // A completed burst of the monitor inside this ring's entries; returns 0 when the burst is
  // not the ring's.
  function bit take_burst(fv_axi_pkg::fv_axi_txn t);
    int              e = entry_of(t.addr);
    int              k;
    longint unsigned bytes = (longint'(t.len) + 1) << t.size;
    string           what = {tag(), ": ", t.to_string()};
    if (e < 0) return 1'b0;
    k = sub_of(e);
    if (t.id != CliDesc) env.fail({what, ": ring access with an ID other than client DESC (0)"});
    if (t.qos != qos) env.fail($sformatf("%s: AxQOS %0d, CH_QOS.AXQOS is %0d", what, t.qos, qos));
    if (t.burst != fv_axi_pkg::FV_AXI_BURST_INCR) env.fail({what, ": not an INCR burst"});
    if ((1 << t.size) != BusBytes) env.fail({what, ": beats narrower than the bus"});
    if (!t.is_write) begin
      if (t.addr != base + 128 * longint'(e) || bytes != 128)
        env.fail({what, ": a descriptor fetch is one 128-byte burst of one entry"});
      if (k < 0) begin
        env.fail($sformatf("%s: read of entry %0d, which does not belong to hardware", what, e));
        return 1'b1;
      end
      subs[k].n_rd++;
      n_fetch++;
      if (subs[k].n_rd > 1)
        env.fail($sformatf("%s: entry %0d read %0d times in one submission", what, e, subs[k].n_rd
                 ));
    end else begin
      if (t.addr != base + 128 * longint'(e) + longint'(fv_venc_top_desc::OfsStatus) || bytes != 32)
        env.fail({what, ": a status write is one 32-byte burst at offset 0x60 of the entry"});
      foreach (t.strb[j])
      if (!t.strb[j]) begin
        env.fail({what, ": a status write strobe is low"});
        break;
      end
      if (k < 0) begin
        env.fail($sformatf(
                 "%s: status write of entry %0d, which does not belong to hardware", what, e));
        return 1'b1;
      end
      if (t.resp.size() == 0 || t.resp[0] != subs[k].stat_err)
        env.fail($sformatf(
                 "%s: status write answered with response %0d, the test set %0d",
                 what,
                 (t.resp.size() > 0) ? t.resp[0] : 2'd0,
                 subs[k].stat_err
                 ));
      if (subs[k].n_rd == 0)
        env.fail($sformatf("%s: status of entry %0d written before its fetch", what, e));
      subs[k].n_wr++;
      subs[k].stat_data = t.data;
      n_stat++;
      if (subs[k].n_wr > 1)
        env.fail($sformatf("%s: status of entry %0d written %0d times", what, e, subs[k].n_wr));
    end
    return 1'b1;
  endfunction

  static function bit [31:0] word(const ref bit [7:0] b[$], input int unsigned ofs);
    return {b[ofs+3], b[ofs+2], b[ofs+1], b[ofs]};
  endfunction

  // Expected STAT0 of a frame that ended with code (doc/formats.rst, status area).
  function bit [31:0] stat0(const ref sub_t s);
    bit              [31:0] v = 32'(s.code) | (32'd1 << 31);
    longint unsigned        a = base + 128 * longint'(s.idx);
    if (s.code == env.rm.enum_value("FSTAT", "BUS_ERROR"))
      v |= (32'(CliDesc) << 8) | (32'(s.err_resp) << 12) | (32'(a[39:32]) << 16);
    return v;
  endfunction

  // Status area and descriptor bytes of a completed entry. tick_lo and tick_hi bound the
  // TIMER.TICK values the frame may carry; bs_wr_ptr is CH_BS_WR_PTR (no slice published).
  function void check_status(const ref sub_t s, bit [31:0] tick_lo, bit [31:0] tick_hi,
                             bit [31:0] bs_wr_ptr);
    bit              [ 7:0] b                                                             [$];
    longint unsigned        a = base + 128 * longint'(s.idx);
    string                  what = $sformatf("%s entry %0d (%s)", tag(), s.idx, s.d.what);
    bit              [31:0] exp_w                                                         [8];
    bit              [31:0] t_start;
    bit              [31:0] t_end;
    env.mem.read_bytes(a, 128, b);
    for (int unsigned i = 0; i < fv_venc_top_desc::OfsStatus; i++)
    if (b[i] != s.bytes[i]) begin
      env.fail($sformatf(
               "%s: descriptor byte 0x%02h changed from 0x%02h to 0x%02h", what, i, s.bytes[i], b[i]
               ));
      break;
    end
    // A status write answered with an error leaves the memory as software wrote it (the memory
    // model stores nothing of a failing burst); its data is checked as seen on the bus
    if (s.stat_err != 0) begin
      for (int unsigned i = fv_venc_top_desc::OfsStatus; i < fv_venc_top_desc::Bytes; i++)
      if (b[i] != s.bytes[i]) begin
        env.fail($sformatf("%s: status byte 0x%02h changed by a failing write", what, i));
        break;
      end
      if (s.stat_data.size() != fv_venc_top_desc::StatusBytes) begin
        env.fail($sformatf("%s: %0d status bytes seen on the bus", what, s.stat_data.size()));
        return;
      end
      foreach (s.stat_data[j]) b[fv_venc_top_desc::OfsStatus+j] = s.stat_data[j];
    end
    exp_w[0] = stat0(s);
    exp_w[1] = (s.code == env.rm.enum_value("FSTAT", "BUS_ERROR")) ? a[31:0] : 32'd0;
    exp_w[2] = 32'd0;  // BYTE_COUNT: nothing published
    exp_w[3] = 32'(s.idx) << 16;  // SLICES 0, ring index
    exp_w[6] = bs_wr_ptr;  // RING_END: the write pointer, no slice published
    exp_w[7] = 32'd0;
    foreach (exp_w[i]) begin
      bit [31:0] got = word(b, fv_venc_top_desc::OfsStatus + 4 * i);
      if (i == 4 || i == 5) continue;
      if (got != exp_w[i])
        env.fail($sformatf(
                 "%s: status word 0x%02h is %s, expected %s",
                 what,
                 fv_venc_top_desc::OfsStatus + 4 * i,
                 env.hex(
                   got
                 ),
                 env.hex(
                   exp_w[i]
                 )
                 ));
    end
    t_start = word(b, fv_venc_top_desc::OfsStatus + 16);
    t_end   = word(b, fv_venc_top_desc::OfsStatus + 20);
    if (int'(t_end - tick_lo) < 0 || int'(tick_hi - t_end) < 0)
      env.fail($sformatf(
               "%s: T_END %0d outside the timer values %0d to %0d of the submission",
               what,
               t_end,
               tick_lo,
               tick_hi
               ));
    if (s.code != env.rm.enum_value("FSTAT", "BUS_ERROR") && t_start != t_end)
      env.fail(
        $sformatf(
        "%s: T_START %0d differs from T_END %0d on a frame that codes nothing", what, t_start, t_end
        ));
  endfunction

  // The error windows of an entry (fetch and status write) end with its submission.
  function void drop_err_window(longint unsigned lo);
    for (int i = env.mem_cfg.err_windows.size() - 1; i >= 0; i--)
    if (env.mem_cfg.err_windows[i].lo >= lo && env.mem_cfg.err_windows[i].hi < lo + 128)
      env.mem_cfg.err_windows.delete(i);
  endfunction

  // CH_DESC_TAIL read as v: the entries it has passed are done; each must have had its fetch
  // and its status write (with response) already. Returns the number of entries passed.
  function int unsigned advance(bit [31:0] v, bit [31:0] tick_lo, bit [31:0] tick_hi,
                                bit [31:0] bs_wr_ptr);
    int unsigned moved = (int'(v) - int'(tail) + int'(n)) % n;
    if (v >= n) begin
      env.fail($sformatf("%s: CH_DESC_TAIL %0d at or above the ring size %0d", tag(), v, n));
      return 0;
    end
    if (moved > subs.size()) begin
      env.fail($sformatf(
               "%s: CH_DESC_TAIL moved from %0d to %0d, past HEAD %0d", tag(), tail, v, head));
      return 0;
    end
    for (int unsigned k = 0; k < moved; k++) begin
      sub_t s = subs.pop_front();
      if (s.code < 0)
        env.fail($sformatf(
                 "%s: entry %0d (%s) completed, but its frame cannot finish in this %s",
                 tag(),
                 s.idx,
                 s.d.what,
                 "build"
                 ));
      if (s.n_rd != 1)
        env.fail($sformatf(
                 "%s: entry %0d completed after %0d fetches (expected 1)", tag(), s.idx, s.n_rd));
      if (s.n_wr != 1)
        env.fail($sformatf(
                 "%s: CH_DESC_TAIL passed entry %0d after %0d status writes with %s",
                 tag(),
                 s.idx,
                 s.n_wr,
                 "responses (expected 1)"
                 ));
      check_status(s, tick_lo, tick_hi, bs_wr_ptr);
      if (s.err_resp != 0 || s.stat_err != 0) drop_err_window(base + 128 * longint'(s.idx));
      last_code = s.code;
      last_idx  = s.idx;
      n_done++;
    end
    tail = v;
    return moved;
  endfunction

endclass
