// fv_vlc_pack_sb: scoreboard of the bit packer. Rows are reported in row-end order, each after
// every write of its slot has its response; the slot then holds the body (the model's bits of
// the row's data pairs, MSB first from the body offset, zero to the end of the last beat,
// nothing after it), the I_PCM point table and the 32-byte header of doc/formats.rst (row
// staging slots), and the row record repeats the header's values. An overflowing row writes
// nothing past its slot and is reported with OVF. MB sizes come in MB-end order.
// +ec_corrupt_row=<seq> flips one expected body bit of that row on purpose (the test must
// then fail), which shows that the comparison can fail.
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

  function new();
    void'($value$plusargs("ec_corrupt_row=%d", corrupt_row));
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

  function void flush();
    active.delete();
    done_q.delete();
    outstanding.delete();
    mb_bits_q.delete();
    mb_arg_q.delete();
    exp_ovf_events = ovf_events;
  endfunction
endclass
