// fv_vlc_sb: scoreboard of the CAVLC coder. Every MB handed over is expected, in order, as a
// coded-size event (FV_RCS: tag, channel, POS, the model's macroblock_layer bits, 0 for a
// skipped MB); every row as a row record (FV_ROWR) in row-end order, after the responses of
// all its staging writes, with the expected fields; its slot then holds the 32-byte header,
// the I_PCM point table and the body of doc/formats.rst (row staging slots): the model's bits,
// zero to the end of the last beat, nothing after it. Staging writes must fall into the slot
// of a row in flight, with its channel and tag.
// +ec_corrupt_mb=<seq> flips one expected bit of that MB on purpose (the test must then fail).
class fv_vlc_sb;
  fv_vlc_row open[int];
  fv_vlc_row done_q    [$];
  fv_vlc_mbx sz_q      [$];
  fv_vlc_mem mem;
  int        seq_cnt   [8];
  int        corrupt_mb     = -1;
  int        n_mb;
  int        n_rows;
  int        n_pcm;
  int        n_carr;
  int        n_kind    [8];
  longint    n_bits;
  int        flushed;

  function new();
    void'($value$plusargs("ec_corrupt_mb=%d", corrupt_mb));
  endfunction

  local function bit in_slot(fv_vlc_row r, longint a);
    return a >= r.base && a < r.base + r.size;
  endfunction

  function void handed(fv_vlc_mbx m, longint stgb, int stgsz);
    int        key = m.t.tag * 256 + m.t.mby;
    fv_vlc_row r;
    int        mid = m.bits.size() / 2;
    if (m.t.seq == corrupt_mb && m.bits.size() > 0) m.bits[mid] = !m.bits[mid];
    if (m.t.flg[FV_MBF_ROW_FIRST]) begin
      r = new(m, stgb, stgsz);
      foreach (done_q[i]) begin
        if (done_q[i].base == r.base) fv_ut_report::error("vlc test: slot reused too early");
      end
      for (longint a = r.base; a < r.base + r.size; a++) mem.mem.delete(a);
      open[key] = r;
    end
    if (!open.exists(key)) begin
      fv_ut_report::error($sformatf("vlc test: MB %0d of a row not begun", m.t.seq));
      return;
    end
    r = open[key];
    r.mbs.push_back(m);
    sz_q.push_back(m);
    if (m.t.flg[FV_MBF_ROW_LAST]) begin
      r.finish();
      done_q.push_back(r);
      open.delete(key);
    end
  endfunction

  function void write_req(longint a, int ch, int tag, bit tagv);
    fv_vlc_row r = null;
    foreach (open[k]) if (in_slot(open[k], a)) r = open[k];
    foreach (done_q[i]) if (in_slot(done_q[i], a)) r = done_q[i];
    if (r == null) begin
      fv_ut_report::error($sformatf("vlc: staging write to %h outside every slot in use", a));
    end else if (ch != r.ch || tag != r.tag || !tagv) begin
      fv_ut_report::error(
        $sformatf("vlc: staging write to %h with channel %0d tag %0d (%0d)", a, ch, tag, tagv));
    end
  endfunction

  local function void cmp(string what, longint got, longint exp);
    if (got != exp) fv_ut_report::error($sformatf("vlc: %s = %0h, expected %0h", what, got, exp));
  endfunction

  function void size_event(logic [FV_RCS_W-1:0] d);
    fv_vlc_mbx m;
    if (sz_q.size() == 0) begin
      fv_ut_report::error("vlc: coded-size event without an MB");
      return;
    end
    m = sz_q.pop_front();
    n_mb++;
    n_kind[m.t.mbk_out]++;
    n_bits += longint'(m.bits.size());
    if (m.t.pcm) n_pcm++;
    if (m.carrier) n_carr++;
    cmp($sformatf("MB %0d RCS TAG", m.t.seq), longint'(d[FV_RCS_TAG_LSB+:FV_RCS_TAG_W]),
        longint'(m.t.tag));
    cmp($sformatf("MB %0d RCS CH", m.t.seq), longint'(d[FV_RCS_CH_LSB+:FV_RCS_CH_W]),
        longint'(m.t.tag));
    cmp($sformatf("MB %0d RCS POS", m.t.seq), longint'(d[FV_RCS_POS_LSB+:FV_RCS_POS_W]),
        longint'(m.t.pos));
    cmp($sformatf(
        "MB %0d (kind %0d pcm %0d carrier %0d) RCS BITS", m.t.seq, m.t.mbk_out, m.t.pcm, m.carrier),
        longint'(d[FV_RCS_BITS_LSB+:FV_RCS_BITS_W]), longint'(m.bits.size()));
  endfunction

  local function longint rd32(longint a);
    bit [31:0] w;
    for (int b = 0; b < 4; b++) begin
      w[8*b+:8] = mem.mem.exists(a + longint'(b)) ? mem.mem[a+longint'(b)] : 8'h00;
    end
    return longint'(w);
  endfunction

  function void row_record(logic [FV_ROWR_W-1:0] d);
    fv_vlc_row       r;
    string           id;
    longint          nbytes;
    longint          beat_end;
    int              seq;
    longint          ba;
    bit        [7:0] e;
    if (done_q.size() == 0) begin
      fv_ut_report::error("vlc: row record without a row end");
      return;
    end
    r = done_q.pop_front();
    n_rows++;
    id            = $sformatf("row (tag %0d MBY %0d)", r.tag, r.mby);
    seq           = seq_cnt[r.ch];
    seq_cnt[r.ch] = (seq_cnt[r.ch] + 1) % 65536;
    foreach (mem.pend_addr[i]) begin
      if (in_slot(r, mem.pend_addr[i])) begin
        fv_ut_report::error($sformatf("vlc: %s reported before the response of a write", id));
        break;
      end
    end
    cmp({id, " TAG"}, longint'(d[FV_ROWR_TAG_LSB+:FV_ROWR_TAG_W]), longint'(r.tag));
    cmp({id, " CH"}, longint'(d[FV_ROWR_CH_LSB+:FV_ROWR_CH_W]), longint'(r.ch));
    cmp({id, " MBY"}, longint'(d[FV_ROWR_MBY_LSB+:FV_ROWR_MBY_W]), longint'(r.mby));
    cmp({id, " STG"}, longint'(d[FV_ROWR_STG_LSB+:FV_ROWR_STG_W]), longint'(r.stg));
    cmp({id, " NBITS"}, longint'(d[FV_ROWR_NBITS_LSB+:FV_ROWR_NBITS_W]), longint'(r.body.size()));
    cmp({id, " LEAD"}, longint'(d[FV_ROWR_LEAD_LSB+:FV_ROWR_LEAD_W]), longint'(r.lead));
    cmp({id, " TRAIL"}, longint'(d[FV_ROWR_TRAIL_LSB+:FV_ROWR_TRAIL_W]), longint'(r.trail));
    cmp({id, " CARR"}, longint'(d[FV_ROWR_CARR_LSB+:FV_ROWR_CARR_W]), longint'(r.carr));
    cmp({id, " QPDP"}, longint'(d[FV_ROWR_QPDP_LSB+:FV_ROWR_QPDP_W]),
        (r.carr ? longint'(r.qpdp) : 64'd0));
    cmp({id, " PCMN"}, longint'(d[FV_ROWR_PCMN_LSB+:FV_ROWR_PCMN_W]), longint'(r.pcm_pos.size()));
    cmp({id, " QP"}, longint'(d[FV_ROWR_QP_LSB+:FV_ROWR_QP_W]), longint'(r.qp));
    cmp({id, " ENDQP"}, longint'(d[FV_ROWR_ENDQP_LSB+:FV_ROWR_ENDQP_W]), longint'(r.qp));
    cmp({id, " FLG"}, longint'(d[FV_ROWR_FLG_LSB+:FV_ROWR_FLG_W]), longint'(r.flg));
    // Slot header
    cmp({id, " BITS"}, rd32(r.base + 0), longint'(r.body.size()));
    cmp({id, " SKIP"}, rd32(r.base + 4), longint'(r.lead) + 65536 * longint'(r.trail));
    cmp({id, " MBS"}, rd32(r.base + 8),
        longint'(r.w) + 65536 * longint'(r.mby) + 16777216 * longint'(r.tag));
    cmp({id, " QPD_POS"}, rd32(r.base + 12), (r.carr ? longint'(r.qpdp) : 64'd0));
    cmp({id, " INFO"}, rd32(r.base + 16),
        longint'(r.qp) + 256 * longint'(r.qp) +
        65536 * longint'(r.carr) + 131072 * longint'(r.flg[FV_RWF_SLC_ROW0]) +
        262144 * longint'(r.flg[FV_RWF_SLC_LAST]));
    cmp({id, " SEQ"}, rd32(r.base + 20) & 64'hffff, longint'(seq));
    cmp({id, " PCMN"}, rd32(r.base + 24) & 64'hffff, longint'(r.pcm_pos.size()));
    foreach (r.pcm_pos[i]) begin
      cmp($sformatf("%s PCM_POS[%0d]", id, i), rd32(r.base + 32 + 4 * longint'(i)),
          longint'(r.pcm_pos[i]));
    end
    // Body, then zero bits to the end of the last beat, nothing written after it
    nbytes = (longint'(r.body.size()) + 64'd7) / 64'd8;
    for (int n = 0; n < int'(nbytes); n++) begin
      ba = r.base + r.bofs + longint'(n);
      e  = 8'h00;
      for (int k = 0; k < 8; k++) begin
        if (8 * n + k < r.body.size()) e[7-k] = r.body[8*n+k];
      end
      if (!mem.mem.exists(ba)) begin
        fv_ut_report::error($sformatf("vlc: %s body byte %0d not written", id, n));
        break;
      end
      if (mem.mem[ba] != e) begin
        fv_ut_report::error($sformatf("vlc: %s body byte %0d = %h, model %h", id, n, mem.mem[ba], e
                            ));
        break;
      end
    end
    beat_end = ((r.base + r.bofs + nbytes + 15) / 16) * 16;
    for (longint a = r.base + r.bofs + nbytes; a < r.base + r.size; a++) begin
      if (a < beat_end && mem.mem.exists(a) && mem.mem[a] != 0) begin
        fv_ut_report::error($sformatf("vlc: %s byte %h after the body not zero", id, a));
        break;
      end
      if (a >= beat_end && mem.mem.exists(a)) begin
        fv_ut_report::error($sformatf("vlc: %s byte %h after the last body beat written", id, a));
        break;
      end
    end
  endfunction

  function void flush();
    flushed += sz_q.size();
    open.delete();
    done_q.delete();
    sz_q.delete();
    foreach (seq_cnt[i]) seq_cnt[i] = 0;
  endfunction

  // Some MB or row of frame tag tag is still expected from the coder
  function bit tag_busy(int tag);
    foreach (sz_q[i]) if (sz_q[i].t.tag == tag) return 1;
    foreach (open[k]) if (open[k].tag == tag) return 1;
    foreach (done_q[i]) if (done_q[i].tag == tag) return 1;
    return 0;
  endfunction

  function bit empty();
    return sz_q.size() == 0 && done_q.size() == 0;
  endfunction
endclass
