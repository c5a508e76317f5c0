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
// bytes with the expectation of each completed entry: a failing descriptor codes nothing, a
// valid one ends OK (or ABORTED when the test aborted it) with its slices published, and
// check_stream() parses those bytes of the bitstream ring (NAL units, emulation prevention, the
// first slice-header elements) and the slice-table records. push() fills a valid frame's
// source rows with random pixels. in_buffers() tells whether a burst of a pipeline client lies
// where doc/formats.rst and doc/mem.rst place that client's accesses for the ring's valid
// frames and channel areas.
// Expected values come from doc/formats.rst, doc/sched.rst and the register description only.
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
  // AXI IDs of the pipeline clients (doc/mem.rst, client table)
  localparam int unsigned CliSrc = 1;
  localparam int unsigned CliFill = 2;
  localparam int unsigned CliCfetch = 3;
  localparam int unsigned CliColr = 4;
  localparam int unsigned CliColw = 5;
  localparam int unsigned CliRecw = 6;
  localparam int unsigned CliDbsv = 7;
  localparam int unsigned CliStgw = 8;
  localparam int unsigned CliStgr = 9;
  localparam int unsigned CliBsw = 10;
  // Channel areas programmed by setup()
  localparam longint unsigned AreaBase = 64'h04_0000_0000;
  localparam longint unsigned AreaStep = 64'h0100_0000;
  localparam longint unsigned StgSlotSize = 64'h2400;
  localparam longint unsigned StgSlotCnt = 8;
  localparam longint unsigned SaveOfs = 64'h0010_0000;
  localparam longint unsigned SaveBytesPerMbx = 128;  // doc/formats.rst, deblocking save area
  localparam longint unsigned BsOfs = 64'h0020_0000;
  localparam longint unsigned BsSize = 64'h0001_0000;

  // One submitted descriptor
  typedef struct {
    int unsigned     idx;
    fv_venc_top_desc d;
    int              code;          // expected FSTAT code; -1: a valid frame (coded)
    bit              aborted;       // CH_ABORT was written while the valid frame was in flight
    bit [1:0]        err_resp;      // the fetch is answered with this error (0: none)
    bit [1:0]        stat_err;      // the status write is answered with this error (0: none)
    bit [7:0]        stat_data[$];  // the status write's data as seen on the bus
    bit [7:0]        bytes[$];      // the 128 bytes written by software
    int unsigned     n_rd;          // fetches seen
    int unsigned     n_wr;          // status writes seen (with their responses)
    bit              done;          // CH_DESC_TAIL has passed it
    longint unsigned rd_cycle;      // address cycle of the fetch
    longint unsigned st_cycle;      // response cycle of the status write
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
  fv_venc_top_desc frames[$];  // every valid descriptor pushed (buffers of bursts to accept)
  bit [31:0] bs_ptr;  // CH_BS_WR_PTR before the next valid frame (set by the test)
  int unsigned n_ok;  // valid frames completed with OK
  int unsigned n_aborted;  // valid frames completed with ABORTED
  int coded_code;  // FSTAT code of the last valid frame checked
  int unsigned n_nal;  // NAL units of valid frames parsed in the bitstream ring
  int unsigned n_rec;  // slice-table records compared
  longint unsigned last_st_cycle;  // response cycle of the last completed entry's status write
  bit [31:0] last_t_end;  // T_END of the last completed entry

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
    n_nal      = 0;
    n_rec      = 0;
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
    env.rd_ok(ca("CH_BS_WR_PTR"), bs_ptr);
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
      s.n_rd     = 0;
      s.n_wr     = 0;
      s.done     = 1'b0;
      s.aborted  = 1'b0;
      s.rd_cycle = 0;
      s.st_cycle = 0;
      if (s.code < 0) begin
        frames.push_back(ds[i]);
        fill_source(ds[i]);
      end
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

  // Random pixels in the source planes of a valid frame (the rows of the crop, whole lines).
  function void fill_source(fv_venc_top_desc d);
    longint unsigned c_rows = longint'(d.crop_h) / 2;
    longint unsigned y0 = longint'(d.crop_y);
    longint unsigned c_y0 = longint'(d.crop_y) / 2;
    longint unsigned yp = longint'(d.y_stride);
    longint unsigned cp = longint'(d.c_stride);
    for (longint unsigned y = 0; y < longint'(d.crop_h); y++)
    env.mem.store.fill_random((longint'(d.src_y) << 8) + (y0 + y) * yp, 32'(d.y_stride));
    for (longint unsigned y = 0; y < c_rows; y++) begin
      env.mem.store.fill_random((longint'(d.src_cb) << 8) + (c_y0 + y) * cp, 32'(d.c_stride));
      if (d.fmt)
        env.mem.store.fill_random((longint'(d.src_cr) << 8) + (c_y0 + y) * cp, 32'(d.c_stride));
    end
  endfunction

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
      subs[k].rd_cycle = t.addr_cycle;
      n_fetch++;
      // One descriptor slot per channel (doc/sched.rst, descriptor fetch): the entry after a
      // valid frame is fetched only after that frame's status write has its response
      if (k > 0 && subs[k-1].code < 0 && (subs[k-1].n_wr == 0 || subs[k-1].st_cycle > t.addr_cycle))
        env.fail($sformatf(
                 "%s: entry %0d fetched before the status response of the valid frame of entry %0d",
                 what,
                 e,
                 subs[k-1].idx
                 ));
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
      subs[k].st_cycle  = t.done_cycle;
      subs[k].stat_data = t.data;
      n_stat++;
      if (subs[k].n_wr > 1)
        env.fail($sformatf("%s: status of entry %0d written %0d times", what, e, subs[k].n_wr));
    end
    return 1'b1;
  endfunction

  // Byte range [lo, lo + len) inside [b_lo, b_lo + b_len).
  static function bit inside_range(longint unsigned lo, longint unsigned len, longint unsigned b_lo,
                                   longint unsigned b_len);
    return lo >= b_lo && lo + len <= b_lo + b_len;
  endfunction

  // Byte range of a plane of buffer address bits 39:8 from row r0 on, rows lines of pitch p.
  static function bit in_plane(longint unsigned lo, longint unsigned len, bit [31:0] a39_8,
                               int unsigned r0, int unsigned rows, int unsigned p);
    return inside_range(lo, len, (longint'(a39_8) << 8) + longint'(r0) * p, longint'(rows) * p);
  endfunction

  // A burst of a pipeline client inside the area doc/formats.rst and doc/mem.rst give that
  // client for one of the ring's valid frames, or inside the channel's staging, save or
  // bitstream area: source planes, crop rows (SRC, read), reference planes (FILL, CFETCH,
  // read), colocated data (COLR read of L1_COL, COLW write of REC_COL), reconstruction (RECW,
  // write), staging slots (STGW write, STGR read), deblocking save area (DBSV, W_mb x 128
  // bytes), bitstream ring and slice-table records k < STAB_N (BSW, write).
  function bit in_buffers(fv_axi_pkg::fv_axi_txn t);
    longint unsigned lo = t.addr;
    longint unsigned len = (longint'(t.len) + 1) << t.size;
    longint unsigned area = AreaBase + longint'(ch) * AreaStep;
    int unsigned     max_w_mb = 0;
    foreach (frames[i])
    if ((int'(frames[i].crop_w) + 15) / 16 > max_w_mb)
      max_w_mb = (int'(frames[i].crop_w) + 15) / 16;
    case (t.id)
      CliStgw: return t.is_write && inside_range(lo, len, area, StgSlotCnt * StgSlotSize);
      CliStgr: return !t.is_write && inside_range(lo, len, area, StgSlotCnt * StgSlotSize);
      CliDbsv: return inside_range(lo, len, area + SaveOfs, SaveBytesPerMbx * longint'(max_w_mb));
      CliBsw:  if (t.is_write && inside_range(lo, len, area + BsOfs, BsSize)) return 1'b1;
      default: ;
    endcase
    foreach (frames[i]) begin
      fv_venc_top_desc d = frames[i];
      int unsigned     w_mb = (int'(d.crop_w) + 15) / 16;
      int unsigned     h_mb = (int'(d.crop_h) + 15) / 16;
      int unsigned     mbs = w_mb * h_mb;
      int unsigned     cy = int'(d.crop_y) / 2;
      int unsigned     ch_rows = int'(d.crop_h) / 2;
      bit              ref0 = d.frame_type != 2'(fv_venc_top_desc::TypeI);
      bit              ref1 = d.frame_type == 2'(fv_venc_top_desc::TypeB);
      case (t.id)
        CliSrc: begin
          if (t.is_write) return 1'b0;
          if (in_plane(lo, len, d.src_y, int'(d.crop_y), int'(d.crop_h), int'(d.y_stride)))
            return 1'b1;
          if (in_plane(lo, len, d.src_cb, cy, ch_rows, int'(d.c_stride))) return 1'b1;
          if (d.fmt && in_plane(lo, len, d.src_cr, cy, ch_rows, int'(d.c_stride))) return 1'b1;
        end
        CliFill: begin
          if (!t.is_write && ref0 && in_plane(lo, len, d.l0_y, 0, mbs, 256)) return 1'b1;
          if (!t.is_write && ref1 && in_plane(lo, len, d.l1_y, 0, mbs, 256)) return 1'b1;
        end
        CliCfetch: begin
          if (!t.is_write && ref0 && in_plane(lo, len, d.l0_c, 0, mbs, 128)) return 1'b1;
          if (!t.is_write && ref1 && in_plane(lo, len, d.l1_c, 0, mbs, 128)) return 1'b1;
        end
        CliColr: if (!t.is_write && ref1 && in_plane(lo, len, d.l1_col, 0, mbs, 16)) return 1'b1;
        CliColw: if (t.is_write && !ref1 && in_plane(lo, len, d.rec_col, 0, mbs, 16)) return 1'b1;
        CliRecw: begin
          if (t.is_write && in_plane(lo, len, d.rec_y, 0, mbs, 256)) return 1'b1;
          if (t.is_write && in_plane(lo, len, d.rec_c, 0, mbs, 128)) return 1'b1;
        end
        // Slice-table records k < STAB_N (doc/formats.rst, slice table)
        CliBsw:
        if (t.is_write && d.stab_n != 0 && in_plane(lo, len, d.stab, 0, int'(d.stab_n), 16))
          return 1'b1;
        default: ;
      endcase
    end
    return 1'b0;
  endfunction

  // Slices of a valid frame: SLICE_H, or CH_STREAM.SLICE_H for code 3, gives the rows of a
  // slice (doc/formats.rst, CTRL word).
  function int unsigned exp_slices(fv_venc_top_desc d);
    int unsigned sh = (d.slice_h == 2'(fv_venc_top_desc::SliceDefault)) ? ch_slice_h :
        int'(d.slice_h);
    int unsigned h_mb = (int'(d.crop_h) + 15) / 16;
    int unsigned rows = (sh == fv_venc_top_desc::SliceRow) ? 1 :
        (sh == fv_venc_top_desc::SliceGroup) ? 4 : h_mb;
    return (h_mb + rows - 1) / rows;
  endfunction

  // MB rows of one slice of a valid frame.
  function int unsigned slice_rows(fv_venc_top_desc d);
    int unsigned sh = (d.slice_h == 2'(fv_venc_top_desc::SliceDefault)) ? ch_slice_h :
        int'(d.slice_h);
    int unsigned h_mb = (int'(d.crop_h) + 15) / 16;
    return (sh == fv_venc_top_desc::SliceRow) ? 1 : (sh == fv_venc_top_desc::SliceGroup) ? 4 : h_mb;
  endfunction

  // Bytes [ofs, ofs + cnt) of the channel's bitstream ring, cyclically.
  function void ring_bytes(longint unsigned ofs, longint unsigned cnt, ref bit [7:0] b[$]);
    longint unsigned       bs = AreaBase + longint'(ch) * AreaStep + BsOfs;
    bit              [7:0] p                                               [$];
    b.delete();
    if (cnt == 0) return;
    if (ofs + cnt <= BsSize) begin
      env.mem.read_bytes(bs + ofs, int'(cnt), b);
    end else begin
      env.mem.read_bytes(bs + ofs, int'(BsSize - ofs), b);
      env.mem.read_bytes(bs, int'(ofs + cnt - BsSize), p);
      foreach (p[i]) b.push_back(p[i]);
    end
  endfunction

  // ue(v) at bit pos of an RBSP (clause 7.2); bad when the RBSP ends first.
  static function int unsigned read_ue(const ref bit [7:0] r[$], ref int unsigned pos,
                                       output bit bad);
    int unsigned lz = 0;
    int unsigned v = 0;
    bad = 1'b1;
    while (pos < 8 * r.size() && r[pos/8][7-pos%8] == 1'b0) begin
      lz++;
      pos++;
      if (lz > 16) return 0;
    end
    if (pos >= 8 * r.size()) return 0;
    pos++;
    for (int unsigned i = 0; i < lz; i++) begin
      if (pos >= 8 * r.size()) return 0;
      v = (v << 1) | int'(r[pos/8][7-pos%8]);
      pos++;
    end
    bad = 1'b0;
    return (1 << lz) - 1 + v;
  endfunction

  // The bytes of a valid frame in the bitstream ring, span bytes from ring offset start (the
  // write pointer before the frame), of which n_sl slices were published (doc/formats.rst,
  // bitstream ring and slice table; doc/algorithms-coding.rst, byte stream and NAL units,
  // emulation prevention, slice header): every byte written by the block; NAL units each after
  // 00 00 00 01, ending with a nonzero byte, with no 00 00 00/01/02 inside and every 00 00 03
  // followed by a byte up to 03; SPS (0x67) and PPS (0x68) first when the frame carries them,
  // then n_sl slice NAL units with the header byte of the frame's type whose first_mb_in_slice,
  // slice_type and pic_parameter_set_id are those of slice k; slice-table record k (k < STAB_N)
  // with the slice's ring offset, length, MBs, SPS_PPS, LAST and ring index, and no record at
  // STAB_N. The rest of the stream's bits are the encoding tests' subject.
  function void check_stream(const ref sub_t s, input longint unsigned start, longint unsigned span,
                             int unsigned n_sl, string what);
    fv_venc_top_desc d = s.d;
    longint unsigned bs = AreaBase + longint'(ch) * AreaStep + BsOfs;
    bit [7:0] b[$];
    int unsigned nal_ofs[$];
    int unsigned nal_end[$];
    bit [7:0] exp_hdr[$];
    int unsigned w_mb = (int'(d.crop_w) + 15) / 16;
    int unsigned h_mb = (int'(d.crop_h) + 15) / 16;
    int unsigned rows = slice_rows(d);
    int unsigned n_all = (h_mb + rows - 1) / rows;
    bit hdr = d.idr || d.sps_pps;
    int unsigned n_hdr = (hdr && n_sl > 0) ? 2 : 0;
    int unsigned            s_type = (d.frame_type == 2'(fv_venc_top_desc::TypeI)) ? 7 :
        (d.frame_type == 2'(fv_venc_top_desc::TypeP)) ? 5 : 6;
    bit [7:0] s_hdr = d.idr ? 8'h65 : (d.frame_type == 2'(fv_venc_top_desc::TypeB)) ? 8'h01 : 8'h41;
    int unsigned i;
    for (longint unsigned k = 0; k < span; k++)
    if (!env.mem.store.written(bs + (start + k) % BsSize)) begin
      env.fail($sformatf(
               "%s: frame byte %0d (ring offset 0x%0h) never written", what, k, (start + k) % BsSize
               ));
      return;
    end
    if (n_sl == 0 && span != 0)
      env.fail($sformatf("%s: %0d bytes published without a slice", what, span));
    ring_bytes(start, span, b);
    // NAL units: each after a four-byte start code
    i = 0;
    while (i < b.size()) begin
      int unsigned j;
      if (i + 5 > b.size() || b[i] != 8'h00 || b[i+1] != 8'h00 || b[i+2] != 8'h00 ||
          b[i+3] != 8'h01) begin
        env.fail($sformatf(
                 "%s: no start code 00 00 00 01 with a NAL unit at frame byte %0d", what, i));
        return;
      end
      j = i + 4;
      while (j < b.size() && !(j + 3 < b.size() && b[j] == 8'h00 && b[j+1] == 8'h00 &&
                               b[j+2] == 8'h00 && b[j+3] == 8'h01))
      j++;
      nal_ofs.push_back(i);
      nal_end.push_back(j);
      i = j;
    end
    if (n_hdr > 0) begin
      exp_hdr.push_back(8'h67);
      exp_hdr.push_back(8'h68);
    end
    repeat (n_sl) exp_hdr.push_back(s_hdr);
    if (nal_ofs.size() != exp_hdr.size()) begin
      env.fail($sformatf(
               "%s: %0d NAL units in the %0d bytes, expected %0d (%0d slices, %0d SPS and PPS)",
               what,
               nal_ofs.size(),
               span,
               exp_hdr.size(),
               n_sl,
               n_hdr
               ));
      return;
    end
    n_nal += nal_ofs.size();
    foreach (nal_ofs[u]) begin
      bit          [7:0] rbsp          [$];
      int unsigned       z = 0;
      int unsigned       k = u - n_hdr;
      if (b[nal_ofs[u]+4] != exp_hdr[u])
        env.fail($sformatf(
                 "%s: NAL unit %0d has header byte 0x%02h, expected 0x%02h",
                 what,
                 u,
                 b[nal_ofs[u]+4],
                 exp_hdr[u]
                 ));
      if (b[nal_end[u]-1] == 8'h00)
        env.fail($sformatf("%s: NAL unit %0d ends with a zero byte", what, u));
      // Emulation prevention (clause 7.4.1) and the RBSP after the header byte
      for (int unsigned q = nal_ofs[u] + 4; q < nal_end[u]; q++) begin
        if (z == 2 && b[q] <= 8'h02) begin
          env.fail($sformatf("%s: NAL unit %0d holds 00 00 %02h at frame byte %0d", what, u, b[q], q
                   ));
          break;
        end
        if (z == 2 && b[q] == 8'h03) begin
          if (q + 1 < nal_end[u] && b[q+1] > 8'h03)
            env.fail(
              $sformatf(
              "%s: NAL unit %0d: 00 00 03 followed by 0x%02h at frame byte %0d", what, u, b[q+1], q
              ));
          z = 0;
          continue;
        end
        if (q > nal_ofs[u] + 4) rbsp.push_back(b[q]);
        z = (b[q] == 8'h00) ? z + 1 : 0;
      end
      if (u >= n_hdr) begin
        int unsigned pos = 0;
        bit          bad1;
        bit          bad2;
        bit          bad3;
        int unsigned first_mb = read_ue(rbsp, pos, bad1);
        int unsigned st = read_ue(rbsp, pos, bad2);
        int unsigned pps = read_ue(rbsp, pos, bad3);
        if (bad1 || bad2 || bad3 || first_mb != k * rows * w_mb || st != s_type || pps != 0)
          env.fail($sformatf(
                   "%s: slice %0d: first_mb_in_slice %0d, slice_type %0d, %s %0d; %s %0d, %0d, 0",
                   what,
                   k,
                   first_mb,
                   st,
                   "pic_parameter_set_id",
                   pps,
                   "expected",
                   k * rows * w_mb,
                   s_type
                   ));
      end
    end
    // Slice-table records (doc/formats.rst, slice table)
    if (d.stab_n == 0) return;
    for (int unsigned k = 0; k < n_sl && k < int'(d.stab_n); k++) begin
      bit              [ 7:0] rec                                                       [$];
      bit              [31:0] exp_w                                                     [4];
      int unsigned            u0 = (k == 0) ? 0 : k + n_hdr;
      int unsigned            u1 = k + n_hdr;
      int unsigned            nrows = ((k + 1) * rows <= h_mb) ? rows : h_mb - k * rows;
      longint unsigned        a = (longint'(d.stab) << 8) + 16 * longint'(k);
      env.mem.read_bytes(a, 16, rec);
      n_rec++;
      exp_w[0] = 32'((start + longint'(nal_ofs[u0])) % BsSize);
      exp_w[1] = 32'(nal_end[u1] - nal_ofs[u0]);
      exp_w[2] = 32'(k * rows * w_mb) | (32'(w_mb * nrows) << 16);
      exp_w[3] = (32'(hdr && k == 0) << 8) | (32'(k == n_all - 1) << 9) | (32'(s.idx) << 16);
      for (int unsigned q = 0; q < 4; q++) begin
        bit [31:0] got = word(rec, 4 * q);
        bit [31:0] mask = (q == 3) ? 32'hFFFF_FFC0 : 32'hFFFF_FFFF;
        if (!env.mem.store.written(a + 4 * longint'(q)) || (got & mask) != exp_w[q])
          env.fail($sformatf(
                   "%s: slice-table record %0d word %0d is %s, expected %s (word 3: QP apart)",
                   what,
                   k,
                   q,
                   env.hex(
                     got
                   ),
                   env.hex(
                     exp_w[q]
                   )
                   ));
      end
      begin
        bit [31:0] info = word(rec, 12);
        if (d.qp_ovr ? info[5:0] != d.qp : info[5:0] > 6'd51)
          env.fail($sformatf(
                   "%s: slice-table record %0d slice QP %0d (QP_OVR %0d, QP %0d)",
                   what,
                   k,
                   info[5:0],
                   d.qp_ovr,
                   d.qp
                   ));
      end
    end
    if (int'(d.stab_n) < n_all) begin
      longint unsigned a = (longint'(d.stab) << 8) + 16 * longint'(d.stab_n);
      for (int unsigned q = 0; q < 16; q++)
      if (env.mem.store.written(a + longint'(q))) begin
        env.fail($sformatf(
                 "%s: slice-table record %0d written, STAB_N is %0d", what, d.stab_n, d.stab_n));
        break;
      end
    end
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
    if (s.code < 0) begin
      check_coded(s, b, tick_lo, tick_hi, what);
      return;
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

  // Status area of a valid frame (doc/formats.rst, status area): CODE OK, or ABORTED when the
  // test aborted it; DONE; no error fields; BYTE_COUNT the bytes from bs_ptr to RING_END in
  // the bitstream ring (an OK frame publishes every slice, so BYTE_COUNT > 0 and SLICES is the
  // frame's slice count); T_START <= T_END, T_END within the submission's timer values.
  function void check_coded(const ref sub_t s, const ref bit [7:0] b[$], input bit [31:0] tick_lo,
                            bit [31:0] tick_hi, string what);
    bit [31:0] st0 = word(b, fv_venc_top_desc::OfsStatus);
    bit [31:0] err_addr = word(b, fv_venc_top_desc::OfsStatus + 4);
    bit [31:0] nbytes = word(b, fv_venc_top_desc::OfsStatus + 8);
    bit [31:0] st3 = word(b, fv_venc_top_desc::OfsStatus + 12);
    bit [31:0] t_start = word(b, fv_venc_top_desc::OfsStatus + 16);
    bit [31:0] t_end = word(b, fv_venc_top_desc::OfsStatus + 20);
    bit [31:0] ring_end = word(b, fv_venc_top_desc::OfsStatus + 24);
    bit [31:0] rsv = word(b, fv_venc_top_desc::OfsStatus + 28);
    int ok_code = env.rm.enum_value("FSTAT", "OK");
    int ab_code = env.rm.enum_value("FSTAT", "ABORTED");
    bit is_ok = int'(st0[7:0]) == ok_code;
    int unsigned nsl = exp_slices(s.d);
    longint unsigned span = (longint'(ring_end[27:0]) - longint'(bs_ptr[27:0]) + BsSize) % BsSize;
    if (st0 != ((32'd1 << 31) | 32'(st0[7:0])) ||
        !(is_ok || (s.aborted && int'(st0[7:0]) == ab_code)))
      env.fail($sformatf(
               "%s: STAT0 %s, expected DONE with CODE OK%s",
               what,
               env.hex(
                 st0
               ),
               s.aborted ? " or ABORTED" : ""
               ));
    if (err_addr != 0)
      env.fail($sformatf("%s: ERR_ADDR %s without a bus error", what, env.hex(err_addr)));
    if (st3[31:16] != 16'(s.idx))
      env.fail($sformatf("%s: STAT3 %s without the ring index %0d", what, env.hex(st3), s.idx));
    if (is_ok && (nbytes == 0 || int'(st3[15:0]) != nsl))
      env.fail($sformatf(
               "%s: completed OK with BYTE_COUNT %0d and SLICES %0d, expected bytes and %0d slices",
               what,
               nbytes,
               st3[15:0],
               nsl
               ));
    if (!is_ok && int'(st3[15:0]) > nsl)
      env.fail($sformatf("%s: aborted with SLICES %0d, the frame has %0d", what, st3[15:0], nsl));
    if (ring_end[31:28] != 0 || longint'(ring_end[27:0]) >= BsSize ||
        span != longint'(nbytes) % BsSize)
      env.fail($sformatf(
               "%s: RING_END %s, BYTE_COUNT %0d; CH_BS_WR_PTR was %s before the frame",
               what,
               env.hex(
                 ring_end
               ),
               nbytes,
               env.hex(
                 bs_ptr
               )
               ));
    else check_stream(s, longint'(bs_ptr[27:0]), span, int'(st3[15:0]), what);
    if (rsv != 0) env.fail($sformatf("%s: reserved status word %s", what, env.hex(rsv)));
    if (int'(t_start - tick_lo) < 0)
      env.fail($sformatf("%s: T_START %0d before the submission (timer %0d)", what, t_start, tick_lo
               ));
    if (int'(t_end - t_start) < 0)
      env.fail($sformatf("%s: T_START %0d after T_END %0d", what, t_start, t_end));
    if (int'(t_end - tick_lo) < 0 || int'(tick_hi - t_end) < 0)
      env.fail($sformatf(
               "%s: T_END %0d outside the timer values %0d to %0d of the submission",
               what,
               t_end,
               tick_lo,
               tick_hi
               ));
    bs_ptr     = ring_end;
    coded_code = int'(st0[7:0]);
    if (is_ok) n_ok++;
    else n_aborted++;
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
      last_code = (s.code < 0) ? coded_code : s.code;
      last_idx = s.idx;
      last_st_cycle = s.st_cycle;
      last_t_end = (s.stat_data.size() == fv_venc_top_desc::StatusBytes) ? word(s.stat_data, 20) :
        32'd0;
      // A frame that ends with an error code leaves the channel needing an IDR frame
      if (s.code < 0 && coded_code != env.rm.enum_value("FSTAT", "OK")) need_idr = 1'b1;
      n_done++;
    end
    tail = v;
    return moved;
  endfunction

endclass
