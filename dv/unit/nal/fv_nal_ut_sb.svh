// fv_nal_ut_sb: scoreboard of the packer's reports. Slot releases (nal_sch_free): per channel
// in slot order, only of slots whose record was sent. Slice-done records (nal_sch_sdn) per
// channel in slice order: TAG, RLAST and ABT as owed; for a published slice WPTR = the
// previous WR_PTR plus the slice's expected length modulo the ring size, and, for k < STAB_N,
// the slice-table record at STAB + 16 k (doc/formats.rst, slice table) already in memory; a
// dropped slice leaves its record untouched. The published bytes go to the channel's reader.
// Stall events (nal_sch_stall) counted per channel. A frame's tag is retired after its RLAST
// report. With an abort plan, sch_abort is set at the release of the open slice's first row;
// with an overflow plan at the release of the overflowed row.
class fv_nal_ut_sb;
  virtual fv_nal_if vif;
  fv_nal_ut_mem     mem;
  fv_nal_ut_chan    chans         [UT_NUM_CH];
  fv_nal_ut_rdr     rdrs          [UT_NUM_CH];
  bit               tag_busy      [ FV_TAG_N];
  fv_nal_ut_frame   tag_frame     [ FV_TAG_N];
  int               reports;
  int               published;
  int               dropped;
  int               records;
  longint unsigned  t_last_report;

  function new(virtual fv_nal_if vif, fv_nal_ut_mem mem);
    this.vif      = vif;
    this.mem      = mem;
    reports       = 0;
    published     = 0;
    dropped       = 0;
    records       = 0;
    t_last_report = 0;
  endfunction

  function int unsigned rd32(longint unsigned a);
    int unsigned v;
    v = 0;
    for (int i = 0; i < 4; i++) v |= int'(mem.rd8(a + longint'(i))) << (8 * i);
    return v;
  endfunction

  function void on_free(int ch, int slot);
    fv_nal_ut_chan c;
    fv_nal_ut_row  r;
    if (ch >= UT_NUM_CH || chans[ch] == null) begin
      fv_ut_report::error($sformatf("slot release on unused channel %0d", ch));
      return;
    end
    c = chans[ch];
    r = c.slot_row[slot];
    if (slot != c.stg_rd) begin
      fv_ut_report::error(
        $sformatf("ch %0d: slot %0d released, expected slot %0d (slot order)", ch, slot, c.stg_rd));
    end
    if (r == null || !r.sent) begin
      fv_ut_report::error($sformatf("ch %0d: slot %0d released without a record", ch, slot));
      return;
    end
    c.slot_row[slot] = null;
    c.held--;
    c.rows_freed++;
    c.stg_rd = (slot + 1) % c.stg_cnt;
    if (r.frm.abort_row >= 0 && r.mby == r.frm.abort_row - 1 && !r.frm.aborted) begin
      vif.sch_abort[r.frm.tag] = 1'b1;
      r.frm.aborted            = 1'b1;
    end
    if (r.ovf && !r.frm.aborted) begin
      vif.sch_abort[r.frm.tag] = 1'b1;
      r.frm.aborted            = 1'b1;
    end
  endfunction

  function void check_record(fv_nal_ut_frame f, fv_nal_ut_slice s, int ofs);
    longint unsigned a;
    int unsigned     w [4];
    int unsigned     e [4];
    a = f.stab + longint'(16 * s.k);
    for (int i = 0; i < 4; i++) w[i] = rd32(a + 4 * i);
    e[0] = ofs;
    e[1] = s.bytes.size();
    e[2] = (s.y0 * f.wmb) | ((f.wmb * s.rows) << 16);
    e[3] = s.qp | (int'(s.sps_pps) << 8) | (int'(s.last) << 9) | ((f.didx % 65536) << 16);
    for (int i = 0; i < 4; i++)
    if (w[i] != e[i])
      fv_ut_report::error($sformatf(
                          "ch %0d frame tag %0d slice %0d: table word %0d is %h, expected %h",
                          f.ch,
                          f.tag,
                          s.k,
                          i,
                          w[i],
                          e[i]
                          ));
    records++;
  endfunction

  function bit untouched(fv_nal_ut_frame f, int k);
    int o;
    for (int i = 0; i < 16; i++) begin
      o = 16 * k + i;
      if (mem.rd8(f.stab + longint'(o)) != 8'hee) return 1'b0;
    end
    return 1'b1;
  endfunction

  function void on_sdn(bit [FV_SDN_W-1:0] d, longint unsigned now);
    int             ch;
    int             tag;
    int             wptr;
    bit             rlast;
    bit             abt;
    int             exp_w;
    fv_nal_ut_chan  c;
    fv_nal_ut_slice s;
    fv_nal_ut_frame f;
    ch    = int'(d[FV_SDN_CH_LSB+:FV_SDN_CH_W]);
    tag   = int'(d[FV_SDN_TAG_LSB+:FV_SDN_TAG_W]);
    wptr  = int'(d[FV_SDN_WPTR_LSB+:FV_SDN_WPTR_W]);
    rlast = d[FV_SDN_RLAST_LSB];
    abt   = d[FV_SDN_ABT_LSB];
    reports++;
    t_last_report = now;
    if (ch >= UT_NUM_CH || chans[ch] == null || chans[ch].done()) begin
      fv_ut_report::error($sformatf("slice done on ch %0d not owed", ch));
      return;
    end
    c = chans[ch];
    f = c.frames[c.fi_rep];
    s = c.next_report();
    if (tag != f.tag || rlast != s.rlast || abt != s.dropped)
      fv_ut_report::error($sformatf(
                          "ch %0d slice %0d of frame tag %0d: report TAG %0d %s",
                          ch,
                          s.k,
                          f.tag,
                          tag,
                          $sformatf(
                            "RLAST %0d ABT %0d, expected RLAST %0d ABT %0d",
                            rlast,
                            abt,
                            s.rlast,
                            s.dropped
                          )
                          ));
    if (!abt && !s.dropped) begin
      exp_w = (c.wp + s.bytes.size()) % c.ring_size;
      if (wptr != exp_w)
        fv_ut_report::error($sformatf(
                            "ch %0d slice %0d: WPTR %0d, expected %0d (from %0d plus %0d bytes)",
                            ch,
                            s.k,
                            wptr,
                            exp_w,
                            c.wp,
                            s.bytes.size()
                            ));
      if (s.k < f.stabn) check_record(f, s, c.wp);
      rdrs[ch].publish(s.bytes, exp_w);
      c.wp = exp_w;
      c.slices++;
      published++;
    end else begin
      if (wptr >= c.ring_size)
        fv_ut_report::error($sformatf("ch %0d: WPTR %0d outside the ring", ch, wptr));
      if (!s.run_end && s.k < f.stabn && !untouched(f, s.k))
        fv_ut_report::error($sformatf("ch %0d dropped slice %0d has a slice-table record", ch, s.k
                            ));
      dropped++;
    end
    // Records beyond STAB_N are never written.
    if (s.rlast)
      for (int k = f.stabn; k < f.nsl; k++)
      if (!untouched(f, k))
        fv_ut_report::error($sformatf(
                            "ch %0d: slice-table record %0d past STAB_N %0d", ch, k, f.stabn));
    c.advance_report();
    if (rlast) begin
      vif.sch_ftab_vld[tag] = 1'b0;
      vif.sch_abort[tag]    = 1'b0;
      tag_busy[tag]         = 1'b0;
      f.tag                 = -2;
    end
  endfunction

  function void step(longint unsigned now);
    if (vif.free_q) on_free(int'(vif.free_ch_q), int'(vif.free_slot_q));
    if (vif.sdn_fire_q) on_sdn(vif.sdn_data_q, now);
    if (vif.stall_q) begin
      if (int'(vif.stall_ch_q) >= UT_NUM_CH || chans[vif.stall_ch_q] == null)
        fv_ut_report::error($sformatf("stall event on unused channel %0d", vif.stall_ch_q));
      else chans[vif.stall_ch_q].stalls++;
    end
  endfunction
endclass
