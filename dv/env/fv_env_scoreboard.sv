// fv_env_scoreboard: end-to-end scoreboard of the top-level environment, per channel:
//  - stream: after each frame's model encode (expect_frame) the model's bytes (fvm_dpi_stream_*)
//    and slice ends join the channel's expected stream; at each publication of CH_BS_WR_PTR
//    (publish) the ring bytes RD_PTR .. WR_PTR - 1 are read from the memory model, across the
//    ring end, and compared in order; WR_PTR must lie inside the ring and on a slice end;
//  - frame end (check_frame): the descriptor's status area (doc/formats.rst, status area) and the
//    tiled reconstruction, untiled, against the model's deblocked reconstruction;
//  - frames expected to fail (expect_frame with a code, expect_none): a channel with one is
//    deferred: publish keeps its ring bytes and each frame's completion compares them, in order.
//    A frame that ends with BUS_ERROR or ABORTED must carry that code and have published a prefix
//    of its slices (BYTE_COUNT 0 or a slice end of the model's frame, SLICES the slices of that
//    prefix, its bytes equal to the model's, RING_END right after them); its reconstruction is
//    not compared. A frame that codes nothing (NEED_IDR) has BYTE_COUNT 0, SLICES 0, T_START =
//    T_END and RING_END at the ring position. The bytes of the next frame start right after, so
//    a byte published past a failed frame's RING_END shows as a mismatch of the next frame, or
//    at the end (final_check) as a byte no frame accounts for. ffmpeg decodes the bytes of the
//    frames that completed OK;
//  - ffmpeg (check_ffmpeg): the bytes read from the ring are decoded by ffmpeg and every decoded
//    frame must equal the reconstruction read back from memory, bit for bit, in display order.
// Mismatches are counted by kind (byte, ptr, recon, status, ffmpeg, other) and printed as
// "SB MISMATCH [kind] ..."; the test decides from the counts (a normal test requires zero, a
// fault-injection test requires its kind).
// Waiver: the environment's classes are a library of which each test uses a part; slang reports
// the methods and constructors that other tests call as unused.
// verilog_format: off
`pragma diagnostic push
`pragma diagnostic ignore="-Wunused-class-method"
`pragma diagnostic ignore="-Wunused-constructor"
// verilog_format: on
class fv_env_scoreboard;

  fv_axi_pkg::fv_axi_mem_store store;
  fv_env_cov                   cov;
  string                       work_dir;
  fv_env_sb_chan               chans[int];
  int unsigned                 counts[string];
  int unsigned                 max_shown;
  int unsigned                 shown;
  longint unsigned             bytes_compared;
  int unsigned                 pixels_compared;

  // coverage may be null (no ring-wrap cover point sampled).
  function new(fv_axi_pkg::fv_axi_mem_store mem_store, fv_env_cov coverage, string work_folder);
    store            = mem_store;
    cov              = coverage;
    work_dir         = work_folder;
    max_shown        = 20;
    shown            = 0;
    bytes_compared   = 0;
    pixels_compared  = 0;
    counts["byte"]   = 0;
    counts["ptr"]    = 0;
    counts["recon"]  = 0;
    counts["status"] = 0;
    counts["ffmpeg"] = 0;
    counts["other"]  = 0;
  endfunction

  function void mismatch(string kind, int ch, string msg);
    counts[kind]++;
    if (shown < max_shown) $display("SB MISMATCH [%s] channel %0d: %s", kind, ch, msg);
    shown++;
  endfunction

  function int unsigned count(string kind);
    return counts.exists(kind) ? counts[kind] : 0;
  endfunction

  function int unsigned total();
    int unsigned t = 0;
    foreach (counts[k]) t += counts[k];
    return t;
  endfunction

  function fv_env_sb_chan chan(int ch);
    if (!chans.exists(ch)) chans[ch] = new(ch);
    return chans[ch];
  endfunction

  // Ring of channel ch: CH_BS_BASE, CH_BS_SIZE and the offset at which the channel's stream
  // starts (0 after CH_BS_SIZE is written; other values model earlier traffic).
  function void set_ring(int ch, fv_env_addr_t base, int size, int start);
    fv_env_sb_chan c = chan(ch);
    c.ring_set   = 1'b1;
    c.ring_base  = base;
    c.ring_size  = size;
    c.ring_start = start;
    c.rd_ptr     = start;
  endfunction

  // Channel ch compared at its frames' completions (its frames' outcomes are decided at run time,
  // e.g. by a soft reset); call before its first publication.
  function void set_deferred(int ch);
    fv_env_sb_chan c = chan(ch);
    c.deferred = 1'b1;
  endfunction

  // The next frame of channel ch to complete must end with code instead (deferred channels).
  function void set_next_code(int ch, int code);
    fv_env_sb_chan c = chan(ch);
    if (c.exp_code.size() > 0) c.exp_code[0] = code;
  endfunction

  // The next frame of channel ch (descriptor desc_idx) was cut by a reset before its status was
  // written: the bytes published since the last completed frame must be a prefix of its slices;
  // they are dropped with the frame.
  function void drop_frame(int ch, int desc_idx);
    fv_env_sb_chan c = chan(ch);
    int            len;
    if (!c.deferred || c.exp_rec.size() == 0) begin
      mismatch("other", ch, "a frame dropped on a channel without a deferred frame");
      return;
    end
    len = c.got_all.size() - c.chk_pos;
    if (prefix_slices(c, c.exp_start[0], len, c.exp_bytes[0]) < 0)
      mismatch("byte", ch, $sformatf(
               "descriptor %0d: %0d bytes published before the reset, no slice end of its %0d",
               desc_idx,
               len,
               c.exp_bytes[0]
               ));
    compare_deferred(c, desc_idx, c.exp_start[0], len, 1'b0);
    void'(c.exp_rec.pop_front());
    pop_frame(c);
    c.frames_failed++;
    c.frames_checked++;
  endfunction

  // CH_BS_SIZE written again (pointers 0): the next published byte is at ring offset 0.
  function void restart_ring(int ch);
    fv_env_sb_chan c = chan(ch);
    c.ring_start = (c.ring_size - (c.chk_pos % c.ring_size)) % c.ring_size;
    c.rd_ptr     = 0;
  endfunction

  // Call right after the model has coded the frame of descriptor d on channel ch; code is the
  // FSTAT code the frame must end with (FV_FSTAT_OK, _BUS_ERROR or _ABORTED).
  function void expect_frame(int ch, fv_env_desc d, int code = FV_FSTAT_OK);
    fv_env_sb_chan c = chan(ch);
    int            n;
    int            ns;
    int            pos0;
    fv_env_frame   r;
    n    = fvm_dpi_stream_size(ch);
    ns   = fvm_dpi_slices(ch);
    pos0 = c.exp_all.size();
    if (code != FV_FSTAT_OK) c.deferred = 1'b1;
    if (n <= 0 || ns <= 0) begin
      mismatch("other", ch, $sformatf("model has no coded frame (%0d bytes, %0d slices)", n, ns));
      return;
    end
    for (int i = 0; i < n; i++) c.exp_all.push_back(fv_env_u8_t'(fvm_dpi_stream_byte(ch, i)));
    for (int k = 0; k < ns; k++) begin
      int e;
      e = pos0 + fvm_dpi_slice(ch, k, FVM_SLC_OFFSET) + fvm_dpi_slice(ch, k, FVM_SLC_LEN);
      c.slice_end.push_back(e);
      c.is_slice_end[e] = 1'b1;
    end
    if (c.slice_end[$] != pos0 + n) begin
      mismatch("other", ch, "model slices do not end at the frame's last byte");
    end
    if (d.idr) c.idr_period++;
    r = new(16 * d.w_mb(), 16 * d.h_mb());
    for (int p = 0; p < 3; p++) begin
      for (int y = 0; y < r.plane_h(p); y++) begin
        for (int x = 0; x < r.plane_w(p); x++)
        r.set(p, x, y, fv_env_u8_t'(fvm_dpi_recon(ch, p, x, y, 1)));
      end
    end
    r.poc        = d.poc;
    r.idr_period = c.idr_period;
    c.exp_rec.push_back(r);
    c.exp_bytes.push_back(n);
    c.exp_slices.push_back(ns);
    c.exp_end.push_back(pos0 + n);
    c.exp_crop_w.push_back(d.crop_w);
    c.exp_crop_h.push_back(d.crop_h);
    c.exp_code.push_back(code);
    c.exp_start.push_back(pos0);
    c.frames_expected++;
  endfunction

  // A frame of channel ch that must end with code (FV_FSTAT_NEED_IDR and the other codes of a
  // frame that codes nothing) without a model encode; the channel becomes deferred.
  function void expect_none(int ch, fv_env_desc d, int code);
    fv_env_sb_chan c = chan(ch);
    c.deferred = 1'b1;
    if (d.idr) c.idr_period++;
    c.exp_rec.push_back(null);
    c.exp_bytes.push_back(0);
    c.exp_slices.push_back(0);
    c.exp_end.push_back(c.exp_all.size());
    c.exp_crop_w.push_back(d.crop_w);
    c.exp_crop_h.push_back(d.crop_h);
    c.exp_code.push_back(code);
    c.exp_start.push_back(c.exp_all.size());
    c.frames_expected++;
  endfunction

  // Kind of a ring wrap between stream bytes p and p + 1 (for the cover point): a slice end,
  // inside a start code, inside an emulation prevention sequence 00 00 03, or elsewhere.
  function int wrap_kind(fv_env_sb_chan c, int p);
    if (c.is_slice_end.exists(p + 1)) return FV_ENV_WRAP_SLICE_END;
    // A sequence of L bytes from s straddles the wrap when s <= p <= s + L - 2.
    if (seq_at(c, p - 2, 3, 4, 1) != 0) return FV_ENV_WRAP_START_CODE;
    if (seq_at(c, p - 1, 2, 3, 1) != 0) return FV_ENV_WRAP_START_CODE;
    if (seq_at(c, p - 1, 2, 3, 3) != 0) return FV_ENV_WRAP_EP;
    return FV_ENV_WRAP_PLAIN;
  endfunction

  // Non-zero when, for some start s in [s0, s0 + starts), the expected stream holds len - 1
  // zero bytes from s followed by the byte last.
  function int seq_at(fv_env_sb_chan c, int s0, int starts, int len, byte unsigned last);
    for (int s = s0; s < s0 + starts; s++) begin
      bit hit = 1'b1;
      if (s < 0 || s + len > c.exp_all.size()) continue;
      for (int k = 0; k < len - 1; k++) if (c.exp_all[s+k] != 0) hit = 1'b0;
      if (hit && c.exp_all[s+len-1] == last) return 1;
    end
    return 0;
  endfunction

  // Publication of WR_PTR = wr_ptr on channel ch: compares the new bytes; the software read
  // pointer moves to wr_ptr. Returns the number of bytes read.
  function int publish(int ch, int wr_ptr);
    fv_env_sb_chan c = chan(ch);
    int            avail;
    int            target;
    if (!c.ring_set) begin
      mismatch("other", ch, "publication on a channel without ring");
      return 0;
    end
    if (wr_ptr < 0 || wr_ptr >= c.ring_size) begin
      mismatch("ptr", ch, $sformatf("WR_PTR %0d outside the ring of %0d bytes", wr_ptr, c.ring_size
               ));
      return 0;
    end
    avail = (wr_ptr - c.rd_ptr + c.ring_size) % c.ring_size;
    if (c.deferred) return publish_deferred(c, wr_ptr, avail);
    target = c.consumed + avail;
    while (c.slice_end.size() > 0 && c.slice_end[0] < target) void'(c.slice_end.pop_front());
    if (avail == 0) begin
      mismatch("ptr", ch, $sformatf("WR_PTR %0d published with no new byte", wr_ptr));
      return 0;
    end
    if (c.slice_end.size() == 0 || c.slice_end[0] != target) begin
      mismatch("ptr", ch, $sformatf(
               "WR_PTR %0d ends stream byte %0d, not a slice end (next slice end %0d)",
               wr_ptr,
               target,
               c.slice_end.size() > 0 ? c.slice_end[0] : -1
               ));
    end else begin
      void'(c.slice_end.pop_front());
    end
    for (int k = 0; k < avail; k++) begin
      int       off;
      int       pos;
      bit [7:0] b;
      off = (c.rd_ptr + k) % c.ring_size;
      pos = c.consumed + k;
      if (!store.written(c.ring_base + fv_env_addr_t'(off))) begin
        mismatch("byte", ch, $sformatf("ring offset %0d (stream byte %0d) never written", off, pos
                 ));
      end
      b = store.read_byte(c.ring_base + fv_env_addr_t'(off));
      c.got_all.push_back(b);
      if (pos >= c.exp_all.size()) begin
        mismatch(
          "byte", ch, $sformatf(
          "stream byte %0d at ring offset %0d beyond the expected %0d", pos, off, c.exp_all.size()
          ));
      end else if (b != c.exp_all[pos]) begin
        mismatch(
          "byte", ch, $sformatf(
          "stream byte %0d at ring offset %0d: 0x%02h, expected 0x%02h", pos, off, b, c.exp_all[pos]
          ));
      end
      bytes_compared++;
      if (off == c.ring_size - 1) begin
        c.wraps++;
        if (cov != null) cov.sample_wrap(wrap_kind(c, pos));
      end
    end
    c.consumed = target;
    c.rd_ptr   = wr_ptr;
    return avail;
  endfunction

  // Publication on a deferred channel: the new bytes are kept for the frames' completions.
  function int publish_deferred(fv_env_sb_chan c, int wr_ptr, int avail);
    if (avail == 0) begin
      mismatch("ptr", c.ch, $sformatf("WR_PTR %0d published with no new byte", wr_ptr));
      return 0;
    end
    for (int k = 0; k < avail; k++) begin
      int off = (c.rd_ptr + k) % c.ring_size;
      if (!store.written(c.ring_base + fv_env_addr_t'(off)))
        mismatch("byte", c.ch, $sformatf(
                 "ring offset %0d (published byte %0d) never written", off, c.consumed + k));
      c.got_all.push_back(store.read_byte(c.ring_base + fv_env_addr_t'(off)));
      if (off == c.ring_size - 1) c.wraps++;
    end
    c.consumed += avail;
    c.rd_ptr = wr_ptr;
    return avail;
  endfunction

  // Deferred channel, frame end: the published bytes from c.chk_pos on, len of them, against
  // the model's frame from stream position start; the frame's bytes join the decoder's input
  // when ok is set.
  function void compare_deferred(fv_env_sb_chan c, int desc_idx, int start, int len, bit ok);
    int nd = 0;
    if (c.got_all.size() < c.chk_pos + len) begin
      mismatch("byte", c.ch, $sformatf(
               "descriptor %0d: %0d bytes counted, %0d published when it completed",
               desc_idx,
               len,
               c.got_all.size() - c.chk_pos
               ));
      len = c.got_all.size() - c.chk_pos;
    end
    for (int k = 0; k < len; k++) begin
      byte unsigned b = c.got_all[c.chk_pos+k];
      if (start + k >= c.exp_all.size() || b != c.exp_all[start+k]) begin
        if (nd == 0)
          mismatch("byte", c.ch, $sformatf(
                   "descriptor %0d: frame byte %0d (published byte %0d) 0x%02h, expected 0x%02h",
                   desc_idx,
                   k,
                   c.chk_pos + k,
                   b,
                   start + k < c.exp_all.size() ? c.exp_all[start+k] : 0
                   ));
        nd++;
      end
      if (ok) c.ok_bytes.push_back(b);
      bytes_compared++;
    end
    if (nd > 1) mismatch("byte", c.ch, $sformatf("descriptor %0d: %0d bytes differ", desc_idx, nd));
    c.chk_pos += len;
  endfunction

  // Slices that end inside the first len bytes of the frame from stream position start; -1 when
  // len is neither 0 nor a slice end of the frame (the frame has n bytes).
  function int prefix_slices(fv_env_sb_chan c, int start, int len, int n);
    int k = 0;
    if (len < 0 || len > n) return -1;
    if (len == 0) return 0;
    if (!c.is_slice_end.exists(start + len)) return -1;
    for (int p = start + 1; p <= start + len; p++) if (c.is_slice_end.exists(p)) k++;
    return k;
  endfunction

  static function bit [31:0] word_at(fv_axi_pkg::fv_axi_mem_store mem, fv_env_addr_t a);
    bit [31:0] w;
    for (int k = 0; k < 4; k++) w[8*k+:8] = mem.read_byte(a + fv_env_addr_t'(k));
    return w;
  endfunction

  // Frame end on channel ch for descriptor d at desc_addr, ring index desc_idx (after its
  // status area is written and CH_DESC_TAIL has passed it): status area and reconstruction.
  function void check_frame(int ch, fv_env_desc d, fv_env_addr_t desc_addr, int desc_idx);
    fv_env_sb_chan        c = chan(ch);
    fv_env_frame          exp;
    fv_env_frame          got;
    bit            [31:0] w;
    int                   unwritten;
    int                   nd;
    string                first;
    fv_env_addr_t         st;
    int                   code;
    int                   n_exp;
    int                   n_got;
    int                   s_exp;
    if (c.exp_rec.size() == 0) begin
      mismatch("other", ch, "frame end without an expected frame");
      return;
    end
    st = desc_addr + fv_env_addr_t'(FV_DSC_STATUS_OFS);
    for (int i = 0; i < FV_DSC_STATUS_BYTES; i++) begin
      if (!store.written(st + fv_env_addr_t'(i))) begin
        mismatch("status", ch, $sformatf(
                 "descriptor %0d: status byte 0x%02h never written", desc_idx, FV_DSC_STATUS_OFS + i
                 ));
        break;
      end
    end
    code  = c.exp_code[0];
    n_exp = c.exp_bytes[0];
    s_exp = c.exp_slices[0];
    w     = word_at(store, desc_addr + fv_env_addr_t'(FV_DSC_STAT0_OFS));
    if (code == FV_FSTAT_BUS_ERROR) begin
      // Client, response, direction and address are the test's to check against its injection
      if (w[FV_DSC_DONE_BIT] != 1'b1 || int'(w[FV_DSC_CODE_LSB+:FV_DSC_CODE_W]) != code ||
          w[FV_DSC_RESP_LSB+:FV_DSC_RESP_W] < 2'd2 || w[30:24] != 0 || w[15] != 1'b0)
        mismatch(
          "status", ch, $sformatf(
          "descriptor %0d: STAT0 0x%08h, expected DONE and BUS_ERROR with RESP 2 or 3", desc_idx, w
          ));
    end else if (w[FV_DSC_DONE_BIT] != 1'b1 || int'(w[FV_DSC_CODE_LSB+:FV_DSC_CODE_W]) != code ||
                 w[30:FV_DSC_CLIENT_LSB] != 0)
      mismatch("status", ch, $sformatf(
               "descriptor %0d: STAT0 0x%08h, expected DONE and FSTAT %0d", desc_idx, w, code));
    w = word_at(store, desc_addr + fv_env_addr_t'(FV_DSC_ERR_LO_OFS));
    if (w != 0 && code != FV_FSTAT_BUS_ERROR)
      mismatch("status", ch, $sformatf("descriptor %0d: ERR_ADDR 0x%08h", desc_idx, w));
    w = word_at(store, desc_addr + fv_env_addr_t'(FV_DSC_BYTES_OFS));
    if (code == FV_FSTAT_BUS_ERROR || code == FV_FSTAT_ABORTED) begin
      // A prefix of the frame's slices was published
      n_got = int'(w);
      s_exp = prefix_slices(c, c.exp_start[0], n_got, n_exp);
      if (s_exp < 0) begin
        mismatch("status", ch, $sformatf(
                 "descriptor %0d: BYTE_COUNT %0d is no slice end of the frame's %0d bytes",
                 desc_idx,
                 w,
                 n_exp
                 ));
        n_got = 0;
      end
    end else begin
      n_got = n_exp;
      if (int'(w) != n_exp)
        mismatch("status", ch, $sformatf(
                 "descriptor %0d: BYTE_COUNT %0d, expected %0d", desc_idx, w, n_exp));
    end
    w = word_at(store, desc_addr + fv_env_addr_t'(FV_DSC_STAT3_OFS));
    if ((s_exp >= 0 && int'(w[FV_DSC_SLICES_LSB+:FV_DSC_SLICES_W]) != s_exp) ||
        int'(w[FV_DSC_DSC_IDX_LSB+:FV_DSC_DSC_IDX_W]) != desc_idx)
      mismatch("status", ch, $sformatf(
               "descriptor %0d: STAT3 0x%08h, expected %0d slices", desc_idx, w, s_exp));
    if (c.ring_set) begin
      int re;
      if (c.deferred) re = (c.ring_start + c.chk_pos + n_got) % c.ring_size;
      else re = (c.ring_start + c.exp_end[0]) % c.ring_size;
      w = word_at(store, desc_addr + fv_env_addr_t'(FV_DSC_RING_END_OFS));
      if (int'(w[27:0]) != re || w[31:28] != 0)
        mismatch("status", ch, $sformatf(
                 "descriptor %0d: RING_END %0d, expected %0d", desc_idx, w, re));
    end
    w = word_at(store, desc_addr + fv_env_addr_t'(FV_DSC_RING_END_OFS) + 4);
    if (w != 0)
      mismatch("status", ch, $sformatf("descriptor %0d: reserved word 0x%08h", desc_idx, w));
    if (c.exp_rec[0] == null && word_at(
        store, desc_addr + fv_env_addr_t'(FV_DSC_T_START_OFS)
      ) != word_at(
        store, desc_addr + fv_env_addr_t'(FV_DSC_T_END_OFS)
      ))
      mismatch("status", ch, $sformatf(
               "descriptor %0d: T_START differs from T_END in a frame that codes nothing", desc_idx
               ));
    if (c.deferred) compare_deferred(c, desc_idx, c.exp_start[0], n_got, code == FV_FSTAT_OK);
    if (code != FV_FSTAT_OK) begin
      // No reconstruction to compare
      void'(c.exp_rec.pop_front());
      pop_frame(c);
      c.frames_failed++;
      c.frames_checked++;
      return;
    end
    exp = c.exp_rec.pop_front();
    got = fv_env_tiled::read(store, d.rec_y, d.rec_c, d.w_mb(), d.h_mb(), unwritten);
    if (unwritten != 0)
      mismatch("recon", ch, $sformatf(
               "descriptor %0d: %0d reconstruction bytes never written", desc_idx, unwritten));
    nd = got.compare(exp, exp.width, exp.height, first);
    pixels_compared += unsigned'(exp.frame_bytes());
    if (nd != 0)
      mismatch(
        "recon", ch, $sformatf(
        "descriptor %0d (POC %0d): %0d samples differ, first %s", desc_idx, exp.poc, nd, first));
    got.poc        = exp.poc;
    got.idr_period = exp.idr_period;
    c.rtl_rec.push_back(got.crop(0, 0, c.exp_crop_w[0], c.exp_crop_h[0]));
    pop_frame(c);
    c.frames_checked++;
  endfunction

  function void pop_frame(fv_env_sb_chan c);
    void'(c.exp_bytes.pop_front());
    void'(c.exp_slices.pop_front());
    void'(c.exp_end.pop_front());
    void'(c.exp_crop_w.pop_front());
    void'(c.exp_crop_h.pop_front());
    void'(c.exp_code.pop_front());
    void'(c.exp_start.pop_front());
  endfunction

  // ffmpeg decodes the bytes read from channel ch's ring; each decoded frame must equal the
  // checked reconstruction of the same display position. The checked reconstructions are also
  // written, cropped and in display order, to ch<ch>_rec.yuv beside the decoder output.
  function void check_ffmpeg(int ch);
    fv_env_sb_chan c = chan(ch);
    string         s264;
    string         syuv;
    int            fd;
    fv_env_frame   order        [$];
    s264 = $sformatf("%s/ch%0d.264", work_dir, ch);
    syuv = $sformatf("%s/ch%0d_dec.yuv", work_dir, ch);
    if (c.rtl_rec.size() == 0) begin
      mismatch("ffmpeg", ch, "no checked frame to compare");
      return;
    end
    fd = $fopen(s264, "wb");
    if (fd == 0) begin
      mismatch("ffmpeg", ch, {"cannot write ", s264});
      return;
    end
    if (c.deferred) foreach (c.ok_bytes[i]) $fwrite(fd, "%c", c.ok_bytes[i]);
    else foreach (c.got_all[i]) $fwrite(fd, "%c", c.got_all[i]);
    $fclose(fd);
    if (fv_env_ffmpeg::decode(s264, syuv) != 0) begin
      mismatch("ffmpeg", ch, {"ffmpeg could not decode ", s264});
      return;
    end
    // Display order: IDR period, then POC (coding order breaks no tie: POCs differ).
    order = c.rtl_rec;
    order.sort(f) with (f.idr_period * 65536 + f.poc);
    fd = $fopen($sformatf("%s/ch%0d_rec.yuv", work_dir, ch), "wb");
    if (fd == 0) begin
      mismatch("ffmpeg", ch, "cannot write the reconstruction file");
      return;
    end
    foreach (order[i]) order[i].write_fd(fd);
    $fclose(fd);
    foreach (order[i]) begin
      fv_env_frame dec = new(order[i].width, order[i].height);
      string       first;
      int          nd;
      if (dec.read_file(syuv, i) != 0) begin
        mismatch("ffmpeg", ch, $sformatf(
                 "decoder output has %0d frames, expected %0d", i, order.size()));
        return;
      end
      nd = order[i].compare(dec, dec.width, dec.height, first);
      if (nd != 0)
        mismatch("ffmpeg", ch, $sformatf(
                 "display frame %0d (POC %0d): %0d samples differ from %s",
                 i,
                 order[i].poc,
                 nd,
                 {
                   "ffmpeg, first ", first
                 }
                 ));
    end
    begin
      fv_env_frame extra = new(order[0].width, order[0].height);
      if (extra.read_file(syuv, order.size()) == 0)
        mismatch("ffmpeg", ch, "decoder output has more frames than were coded");
    end
  endfunction

  // Nothing expected may be left over on channel ch.
  function void final_check(int ch);
    fv_env_sb_chan c = chan(ch);
    if (c.deferred) begin
      if (c.chk_pos != c.got_all.size())
        mismatch(
          "byte", ch, $sformatf(
          "%0d bytes published, %0d of them belong to completed frames", c.got_all.size(), c.chk_pos
          ));
    end else if (c.consumed != c.exp_all.size())
      mismatch("byte", ch, $sformatf(
               "%0d stream bytes read, %0d expected", c.consumed, c.exp_all.size()));
    if (c.exp_rec.size() != 0)
      mismatch("other", ch, $sformatf("%0d frames never completed", c.exp_rec.size()));
  endfunction

  function void report();
    $display("scoreboard: %0d stream bytes and %0d reconstruction samples compared",
             bytes_compared, pixels_compared);
    foreach (chans[k]) begin
      fv_env_sb_chan c = chans[k];
      $display("scoreboard: channel %0d: %0d frames expected, %0d checked (%0d %s), %0d bytes, %s",
               c.ch, c.frames_expected, c.frames_checked, c.frames_failed, "failed as expected",
               c.consumed, $sformatf("%0d wraps", c.wraps));
    end
    foreach (counts[k]) $display("scoreboard: %0d mismatches of kind %s", counts[k], k);
  endfunction

endclass

// verilog_format: off
`pragma diagnostic pop
// verilog_format: on
