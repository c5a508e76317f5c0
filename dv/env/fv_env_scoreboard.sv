// fv_env_scoreboard: end-to-end scoreboard of the top-level environment, per channel:
//  - stream: after each frame's model encode (expect_frame) the model's bytes (fvm_dpi_stream_*)
//    and slice ends join the channel's expected stream; at each publication of CH_BS_WR_PTR
//    (publish) the ring bytes RD_PTR .. WR_PTR - 1 are read from the memory model, across the
//    ring end, and compared in order; WR_PTR must lie inside the ring and on a slice end;
//  - frame end (check_frame): the descriptor's status area (doc/formats.rst, status area) and the
//    tiled reconstruction, untiled, against the model's deblocked reconstruction;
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

  // Call right after the model has coded the frame of descriptor d on channel ch.
  function void expect_frame(int ch, fv_env_desc d);
    fv_env_sb_chan c = chan(ch);
    int            n;
    int            ns;
    int            pos0;
    fv_env_frame   r;
    n    = fvm_dpi_stream_size(ch);
    ns   = fvm_dpi_slices(ch);
    pos0 = c.exp_all.size();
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
    avail  = (wr_ptr - c.rd_ptr + c.ring_size) % c.ring_size;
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
    w = word_at(store, desc_addr + fv_env_addr_t'(FV_DSC_STAT0_OFS));
    if (w[FV_DSC_DONE_BIT] != 1'b1 || w[FV_DSC_CODE_LSB+:FV_DSC_CODE_W] != 0 ||
        w[30:FV_DSC_CLIENT_LSB] != 0)
      mismatch("status", ch, $sformatf(
               "descriptor %0d: STAT0 0x%08h, expected DONE and OK", desc_idx, w));
    w = word_at(store, desc_addr + fv_env_addr_t'(FV_DSC_ERR_LO_OFS));
    if (w != 0) mismatch("status", ch, $sformatf("descriptor %0d: ERR_ADDR 0x%08h", desc_idx, w));
    w = word_at(store, desc_addr + fv_env_addr_t'(FV_DSC_BYTES_OFS));
    if (int'(w) != c.exp_bytes[0])
      mismatch("status", ch, $sformatf(
               "descriptor %0d: BYTE_COUNT %0d, expected %0d", desc_idx, w, c.exp_bytes[0]));
    w = word_at(store, desc_addr + fv_env_addr_t'(FV_DSC_STAT3_OFS));
    if (int'(w[FV_DSC_SLICES_LSB+:FV_DSC_SLICES_W]) != c.exp_slices[0] ||
        int'(w[FV_DSC_DSC_IDX_LSB+:FV_DSC_DSC_IDX_W]) != desc_idx)
      mismatch("status", ch, $sformatf(
               "descriptor %0d: STAT3 0x%08h, expected %0d slices", desc_idx, w, c.exp_slices[0]));
    if (c.ring_set) begin
      w = word_at(store, desc_addr + fv_env_addr_t'(FV_DSC_RING_END_OFS));
      if (int'(w[27:0]) != (c.ring_start + c.exp_end[0]) % c.ring_size || w[31:28] != 0)
        mismatch("status", ch, $sformatf(
                 "descriptor %0d: RING_END %0d, expected %0d",
                 desc_idx,
                 w,
                 (c.ring_start + c.exp_end[0]) % c.ring_size
                 ));
    end
    w = word_at(store, desc_addr + fv_env_addr_t'(FV_DSC_RING_END_OFS) + 4);
    if (w != 0)
      mismatch("status", ch, $sformatf("descriptor %0d: reserved word 0x%08h", desc_idx, w));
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
    void'(c.exp_bytes.pop_front());
    void'(c.exp_slices.pop_front());
    void'(c.exp_end.pop_front());
    void'(c.exp_crop_w.pop_front());
    void'(c.exp_crop_h.pop_front());
    c.frames_checked++;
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
    foreach (c.got_all[i]) $fwrite(fd, "%c", c.got_all[i]);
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
    if (c.consumed != c.exp_all.size())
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
      $display("scoreboard: channel %0d: %0d frames expected, %0d checked, %0d bytes, %0d wraps",
               c.ch, c.frames_expected, c.frames_checked, c.consumed, c.wraps);
    end
    foreach (counts[k]) $display("scoreboard: %0d mismatches of kind %s", counts[k], k);
  endfunction

endclass

// verilog_format: off
`pragma diagnostic pop
// verilog_format: on
