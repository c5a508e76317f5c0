// fv_vlc_pack_sb: scoreboard of the bit packer. Rows are reported in row-end order, each after
// every write of its slot has its response; the slot then holds the body (the model's bits of
// the row's data pairs, MSB first from the body offset, zero to the end of the last beat,
// nothing after it), the I_PCM point table and the 32-byte header of doc/formats.rst (row
// staging slots), and the row record repeats the header's values. An overflowing row writes
// nothing past its slot and is reported with OVF. MB sizes come in MB-end order.
// NAL path: each checked row's staged body (read from the slot, as the packer reads it) with
// rbsp_trailing_bits becomes one NAL unit (a random header byte) at the input of fv_nal_ep;
// one to several NAL units form one slice of fv_nal_ring on one of three channels. The bytes
// that software reads from each channel's ring, in order across the ring wrap, must equal the
// reference model's NAL writer output (start codes, header bytes, emulation prevention) for
// the row's expected body bits; each slice-done record must give the channel, frame tag and
// the offset after the slice, in slice order, after the responses of all its bursts; no byte
// may be written into the ring's unread part.
// With +nal_hdr, each NAL unit is instead a slice: fv_nal_hdr's slice header (random fields)
// with the row's staged body as slice data and rbsp_slice_trailing_bits, after fv_nal_hdr's
// SPS and PPS in a third of the slices, each slice on its own; expected from the model's
// header writer (SPS, PPS, slice header) with the row's expected body bits.
// +ec_corrupt_row=<seq> flips one expected body bit of that row on purpose (the test must
// then fail), which shows that the comparison can fail; +ec_corrupt_nal=<n> flips one
// expected byte of the n-th NAL unit's model output (the NAL path comparison must then fail).
class fv_vlc_pack_sb;
  fv_vlc_pack_row active           [$];
  fv_vlc_pack_row done_q           [$];
  int             outstanding[int];
  int             mb_bits_q        [$];
  int             mb_arg_q         [$];
  int             corrupt_row           = -1;
  int             rows;
  int             ovf_rows;
  int             ovf_events;
  int             exp_ovf_events;
  int             sizes;
  longint         body_bits;
  fv_vlc_pack_mem mem;
  // Header mode: one request set for fv_nal_hdr per slice
  typedef struct packed {
    bit        ps;        // SPS and PPS before the slice
    bit [7:0]  level;
    bit [7:0]  wm1;
    bit [7:0]  hm1;
    bit [12:0] cropw;
    bit [11:0] croph;
    bit [4:0]  cqpo;
    bit [15:0] first_mb;
    bit [1:0]  ftype;
    bit        idr;
    bit [7:0]  fnum;
    bit [15:0] idr_id;
    bit [7:0]  poc;
    bit [5:0]  qp;
    bit [1:0]  didc;
    bit [3:0]  alpha;
    bit [3:0]  beta;
  } hdr_job_t;
  bit       hdr_mode;
  hdr_job_t job_q      [$];
  bit       job_bits_q [$];  // slice data bits of the jobs, as staged
  int       job_nbits_q[$];
  // NAL path: three ring channels
  localparam int RING_N = 3;
  longint ring_base[RING_N];
  int ring_size[RING_N];
  bit [9:0] nal_in_q[$];  // {first, last of slice, byte}, of closed slices
  int st_ch_q[$];  // slice starts in order: channel, frame tag
  int st_ftag_q[$];
  int sdn_ch_q[$];  // expected slice-done records in order
  int sdn_ftag_q[$];
  int sdn_wp_q[$];
  bit [7:0] exp_q[RING_N][$];  // model bytes each reader has still to see
  int wp[RING_N];  // expected offset after the last expected slice
  int corrupt_nal = -1;
  int nals;
  int slices;
  int slices_done;
  int nal_bytes;
  int stalls;
  local bit [9:0] grp_q[$];  // bytes of the slice being formed
  local int grp_ch = -1;
  local int grp_ftag;
  local int grp_len;

  function new();
    void'($value$plusargs("ec_corrupt_row=%d", corrupt_row));
    void'($value$plusargs("ec_corrupt_nal=%d", corrupt_nal));
    hdr_mode = $test$plusargs("nal_hdr");
    for (int c = 0; c < RING_N; c++) begin
      ring_base[c] = 64'h40_0000_0000 + 64'(c) * 64'h10_0000;
      ring_size[c] = 4096 + 512 * c;
    end
  endfunction

  function void row_started(fv_vlc_pack_row r);
    if (r.seq == corrupt_row && r.body.size() > 0) begin
      int mid = r.body.size() / 2;
      r.body[mid] ^= 1;
    end
    active.push_back(r);
    outstanding[r.seq] = 0;
    for (longint a = r.base; a < r.base + longint'(r.size); a++) mem.mem.delete(a);
  endfunction

  // MB m of row r goes into the pair stream: its size event is expected in this order
  function void mb_scheduled(fv_vlc_pack_row r, int m);
    mb_bits_q.push_back(r.mb_bits[m]);
    mb_arg_q.push_back(r.mb_arg[m]);
  endfunction

  function void row_ended(fv_vlc_pack_row r);
    done_q.push_back(r);
    if (r.ovf) exp_ovf_events++;
  endfunction

  local function fv_vlc_pack_row row_of(longint a);
    foreach (active[i]) begin
      if (a >= active[i].base && a < active[i].base + longint'(active[i].size)) return active[i];
    end
    return null;
  endfunction

  function void write_issued(longint a);
    fv_vlc_pack_row r = row_of(a);
    if (r == null) fv_ut_report::error($sformatf("pack: write to %h outside every slot in use", a));
    else outstanding[r.seq]++;
  endfunction

  function void byte_written(longint a);
    if (row_of(a) == null)
      fv_ut_report::error($sformatf("pack: byte %h written outside its slot", a));
  endfunction

  function void write_done(longint a);
    fv_vlc_pack_row r = row_of(a);
    if (r != null) outstanding[r.seq]--;
  endfunction

  function void mb_size(int bits, int arg);
    if (mb_bits_q.size() == 0) begin
      fv_ut_report::error("pack: MB size event without an MB end");
      return;
    end
    sizes++;
    if (bits != mb_bits_q[0] || arg != mb_arg_q[0]) begin
      fv_ut_report::error(
        $sformatf(
        "pack: MB size %0d arg %h, expected %0d arg %h", bits, arg, mb_bits_q[0], mb_arg_q[0]));
    end
    void'(mb_bits_q.pop_front());
    void'(mb_arg_q.pop_front());
  endfunction

  local function longint rd32(longint a);
    bit [31:0] w;
    for (int b = 0; b < 4; b++)
    w[8*b+:8] = mem.mem.exists(a + longint'(b)) ? mem.mem[a+longint'(b)] : 8'h00;
    return longint'(w);
  endfunction

  local function void cmp(fv_vlc_pack_row r, string what, longint got, longint exp);
    if (got != exp) begin
      fv_ut_report::error($sformatf("pack: row %0d: %s = %0h, expected %0h", r.seq, what, got, exp
                          ));
    end
  endfunction

  function void check_rd(virtual fv_vlc_pack_if vif);
    fv_vlc_pack_row r;
    longint         nbytes;
    int             nbi;
    int             ni;
    longint         last_beat_end;
    if (done_q.size() == 0) begin
      fv_ut_report::error("pack: row record without a row end");
      return;
    end
    r = done_q.pop_front();
    rows++;
    if (outstanding[r.seq] != 0) begin
      fv_ut_report::error(
        $sformatf(
        "pack: row %0d reported with %0d writes without response", r.seq, outstanding[r.seq]));
    end
    cmp(r, "rd ch", longint'(vif.rd_ch), longint'(r.ch));
    cmp(r, "rd ftag", longint'(vif.rd_ftag), longint'(r.ftag));
    cmp(r, "rd mby", longint'(vif.rd_mby), longint'(r.mby));
    cmp(r, "rd slot", longint'(vif.rd_slot), longint'(r.slot));
    cmp(r, "rd ovf", longint'(vif.rd_ovf), longint'(r.ovf));
    // fv_vlc sets FV_RWF_OVF of the row record from rd_ovf; rd_flg repeats the row-end flags
    cmp(r, "rd flg", longint'({vif.rd_ovf, vif.rd_flg[3:0]}), longint'({r.ovf, r.flg[3:0]}));
    cmp(r, "rd lead", longint'(vif.rd_lead), longint'(r.lead));
    cmp(r, "rd trail", longint'(vif.rd_trail), longint'(r.trail));
    cmp(r, "rd qpdv", longint'(vif.rd_qpdv), longint'(r.carrier));
    cmp(r, "rd qp", longint'(vif.rd_qp), longint'(r.qp));
    cmp(r, "rd endqp", longint'(vif.rd_endqp), longint'(r.qp));
    if (r.ovf) begin
      ovf_rows++;
    end else begin
      cmp(r, "rd nbits", longint'(vif.rd_nbits), longint'(r.body.size()));
      cmp(r, "rd qpdp", longint'(vif.rd_qpdp), longint'(r.carrier ? r.qpd_pos : 0));
      cmp(r, "rd pcmn", longint'(vif.rd_pcmn), longint'(r.pcm_pos.size()));
      // Header (doc/formats.rst, row staging slots)
      cmp(r, "BITS", longint'(rd32(r.base + 0)), longint'(r.body.size()));
      cmp(r, "SKIP", longint'(rd32(r.base + 4)), longint'(r.lead + 65536 * r.trail));
      cmp(r, "MBS", longint'(rd32(r.base + 8)),
          longint'(r.mbcnt + 65536 * r.mby + 16777216 * r.ftag));
      cmp(r, "QPD_POS", longint'(rd32(r.base + 12)), longint'(r.carrier ? r.qpd_pos : 0));
      cmp(r, "INFO", longint'(rd32(r.base + 16)),
          longint'(r.qp + 256 * r.qp + 65536 * r.carrier + 131072 * r.flg[0] + 262144 * r.flg[1]));
      cmp(r, "SEQ", longint'(rd32(r.base + 20) & 64'hffff), longint'(r.rseq));
      cmp(r, "PCMN", longint'(rd32(r.base + 24) & 64'hffff), longint'(r.pcm_pos.size()));
      foreach (r.pcm_pos[i])
      cmp(r, $sformatf("PCM_POS[%0d]", i), longint'(rd32(r.base + longint'(32 + 4 * i))),
          longint'(r.pcm_pos[i]));
    end
    // Body: every complete body byte inside the slot, then zero bits to the end of the beat
    nbi    = (r.body.size() + 7) / 8;
    nbytes = longint'(nbi);
    for (longint n = 0; n < nbytes && r.bofs + n < r.size; n++) begin
      longint       a = r.base + r.bofs + n;
      bit     [7:0] e = 0;
      ni = int'(n);
      for (int k = 0; k < 8; k++) if (8 * ni + k < r.body.size()) e[7-k] = r.body[8*ni+k];
      if (!mem.mem.exists(a)) begin
        fv_ut_report::error($sformatf("pack: row %0d body byte %0d not written", r.seq, n));
        break;
      end else if (mem.mem[a] != e) begin
        fv_ut_report::error($sformatf(
                            "pack: row %0d body byte %0d = %h, model %h", r.seq, n, mem.mem[a], e));
        $display(
          "DEBUG row %0d ctx %0d base %h bofs %0d size %0d bits %0d pcm %0d carrier %0d qpd %0d",
          r.seq, r.ctx, r.base, r.bofs, r.size, r.body.size(), r.pcm_pos.size(), r.carrier,
          r.qpd_pos);
        foreach (r.mbs[m])
        foreach (r.mbs[m][i])
        if (m < 2 && i < 6)
          $display(
            "DEBUG  mb %0d pair %0d cmd %0d len %0d code %h",
            m,
            i,
            r.mbs[m][i].cmd,
            r.mbs[m][i].len,
            r.mbs[m][i].code
          );
        break;
      end
    end
    body_bits += longint'(r.body.size());
    if (!r.ovf && hdr_mode) make_slice(r);
    else if (!r.ovf) make_nal(r);
    last_beat_end = ((r.base + r.bofs + nbytes + 15) / 16) * 16;
    for (longint a = r.base + r.bofs + nbytes; a < r.base + r.size; a++) begin
      if (a < last_beat_end && mem.mem.exists(a) && mem.mem[a] != 0) begin
        fv_ut_report::error($sformatf("pack: row %0d byte %h after the body not zero", r.seq, a));
        break;
      end
      if (a >= last_beat_end && mem.mem.exists(a)) begin
        fv_ut_report::error($sformatf(
                            "pack: row %0d byte %h after the last body beat written", r.seq, a));
        break;
      end
    end
    foreach (active[i]) begin
      if (active[i] == r) begin
        active.delete(i);
        break;
      end
    end
  endfunction

  // One NAL unit of row r: input bytes from the slot as written, expected bytes from the model
  local function void make_nal(fv_vlc_pack_row r);
    bit     [7:0] hdr_tab                            [5] = '{8'h67, 8'h68, 8'h65, 8'h41, 8'h01};
    bit     [7:0] hb = hdr_tab[$urandom_range(0, 4)];
    int           nb = r.body.size();
    int           n;
    int           ch;
    bit     [7:0] b;
    longint       a = r.base + r.bofs;
    if (grp_ch < 0) begin
      grp_ch   = r.ch % RING_N;
      grp_ftag = r.ftag;
      grp_len  = 0;
    end
    ch = grp_ch;
    grp_q.push_back({1'b1, 1'b0, hb});
    for (int i = 0; i <= nb / 8; i++) begin
      b = (i < (nb + 7) / 8 && mem.mem.exists(a + longint'(i))) ? mem.mem[a+longint'(i)] : 8'h00;
      if (i == nb / 8) b[7-nb%8] = 1'b1;  // rbsp_stop_one_bit, then zero bits
      grp_q.push_back({1'b0, 1'b0, b});
    end
    ecut_nal_clear();
    for (int i = 0; i < nb; i += 8) begin
      int k = nb - i < 8 ? nb - i : 8;
      int v = 0;
      for (int j = 0; j < k; j++) v = 2 * v + int'(r.body[i+j]);
      ecut_nal_put(k, v);
    end
    n = ecut_nal_write(int'(hb[6:5]), int'(hb[4:0]));
    push_model(ch, n);
    grp_len += n;
    // The slice ends here at random, and always before it could outgrow the ring
    if (grp_len > 1024 || $urandom_range(0, 99) < 60) close_slice();
  endfunction

  local function void push_model(int ch, int n);
    bit [7:0] b;
    for (int i = 0; i < n; i++) begin
      b = 8'(ecut_nal_byte(i));
      if (nals == corrupt_nal && i == n / 2) b = ~b;
      exp_q[ch].push_back(b);
    end
    nals++;
    nal_bytes += n;
  endfunction

  // Header mode: one slice of row r (SPS and PPS before it at random); fv_vlc_pack_drv runs
  // the header requests and forms the input bytes, the model gives the expected bytes
  local function void make_slice(fv_vlc_pack_row r);
    hdr_job_t       j;
    int             ch = r.ch % RING_N;
    int             nb = r.body.size();
    int             len = 0;
    int             n;
    longint         a = r.base + r.bofs;
    bit       [7:0] b;
    j.ps       = $urandom_range(0, 2) == 0;
    j.level    = 8'($urandom_range(0, 3) == 0 ? $urandom_range(0, 255) : $urandom_range(30, 52));
    j.wm1      = 8'($urandom_range(0, 255));
    j.hm1      = 8'($urandom_range(0, 143));
    // visible size: up to 14 pixels less than the coded size (frame cropping)
    j.cropw    = 13'(16 * (int'(j.wm1) + 1) - 2 * $urandom_range(0, 7));
    j.croph    = 12'(16 * (int'(j.hm1) + 1) - 2 * $urandom_range(0, 7));
    j.cqpo     = 5'($urandom_range(0, 24) - 12);
    j.first_mb = 16'($urandom_range(0, (int'(j.wm1) + 1) * (int'(j.hm1) + 1) - 1));
    j.ftype    = 2'($urandom_range(0, 2));
    // I slices: three in four IDR, the others non-IDR reference slices (nal_ref_idc 2)
    j.idr      = (j.ftype == 2'd0) && ($urandom_range(0, 3) != 0);
    j.fnum     = 8'($urandom);
    j.idr_id   = 16'($urandom);
    j.poc      = 8'($urandom);
    j.qp       = 6'($urandom_range(0, 51));
    j.didc     = 2'($urandom_range(0, 2));
    j.alpha    = 4'($urandom_range(0, 12) - 6);
    j.beta     = 4'($urandom_range(0, 12) - 6);
    job_q.push_back(j);
    for (int i = 0; i < nb; i++) begin
      b = mem.mem.exists(a + longint'(i) / 8) ? mem.mem[a+longint'(i) / 8] : 8'h00;
      job_bits_q.push_back(b[7-i%8]);
    end
    job_nbits_q.push_back(nb);
    if (j.ps) begin
      n = ecut_nal_sps(int'(j.level), int'(j.cropw), int'(j.croph));
      push_model(ch, n);
      len += n;
      n = ecut_nal_pps(int'($signed(j.cqpo)));
      push_model(ch, n);
      len += n;
    end
    ecut_nal_clear();
    for (int i = 0; i < nb; i += 8) begin
      int k = nb - i < 8 ? nb - i : 8;
      int v = 0;
      for (int q = 0; q < k; q++) v = 2 * v + int'(r.body[i+q]);
      ecut_nal_put(k, v);
    end
    n = ecut_nal_slice(
      int'(j.first_mb),
      int'(j.ftype),
      int'(j.idr),
      int'(j.fnum),
      int'(j.idr_id),
      int'(j.poc),
      int'(j.qp),
      int'(j.didc),
      int'($signed(
        j.alpha
      )),
      int'($signed(
        j.beta))
    );
    push_model(ch, n);
    len += n;
    st_ch_q.push_back(ch);
    st_ftag_q.push_back(r.ftag);
    sdn_ch_q.push_back(ch);
    sdn_ftag_q.push_back(r.ftag);
    wp[ch] = (wp[ch] + len) % ring_size[ch];
    sdn_wp_q.push_back(wp[ch]);
    slices++;
  endfunction

  // Ends the slice being formed: its bytes go to the NAL driver
  function void close_slice();
    if (grp_ch < 0) return;
    grp_q[$][8] = 1'b1;
    foreach (grp_q[i]) nal_in_q.push_back(grp_q[i]);
    grp_q.delete();
    st_ch_q.push_back(grp_ch);
    st_ftag_q.push_back(grp_ftag);
    sdn_ch_q.push_back(grp_ch);
    sdn_ftag_q.push_back(grp_ftag);
    wp[grp_ch] = (wp[grp_ch] + grp_len) % ring_size[grp_ch];
    sdn_wp_q.push_back(wp[grp_ch]);
    slices++;
    grp_ch = -1;
  endfunction

  // Slice-done record of the ring; pend: bursts without response
  function void slice_done(int ch, int ftag, int wptr, int pend);
    if (sdn_ch_q.size() == 0) begin
      fv_ut_report::error("ring: slice done without a slice");
      return;
    end
    slices_done++;
    if (pend != 0)
      fv_ut_report::error($sformatf("ring: slice done with %0d bursts unanswered", pend));
    if (ch != sdn_ch_q[0] || ftag != sdn_ftag_q[0] || wptr != sdn_wp_q[0]) begin
      fv_ut_report::error($sformatf(
                          "ring: slice done ch %0d tag %0d wptr %0d, expected %0d %0d %0d",
                          ch,
                          ftag,
                          wptr,
                          sdn_ch_q[0],
                          sdn_ftag_q[0],
                          sdn_wp_q[0]
                          ));
    end
    void'(sdn_ch_q.pop_front());
    void'(sdn_ftag_q.pop_front());
    void'(sdn_wp_q.pop_front());
  endfunction

  function bit nal_idle();
    if (grp_q.size() != 0 || nal_in_q.size() != 0 || sdn_ch_q.size() != 0) return 0;
    if (job_q.size() != 0) return 0;
    for (int c = 0; c < RING_N; c++) if (exp_q[c].size() != 0) return 0;
    return 1;
  endfunction

  function void flush();
    active.delete();
    done_q.delete();
    outstanding.delete();
    mb_bits_q.delete();
    mb_arg_q.delete();
    exp_ovf_events = ovf_events;
    nal_in_q.delete();
    job_q.delete();
    job_bits_q.delete();
    job_nbits_q.delete();
    st_ch_q.delete();
    st_ftag_q.delete();
    sdn_ch_q.delete();
    sdn_ftag_q.delete();
    sdn_wp_q.delete();
    grp_q.delete();
    grp_ch = -1;
    for (int c = 0; c < RING_N; c++) begin
      exp_q[c].delete();
      wp[c] = 0;
    end
  endfunction
endclass
