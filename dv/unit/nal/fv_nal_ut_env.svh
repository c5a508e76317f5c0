// fv_nal_ut_env: the NAL packer test. Builds the channels (multi-camera: channels 0, 3 and 7
// of eight; sensor-node: both channels), their frames (I with SPS and PPS, P and B, random
// slice heights, parameter-set requests, deblocking fields, cropping, slice tables with
// STAB_N below and above the slice count) and, unless +no_abort, one frame aborted
// mid-slice on the second channel, one frame whose staging read returns SLVERR (then
// aborted; multi-camera: last channel, sensor-node: first) and, on every channel, frame 8
// with one slice's ring write answered with SLVERR (then aborted). Frames whose slices wrap
// the ring are drawn again until emulation-prevention sequences straddle the ring end. The
// first channel's reader is held until the other channels have finished, so its ring stays
// full while they pack. Runs the components once per falling edge, with a cycle watchdog and
// a report-progress watchdog;
// passes when every owed report, slot release and ring byte has come and been checked.
// +mem_stall_pct=N (default 25): the memory port's back-pressure and gap percentage;
// +sdn_ready_pct=N (default 70): the slice-done ready rate.
class fv_nal_ut_env;
  localparam longint unsigned WATCHDOG = 64'd8000000;  // cycles
  localparam longint unsigned PROGRESS = 64'd400000;  // cycles without a slice report
  localparam longint unsigned HOLD_MAX = 64'd3000000;  // cycles the first reader is held

  virtual fv_nal_if vif;
  fv_nal_ut_mem     mem;
  fv_nal_ut_drv     drv;
  fv_nal_ut_sb      sb;
  fv_nal_ut_chan    chans                                        [$];
  longint unsigned  now;
  bit               with_abort;
  int               held_ch;
  bit               others_done_in_hold;
  int               held_stalls;
  // Stimulus counts: frame types, slice heights, SPS/PPS slices, all-skipped rows, rows with
  // I_PCM points, rows of I_PCM MBs only, carrier rows.
  int               n_ft                                         [3];
  int               n_slh                                        [3];
  int               n_hdr;
  int               n_allskip;
  int               n_pcm;
  int               n_allpcm;
  int               n_carr;
  int               n_err;  // staging reads answered with SLVERR
  int               n_werr;  // ring writes answered with SLVERR

  function new(virtual fv_nal_if vif);
    this.vif   = vif;
    mem        = new(vif, this);
    drv        = new(vif);
    sb         = new(vif, mem);
    now        = 0;
    with_abort = !$test$plusargs("no_abort");
    if (!$value$plusargs("mem_stall_pct=%d", mem.stall_pct)) mem.stall_pct = 25;
    if (!$value$plusargs("sdn_ready_pct=%d", drv.sdn_ready_pct)) drv.sdn_ready_pct = 70;
    others_done_in_hold = 1'b0;
    held_stalls         = 0;
    n_ft                = '{0, 0, 0};
    n_slh               = '{0, 0, 0};
    n_hdr               = 0;
    n_allskip           = 0;
    n_pcm               = 0;
    n_allpcm            = 0;
    n_carr              = 0;
    n_err               = 0;
    n_werr              = 0;
  endfunction

  function void error(string msg);
    fv_ut_report::error(msg);
  endfunction

  // Slot of channel ch that holds a sent record of tag and contains the read (slot offset 32
  // and up); -1 after an error.
  function int slot_of_read(int ch, int tag, longint unsigned a, int n);
    fv_nal_ut_chan   c;
    longint unsigned b;
    if (ch >= UT_NUM_CH || sb.chans[ch] == null) begin
      error($sformatf("STGR read on unused channel %0d", ch));
      return -1;
    end
    c = sb.chans[ch];
    for (int s = 0; s < c.stg_cnt; s++) begin
      b = c.stgb + longint'(s) * longint'(c.stgsz);
      if (a >= b + 32 && a + longint'(n) <= b + longint'(c.stgsz)) begin
        if (c.slot_row[s] == null || !c.slot_row[s].sent)
          error($sformatf("ch %0d: STGR read at %h of slot %0d without a record", ch, a, s));
        else if (c.slot_row[s].tag != tag)
          error(
            $sformatf(
            "ch %0d: STGR read of slot %0d with tag %0d, row tag %0d", ch, s, tag, c.slot_row[s].tag
            ));
        return s;
      end
    end
    error($sformatf("ch %0d: STGR read at %h, %0d bytes, outside the slots' data", ch, a, n));
    return -1;
  endfunction

  // The error plan: the first read of a frame's row err_row returns SLVERR.
  function bit read_error(int ch, int s, bit drop);
    fv_nal_ut_row r;
    if (s < 0 || drop) return 1'b0;
    r = sb.chans[ch].slot_row[s];
    if (r == null || r.frm.err_row != r.mby || r.frm.err_done) return 1'b0;
    r.frm.err_done = 1'b1;
    r.frm.aborted  = 1'b1;
    n_err++;
    return 1'b1;
  endfunction

  // The ring-write error plan: the first ring burst of the frame's slice werr_slice (the
  // channel's slice in progress) returns SLVERR; the owed reports change with it.
  function bit write_error(int ch, int tag, longint unsigned a, bit drop);
    fv_nal_ut_chan  c;
    fv_nal_ut_frame f;
    if (drop || ch >= UT_NUM_CH || sb.chans[ch] == null) return 1'b0;
    c = sb.chans[ch];
    f = sb.tag_frame[tag];
    if (f == null || !f.with_werr || f.werr_done || c.done()) return 1'b0;
    if (c.frames[c.fi_rep] != f || c.si_rep != f.werr_slice) return 1'b0;
    if (a < c.ring_base || a >= c.ring_base + longint'(c.ring_size)) return 1'b0;
    f.werr_done = 1'b1;
    f.aborted   = 1'b1;
    f.drop_from(f.werr_slice);
    n_werr++;
    return 1'b1;
  endfunction

  function bit slot_held(int ch, int s);
    if (s < 0) return 1'b1;  // already reported
    return sb.chans[ch].slot_row[s] != null;
  endfunction

  // A BSW burst lies in the channel's ring or in the slice table of the tag's frame.
  function void check_write(int ch, int tag, longint unsigned a, int n);
    fv_nal_ut_chan  c;
    fv_nal_ut_frame f;
    if (ch >= UT_NUM_CH || sb.chans[ch] == null) begin
      error($sformatf("BSW write on unused channel %0d", ch));
      return;
    end
    c = sb.chans[ch];
    if (a >= c.ring_base && a + longint'(n) <= c.ring_base + longint'(c.ring_size)) return;
    f = sb.tag_frame[tag];
    if (f != null && f.ch == ch && a >= f.stab && a + longint'(n) <= f.stab + 16 * f.stabn) return;
    error($sformatf(
          "ch %0d tag %0d: BSW write at %h, %0d bytes, outside ring and slice table", ch, tag, a, n
          ));
  endfunction

  function fv_nal_ut_chan make_chan(int ch, int wmb, int hmb, bit cls, int ring, int nfr,
                                    int abort_fr, int err_fr);
    fv_nal_ut_chan  c;
    fv_nal_ut_frame f;
    int             fnum;
    int             body_cap;
    int             ft;
    int             pos;
    int             st;
    int             wr;
    int             straddles;
    c           = new(ch, vif, mem, drv);
    c.wmb       = wmb;
    c.hmb       = hmb;
    c.cls       = cls;
    c.stg_cnt   = $urandom_range(4, 8);
    c.stgb      = 64'h10_0000_0000 + longint'(ch) * 64'h10_0000;
    c.stgsz     = 512;
    c.ring_base = 64'h20_0000_0000 + longint'(ch) * 64'h1_0000;
    c.ring_size = ring;
    body_cap    = 8 * (c.stgsz - (32 + 16 * ((wmb + 3) / 4)));
    fnum        = 0;
    pos         = 0;
    straddles   = 0;
    for (int i = 0; i < nfr; i++) begin
      f     = new();
      f.ch  = ch;
      f.tag = -1;
      ft    = (i == 0 || i == 4) ? UT_FT_I : ((i % 2 == 1) ? UT_FT_P : UT_FT_B);
      if (i == abort_fr && ft == UT_FT_I) ft = UT_FT_P;
      f.ft  = ft;
      f.idr = (ft == UT_FT_I);
      if (f.idr) fnum = 0;
      f.hdr   = f.idr || ($urandom_range(0, 99) < 25);
      f.cls   = cls;
      f.wmb   = wmb;
      f.hmb   = hmb;
      f.cropw = 16 * wmb - 2 * $urandom_range(0, 7);
      f.croph = 16 * hmb - 2 * $urandom_range(0, 7);
      f.cqpo  = $urandom_range(0, 24) - 12;
      f.fnum  = fnum & 255;
      f.poc   = (2 * i) & 255;
      f.idrid = $urandom_range(0, 65535);
      case ($urandom_range(
        0, 4
      ))
        0:       f.level = 30;
        1:       f.level = 31;
        2:       f.level = 40;
        3:       f.level = 41;
        default: f.level = 51;
      endcase
      f.stgb  = c.stgb;
      f.stgsz = c.stgsz;
      f.slh   = cls ? $urandom_range(0, 2) : $urandom_range(0, 1);
      if (i == abort_fr) f.slh = UT_SLH_GROUP;
      f.didc      = $urandom_range(0, 2);
      f.alpha     = $urandom_range(0, 12) - 6;
      f.beta      = $urandom_range(0, 12) - 6;
      f.stab      = 64'h30_0000_0000 + longint'(ch) * 64'h10_0000 + longint'(i) * 64'h1000;
      f.didx      = $urandom_range(0, 65535);
      f.with_err  = (i == err_fr);
      f.with_werr = with_abort && (i == 8) && (i != abort_fr) && (i != err_fr);
      // Frames whose slices wrap the ring are drawn again (at most 300 times) until an
      // emulation-prevention sequence straddles the ring end, for the first two such frames.
      for (int t = 0; t < 300; t++) begin
        st = 0;
        wr = 0;
        f.gen((body_cap < 2400) ? body_cap : 2400, ring - 1, i == abort_fr);
        void'(f.place(pos, ring, st, wr));
        if (wr == 0 || st > 0 || straddles >= 2) break;
      end
      straddles += st;
      pos = f.place(pos, ring, st, wr);
      count(f);
      f.werr_slice = $urandom_range(0, f.nsl - 1);
      f.stabn      = $urandom_range(0, 99) < 70 ? f.nsl : $urandom_range(0, f.nsl + 1);
      if (ft != UT_FT_B) fnum++;
      c.frames.push_back(f);
    end
    return c;
  endfunction

  function void count(fv_nal_ut_frame f);
    n_ft[f.ft]++;
    n_slh[f.slh]++;
    if (f.hdr) n_hdr++;
    foreach (f.rows[y]) begin
      if (f.rows[y].lead >= f.wmb) n_allskip++;
      if (f.rows[y].pcm.size() > 0) n_pcm++;
      if (f.rows[y].pcm.size() == f.wmb && !f.rows[y].carr) n_allpcm++;
      if (f.rows[y].carr) n_carr++;
    end
  endfunction

  function void build();
    fv_nal_ut_chan c;
`ifdef FV_NAL_UT_SENSOR
    c = make_chan(0, $urandom_range(6, 22), $urandom_range(5, 9), 1'b1, 3072, 30, -1,
                  with_abort ? 5 : -1);
    chans.push_back(c);
    c = make_chan(1, $urandom_range(2, 22), $urandom_range(5, 9), 1'b0, 4096, 30,
                  with_abort ? 2 : -1, -1);
    chans.push_back(c);
`else
    c = make_chan(0, $urandom_range(10, 40), $urandom_range(5, 9), 1'b1, 4096, 30, -1, -1);
    chans.push_back(c);
    c = make_chan(3, $urandom_range(2, 12), $urandom_range(5, 9), 1'b0, 6144, 30,
                  with_abort ? 2 : -1, -1);
    chans.push_back(c);
    c = make_chan(7, $urandom_range(20, 40), $urandom_range(3, 6), 1'b1, 5120, 24, -1,
                  with_abort ? 3 : -1);
    chans.push_back(c);
`endif
    held_ch = chans[0].ch;
    foreach (chans[i]) begin
      c              = chans[i];
      sb.chans[c.ch] = c;
      sb.rdrs[c.ch]  = new(c.ch, vif, mem, c.ring_base, c.ring_size);
      for (int o = 0; o < c.ring_size; o++)
      mem.wr8(c.ring_base + longint'(o), byte'($urandom_range(0, 255)));
    end
    sb.rdrs[held_ch].hold = 1'b1;
  endfunction

  function bit all_done();
    foreach (chans[i]) begin
      if (!chans[i].done() || !sb.rdrs[chans[i].ch].drained() || chans[i].held != 0) return 1'b0;
    end
    return mem.rq.size() == 0 && mem.wq.size() == 0 && mem.bq.size() == 0;
  endfunction

  function bit others_done();
    foreach (chans[i]) if (chans[i].ch != held_ch && !chans[i].done()) return 1'b0;
    return 1'b1;
  endfunction

  task run();
    vif.rst_n              = 1'b0;
    vif.sch_ftab           = '0;
    vif.sch_ftab_vld       = '0;
    vif.sch_abort          = '0;
    vif.sch_reg_ch_en      = '0;
    vif.sch_reg_bs_size_wr = '0;
    vif.sch_reg_bs_rd_ptr  = '0;
    for (int ch = 0; ch < UT_NUM_CH; ch++) begin
      vif.sch_reg_stg_cnt[ch*5+:5]                         = 5'd4;
      vif.sch_reg_bs_base[ch*FV_MEM_ADDR_W+:FV_MEM_ADDR_W] = FV_MEM_ADDR_W'(64'h40_0000_0000);
      vif.sch_reg_bs_size[ch*FV_RING_W+:FV_RING_W]         = FV_RING_W'(256);
    end
    mem.reset_ports();
    drv.reset_ports();
    build();
    foreach (chans[i]) begin
      vif.sch_reg_stg_cnt[chans[i].ch*5+:5] = 5'(chans[i].stg_cnt);
      vif.sch_reg_bs_base[chans[i].ch*FV_MEM_ADDR_W+:FV_MEM_ADDR_W] =
        FV_MEM_ADDR_W'(chans[i].ring_base);
      vif.sch_reg_bs_size[chans[i].ch*FV_RING_W+:FV_RING_W] = FV_RING_W'(chans[i].ring_size);
    end
    repeat (10) @(negedge vif.clk);
    vif.rst_n = 1'b1;
    repeat (3) @(negedge vif.clk);
    foreach (chans[i]) vif.sch_reg_bs_size_wr[chans[i].ch] = 1'b1;
    @(negedge vif.clk);
    vif.sch_reg_bs_size_wr = '0;
    @(negedge vif.clk);
    foreach (chans[i]) vif.sch_reg_ch_en[chans[i].ch] = 1'b1;
    @(negedge vif.clk);
    sb.t_last_report = 0;
    while (!all_done()) begin
      @(negedge vif.clk);
      now++;
      mem.step(now);
      sb.step(now);
      foreach (chans[i]) sb.rdrs[chans[i].ch].step(now);
      foreach (chans[i]) chans[i].step(now, sb.tag_busy, sb.tag_frame);
      drv.step(now);
      if (sb.rdrs[held_ch].hold && (others_done() || now > HOLD_MAX)) begin
        others_done_in_hold   = others_done();
        held_stalls           = sb.chans[held_ch].stalls;
        sb.rdrs[held_ch].hold = 1'b0;
      end
      if (now > WATCHDOG) fv_ut_report::fail($sformatf("watchdog: %0d cycles", now));
      if (now - sb.t_last_report > PROGRESS) begin
        report_state();
        fv_ut_report::fail($sformatf("no slice report for %0d cycles at cycle %0d", PROGRESS, now));
      end
    end
    final_checks();
  endtask

  function void report_state();
    fv_nal_ut_chan c;
    foreach (chans[i]) begin
      c = chans[i];
      $display("ch %0d: frame %0d/%0d report %0d, dispatch frame %0d row %0d, held slots %0d,",
               c.ch, c.fi_rep, c.frames.size(), c.si_rep, c.fi_disp, c.next_row, c.held);
      $display("  stalls %0d, reader rd %0d wr %0d hold %0d", c.stalls, sb.rdrs[c.ch].rd,
               sb.rdrs[c.ch].wr, sb.rdrs[c.ch].hold);
    end
  endfunction

  function void final_checks();
    longint unsigned bytes;
    int              wraps;
    int              straddle;
    string           s;
    bytes    = 0;
    wraps    = 0;
    straddle = 0;
    if (!others_done_in_hold)
      fv_ut_report::error($sformatf(
                          "the other channels did not finish while ring %0d was held", held_ch));
    if (held_stalls == 0)
      fv_ut_report::error($sformatf("ring %0d held but its channel never waited for space", held_ch
                          ));
    if (with_abort && sb.dropped == 0) fv_ut_report::error("no dropped slice reported");
    if (with_abort && n_err == 0) fv_ut_report::error("no staging read error returned");
    if (with_abort && n_werr == 0) fv_ut_report::error("no ring write error returned");
    foreach (chans[i]) begin
      bytes += sb.rdrs[chans[i].ch].checked;
      wraps += sb.rdrs[chans[i].ch].wraps;
      straddle += sb.rdrs[chans[i].ch].ep_straddle;
    end
    if (drv.q.size() != 0) fv_ut_report::error("records left unsent");
    if (wraps == 0) fv_ut_report::error("no ring wrapped");
    if (straddle == 0) fv_ut_report::error("no emulation-prevention sequence across a ring end");
    for (int i = 0; i < 3; i++) begin
      if (n_ft[i] == 0) fv_ut_report::error($sformatf("no frame of type %0d", i));
      if (n_slh[i] == 0) fv_ut_report::error($sformatf("no frame of slice height %0d", i));
    end
    if (n_hdr == 0 || n_allskip == 0 || n_pcm == 0 || n_allpcm == 0 || n_carr == 0)
      fv_ut_report::error($sformatf(
                          "stimulus lacks a kind: SPS/PPS %0d, all-skipped %0d, %s",
                          n_hdr,
                          n_allskip,
                          $sformatf(
                            "I_PCM %0d, all I_PCM %0d, carrier %0d", n_pcm, n_allpcm, n_carr
                          )
                          ));
    s = $sformatf(
      "cycles %0d, slices published %0d, dropped reports %0d, table records %0d, ",
      now,
      sb.published,
      sb.dropped,
      sb.records
    );
    s = {s, $sformatf("ring bytes checked %0d, ring wraps %0d, ", bytes, wraps)};
    s = {s, $sformatf("00 00 03 across the ring end %0d, rows %0d, ", straddle, drv.sent)};
    s = {
      s,
      $sformatf(
        "stalls of held channel %0d; frames I/P/B %0d/%0d/%0d, ",
        held_stalls,
        n_ft[0],
        n_ft[1],
        n_ft[2]
      )
    };
    s = {
      s,
      $sformatf(
        "frames with row/group/frame slices %0d/%0d/%0d, SPS/PPS %0d, ",
        n_slh[0],
        n_slh[1],
        n_slh[2],
        n_hdr
      )
    };
    s = {
      s,
      $sformatf(
        "all-skipped rows %0d, I_PCM rows %0d, all-I_PCM rows %0d", n_allskip, n_pcm, n_allpcm
      )
    };
    s = {s, $sformatf(", read errors %0d, ring write errors %0d", n_err, n_werr)};
    fv_ut_report::finish(s);
  endfunction
endclass
