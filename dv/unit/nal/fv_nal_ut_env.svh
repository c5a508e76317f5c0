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
// +sdn_ready_pct=N (default 70): the slice-done ready rate. Phases of their own tests:
// +decerr: the error responses are DECERR instead of SLVERR;
// +ovf: on the last channel, frame 6 (group slices) has one row that overflowed its slot
//   (RWF_OVF), not the first of its slice, the frame aborted by sch only after the packer has
//   released that row; +ovf_first: the same with the first row of a one-row slice that is not
//   the frame's last;
// +en_rise: the last channel is disabled and enabled again (CH_CTRL.EN rise, idle channel as
//   software does it) before its frames 8 and 16, with a new CH_STG_SLOT_CNT each time, the
//   slot counter away from 0 before each rise, and before frame 16 a CH_BS_SIZE write (WPTR
//   back to 0);
// +reset_mid: rst_n asserted once at a random cycle while a staging read and a ring write are
//   outstanding, then new channels and frames from a fresh start, all of them checked;
// +wrap_bins: smaller rings and frames drawn again until the ring end has fallen after every
//   byte position of a start code (1, 2, 3) and of an emulation-prevention sequence 00 00 03 xx
//   (1, 2, 3), counted at the reader on the real ring offsets (each position must be hit);
// +tput: no back-pressure anywhere (memory, slice-done ready, readers without pauses, no held
//   ring, 16 staging slots, records at once, no aborts); prints ring write beats per cycle
//   within the ring slices and sustained (from each slice's fifth beat, slices of 64 beats and
//   more); with +tput_target the sustained figure must reach one beat per cycle (doc/ec.rst);
// +ring_fill: while the first channel's reader is held, its ring must fill to less than one
//   beat of free space (a slice suspended at a full ring, not refused at admission);
// +rec_abort: on every channel, frames 12 and 20 are aborted at the request of one slice's
//   slice-table record write (FV_MRSP_DROP): that slice must be reported dropped, its record
//   untouched, and the channel's next slice written where it started;
// +ring_abort: the second channel's ring is 512 bytes and its frame 14 has a first slice of at
//   least twice the ring; the frame is aborted 0 to 200 cycles after that slice's ring-writer
//   stall (a stall event with beats of the slice written); the slice must be reported dropped
//   within the packer's part of the ABORT_DONE bound (doc/ec.rst, abort), the other channels
//   must then complete.
class fv_nal_ut_env;
  localparam longint unsigned WATCHDOG = 64'd8000000;  // cycles
  localparam longint unsigned PROGRESS = 64'd400000;  // cycles without a slice report
  localparam longint unsigned HOLD_MAX = 64'd3000000;  // cycles the first reader is held

  virtual fv_nal_if vif;
  fv_nal_ut_mem mem;
  fv_nal_ut_drv drv;
  fv_nal_ut_sb sb;
  fv_nal_ut_chan chans[$];
  longint unsigned now;
  bit with_abort;
  int held_ch;
  bit others_done_in_hold;
  int held_stalls;
  // Stimulus counts: frame types, slice heights, SPS/PPS slices, all-skipped rows, rows with
  // I_PCM points, rows of I_PCM MBs only, carrier rows.
  int n_ft[3];
  int n_slh[3];
  int n_hdr;
  int n_allskip;
  int n_pcm;
  int n_allpcm;
  int n_carr;
  int n_err;  // staging reads answered with SLVERR
  int n_werr;  // ring writes answered with SLVERR
  // Phases
  bit opt_ovf;
  bit opt_ovf_first;
  bit opt_en;
  bit opt_rst;
  bit opt_wrap;
  bit opt_tput;
  bit opt_tput_target;
  bit opt_fill;
  bit opt_rabt;
  bit opt_rwait;
  int n_rabt;  // record writes aborted
  // Ring-wait abort: channel, frame, state, cycle of the abort and the drain bound
  fv_nal_ut_chan rw_chan;
  fv_nal_ut_frame rw_frame;
  int rw_st;
  longint unsigned rw_due;
  longint unsigned rw_t;
  longint unsigned rw_bound;
  longint unsigned rw_cycles;
  longint unsigned t_phase;  // cycle of the last reset release
  // Reset under traffic: the cycle from which it may come, whether it came, the state then
  longint unsigned reset_at;
  bit reset_done;
  string reset_state;
  // CH_CTRL.EN rises: channel, count, those with the slot counter away from 0 before them
  fv_nal_ut_chan en_chan;
  int en_st;
  longint unsigned en_t;
  int en_rises;
  int en_nonzero;
  // Overflowed rows released (their frames then aborted)
  int n_ovf;
  // Throughput: per channel the open ring slice's first beat, fifth beat, last beat and beats
  bit tp_open[UT_NUM_CH];
  longint unsigned tp_first[UT_NUM_CH];
  longint unsigned tp_fifth[UT_NUM_CH];
  longint unsigned tp_last[UT_NUM_CH];
  int tp_n[UT_NUM_CH];
  longint unsigned tp_lo[$];  // closed slices' windows
  longint unsigned tp_hi[$];
  longint unsigned tp_beats;
  longint unsigned tp_sus_beats;
  longint unsigned tp_sus_cycles;
  int tp_sus_slices;
  // Ring fill of the held channel while held (bytes from RD_PTR to the farthest written byte)
  int fill_max;
  int wrap_need;  // ring-end positions (fv_nal_ut_rdr mask) no frame reaches yet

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
    opt_ovf             = $test$plusargs("ovf") || $test$plusargs("ovf_first");
    opt_ovf_first       = $test$plusargs("ovf_first");
    opt_en              = $test$plusargs("en_rise");
    opt_rst             = $test$plusargs("reset_mid");
    opt_wrap            = $test$plusargs("wrap_bins");
    opt_tput            = $test$plusargs("tput");
    opt_tput_target     = $test$plusargs("tput_target");
    opt_fill            = $test$plusargs("ring_fill");
    opt_rabt            = $test$plusargs("rec_abort");
    opt_rwait           = $test$plusargs("ring_abort");
    n_rabt              = 0;
    rw_chan             = null;
    rw_frame            = null;
    rw_st               = 0;
    rw_due              = 0;
    rw_t                = 0;
    rw_bound            = 0;
    rw_cycles           = 0;
    if ($test$plusargs("decerr")) mem.err_resp = FV_MRSP_DECERR;
    if (opt_tput) begin
      with_abort        = 1'b0;
      mem.stall_pct     = 0;
      drv.sdn_ready_pct = 100;
      drv.send_pct      = 100;
    end
    t_phase       = 0;
    reset_at      = opt_rst ? 64'($urandom_range(5000, 50000)) : 64'd0;
    reset_done    = 1'b0;
    reset_state   = "";
    en_chan       = null;
    en_st         = 0;
    en_t          = 0;
    en_rises      = 0;
    en_nonzero    = 0;
    n_ovf         = 0;
    tp_beats      = 0;
    tp_sus_beats  = 0;
    tp_sus_cycles = 0;
    tp_sus_slices = 0;
    fill_max      = 0;
    wrap_need     = 32'h3f;
    for (int i = 0; i < UT_NUM_CH; i++) tp_open[i] = 1'b0;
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

  // The record-abort plan: the request of slice rabt_slice's slice-table record write aborts
  // the frame before the memory port takes it (as sch does on an abort in that window), so
  // the write completes with FV_MRSP_DROP; the owed reports change with it.
  function void rec_abort(bit [FV_MRQ_W-1:0] d);
    longint unsigned a;
    int              tag;
    fv_nal_ut_frame  f;
    a   = longint'(d[FV_MRQ_ADDR_LSB+:FV_MRQ_ADDR_W]);
    tag = int'(d[FV_MRQ_TAG_LSB+:FV_MRQ_TAG_W]);
    f   = sb.tag_frame[tag];
    if (f == null || f.tag != tag || !f.with_rabt || f.rabt_done || f.aborted) return;
    if (a != f.stab + longint'(16 * f.rabt_slice)) return;
    f.rabt_done        = 1'b1;
    f.aborted          = 1'b1;
    vif.sch_abort[tag] = 1'b1;
    f.drop_from(f.rabt_slice);
    n_rabt++;
  endfunction

  // The ring-wait plan: 0 to 200 cycles after the ring-writer stall of the frame's slice 0 (a
  // stall event of the channel while beats of its ring slice have been written) the frame is
  // aborted; the slice's dropped report must follow within the packer's part of the ABORT_DONE
  // bound: 100 + 2 ceil(L / B) + 4 P + 16 R + 2 M cycles (the beats at half rate for the bench's
  // gaps, M = 100 for its read and write latencies).
  function void ring_wait_step();
    fv_nal_ut_chan  c;
    fv_nal_ut_frame f;
    int             np;
    int             nb;
    c = rw_chan;
    f = rw_frame;
    if (c == null || f == null) return;
    case (rw_st)
      0:
      if (vif.stall_q && int'(vif.stall_ch_q) == c.ch && !c.done() && c.frames[c.fi_rep] == f &&
          c.si_rep == 0 && tp_open[c.ch]) begin
        rw_due = now + 64'($urandom_range(0, 200));
        rw_st  = 1;
      end
      1:
      if (now >= rw_due) begin
        np = 0;
        for (int y = 0; y < f.slices[0].rows; y++) np += f.rows[y].pcm.size();
        nb                   = (f.slices[0].bytes.size() + UT_BEAT_B - 1) / UT_BEAT_B;
        nb                   = 100 + 2 * nb + 4 * np + 16 * f.slices[0].rows + 2 * 100;
        rw_bound             = longint'(nb);
        vif.sch_abort[f.tag] = 1'b1;
        f.aborted            = 1'b1;
        f.drop_from(0);
        rw_t  = now;
        rw_st = 2;
      end
      2:
      if (vif.sdn_fire_q && int'(vif.sdn_data_q[FV_SDN_CH_LSB+:FV_SDN_CH_W]) == c.ch) begin
        rw_cycles = now - rw_t;
        rw_st     = 3;
        $display("ring-wait abort: ch %0d slice of %0d bytes (ring %0d) dropped %0d cycles %s",
                 c.ch, f.slices[0].bytes.size(), c.ring_size, rw_cycles,
                 $sformatf("after the abort (bound %0d)", rw_bound));
        if (!vif.sdn_data_q[FV_SDN_ABT_LSB])
          fv_ut_report::error("ring-wait abort: the waiting slice was not reported dropped");
        if (rw_cycles > rw_bound)
          fv_ut_report::error($sformatf(
                              "ring-wait abort: dropped report %0d cycles after the abort, %s",
                              rw_cycles,
                              $sformatf(
                                "bound %0d", rw_bound
                              )
                              ));
      end
      default: ;
    endcase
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

  // A BSW write beat at address a with strobes strb (memory model): ring beats count for the
  // throughput figure; bytes written into the held ring for its fill.
  function void ring_beat(int ch, longint unsigned a, bit [FV_MEM_STRB_W-1:0] strb,
                          longint unsigned now);
    fv_nal_ut_chan c;
    fv_nal_ut_rdr  r;
    int            o;
    int            d;
    if (ch >= UT_NUM_CH || sb.chans[ch] == null) return;
    c = sb.chans[ch];
    if (a < c.ring_base || a >= c.ring_base + longint'(c.ring_size)) return;
    if (!tp_open[ch]) begin
      tp_open[ch]  = 1'b1;
      tp_first[ch] = now;
      tp_n[ch]     = 0;
    end
    tp_n[ch]++;
    if (tp_n[ch] == 5) tp_fifth[ch] = now;
    tp_last[ch] = now;
    tp_beats++;
    r = sb.rdrs[ch];
    if (ch == held_ch && r.hold)
      for (int i = 0; i < UT_BEAT_B; i++) begin
        if (!strb[i]) continue;
        o = int'(a - c.ring_base) + i;
        d = (o - r.rd + c.ring_size) % c.ring_size + 1;
        if (d > fill_max) fill_max = d;
      end
  endfunction

  // A slice-done record of channel ch closes its ring slice's window.
  function void ring_done(int ch);
    if (ch >= UT_NUM_CH || !tp_open[ch]) return;
    tp_open[ch] = 1'b0;
    tp_lo.push_back(tp_first[ch]);
    tp_hi.push_back(tp_last[ch]);
    if (tp_n[ch] >= 64) begin
      tp_sus_beats += 64'(tp_n[ch] - 4);
      tp_sus_cycles += tp_last[ch] - tp_fifth[ch] + 1;
      tp_sus_slices++;
    end
  endfunction

  // Cycles covered by the closed ring slices' windows (their union).
  function longint unsigned tp_window_cycles();
    longint unsigned lo     [$];
    longint unsigned hi     [$];
    longint unsigned sum;
    longint unsigned cur_lo;
    longint unsigned cur_hi;
    int              idx    [$];
    sum = 0;
    if (tp_lo.size() == 0) return 0;
    foreach (tp_lo[i]) idx.push_back(i);
    idx.sort() with (tp_lo[item]);
    cur_lo = tp_lo[idx[0]];
    cur_hi = tp_hi[idx[0]];
    foreach (idx[k]) begin
      if (tp_lo[idx[k]] > cur_hi + 1) begin
        sum += cur_hi - cur_lo + 1;
        cur_lo = tp_lo[idx[k]];
        cur_hi = tp_hi[idx[k]];
      end else if (tp_hi[idx[k]] > cur_hi) cur_hi = tp_hi[idx[k]];
    end
    sum += cur_hi - cur_lo + 1;
    return sum;
  endfunction

  // Staging slot count for the channel toggled by +en_rise: with 8 frames of hmb rows before a
  // rise, the slot counter must not be back at 0 (CH_STG_SLOT_CNT 5, 6 or 7).
  function int en_slot_cnt(int hmb);
    int cand[$];
    for (int n = 5; n <= 7; n++) if ((8 * hmb) % n != 0) cand.push_back(n);
    return cand[$urandom_range(0, cand.size() - 1)];
  endfunction

  function fv_nal_ut_chan make_chan(int ch, int wmb, int hmb, bit cls, int ring, int nfr,
                                    int abort_fr, int err_fr, int ovf_fr = -1, bit en = 1'b0,
                                    bit rwait = 1'b0);
    fv_nal_ut_chan  c;
    fv_nal_ut_frame f;
    int             fnum;
    int             body_cap;
    int             ft;
    int             pos;
    int             st;
    int             wr;
    int             straddles;
    int             m;
    c         = new(ch, vif, mem, drv);
    c.wmb     = wmb;
    c.hmb     = hmb;
    c.cls     = cls;
    c.stg_cnt = en ? en_slot_cnt(hmb) : (opt_tput ? 16 : $urandom_range(4, 8));
    if (en) c.en_frs = '{8, 16};
    if (opt_tput) begin
      c.skip_pct  = 0;
      c.rec_delay = 1;
    end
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
      if (en && (i == 8 || i == 16)) ft = UT_FT_I;  // NEED_IDR after the rise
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
      f.with_ovf  = (i == ovf_fr);
      f.ovf_first = opt_ovf_first;
      if (f.with_ovf) f.slh = f.ovf_first ? UT_SLH_ROW : UT_SLH_GROUP;
      f.with_werr = with_abort && (i == 8) && (i != abort_fr) && (i != err_fr);
      // Frames whose slices wrap the ring are drawn again (at most 300 times) until an
      // emulation-prevention sequence straddles the ring end, for the first two such frames.
      // With +wrap_bins, frames that wrap are drawn again (at most 300 times) until they reach a
      // ring-end position inside a start code or an emulation-prevention sequence not yet reached.
      // Ring-wait plan: a group slice first, redrawn until it holds at least twice the ring
      if (rwait && i == 14) begin
        f.slh        = UT_SLH_GROUP;
        f.with_rwait = 1'b1;
        st           = 0;
        wr           = 0;
        for (int t = 0; t < 300; t++) begin
          f.gen(body_cap, 1 << 24, 1'b0);
          if (f.slices[0].bytes.size() >= 2 * ring) break;
        end
        if (f.slices[0].bytes.size() < 2 * ring)
          $fatal(1, "fv_nal_ut_env: no first slice larger than the ring of %0d bytes", ring);
        rw_chan  = c;
        rw_frame = f;
      end
      for (int t = 0; t < 300 && !f.with_rwait; t++) begin
        st = 0;
        wr = 0;
        f.gen((body_cap < 2400) ? body_cap : 2400, ring - 1, i == abort_fr);
        void'(f.place(pos, ring, st, wr));
        if (opt_wrap) begin
          m = f.wrap_bins(pos, ring);
          if (wr == 0 || (m & wrap_need) != 0 || wrap_need == 0 || t == 299) begin
            wrap_need &= ~m;
            break;
          end
          continue;
        end
        if (wr == 0 || st > 0 || straddles >= 2) break;
      end
      straddles += st;
      pos = f.place(pos, ring, st, wr);
      if (f.with_ovf)
        $display(
          "ch %0d frame %0d: row %0d of %0d overflowed its slot (slice %0d, %0d-row slices)",
          ch,
          i,
          f.ovf_row,
          hmb,
          f.abort_slice,
          f.slice_rows()
        );
      count(f);
      f.werr_slice = $urandom_range(0, f.nsl - 1);
      f.stabn      = $urandom_range(0, 99) < 70 ? f.nsl : $urandom_range(0, f.nsl + 1);
      // Record-abort plan: every slice has a record; one of them is aborted at its request
      if (opt_rabt && (i == 12 || i == 20) && !f.with_werr && i != abort_fr && i != err_fr &&
          !f.with_ovf) begin
        f.with_rabt  = 1'b1;
        f.stabn      = f.nsl;
        f.rabt_slice = $urandom_range(0, f.nsl - 1);
      end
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
    c = make_chan(
      1,
      $urandom_range(
        2, 22
      ),
      $urandom_range(
        5, 9
      ),
      1'b0,
      opt_rwait ? 512 : (opt_wrap ? 1536 : 4096),
      30,
      with_abort ? 2 : -1,
      -1,
      opt_ovf ? 6 : -1,
      opt_en,
      opt_rwait
    );
    chans.push_back(c);
`else
    c = make_chan(0, $urandom_range(10, 40), $urandom_range(5, 9), 1'b1, 4096, 30, -1, -1);
    chans.push_back(c);
    c = make_chan(
      3,
      $urandom_range(
        2, 12
      ),
      $urandom_range(
        5, 9
      ),
      1'b0,
      opt_rwait ? 512 : (opt_wrap ? 1536 : 6144),
      30,
      with_abort ? 2 : -1,
      -1,
      -1,
      1'b0,
      opt_rwait
    );
    chans.push_back(c);
    c = make_chan(
      7,
      $urandom_range(
        20, 40
      ),
      $urandom_range(
        3, 6
      ),
      1'b1,
      opt_wrap ? 2048 : 5120,
      24,
      -1,
      with_abort ? 3 : -1,
      opt_ovf ? 6 : -1,
      opt_en
    );
    chans.push_back(c);
`endif
    held_ch = chans[0].ch;
    foreach (chans[i]) begin
      c              = chans[i];
      sb.chans[c.ch] = c;
      sb.rdrs[c.ch]  = new(c.ch, vif, mem, c.ring_base, c.ring_size);
      for (int o = 0; o < c.ring_size; o++)
      mem.wr8(c.ring_base + longint'(o), byte'($urandom_range(0, 255)));
      sb.rdrs[c.ch].fast = opt_tput;
    end
    sb.rdrs[held_ch].hold = !opt_tput;
    en_chan               = opt_en ? chans[chans.size()-1] : null;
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

  // Register copies of the channels' set-up (slot count, ring base and size).
  function void set_regs();
    for (int ch = 0; ch < UT_NUM_CH; ch++) begin
      vif.sch_reg_stg_cnt[ch*5+:5]                         = 5'd4;
      vif.sch_reg_bs_base[ch*FV_MEM_ADDR_W+:FV_MEM_ADDR_W] = FV_MEM_ADDR_W'(64'h40_0000_0000);
      vif.sch_reg_bs_size[ch*FV_RING_W+:FV_RING_W]         = FV_RING_W'(256);
    end
    foreach (chans[i]) begin
      vif.sch_reg_stg_cnt[chans[i].ch*5+:5] = 5'(chans[i].stg_cnt);
      vif.sch_reg_bs_base[chans[i].ch*FV_MEM_ADDR_W+:FV_MEM_ADDR_W] =
        FV_MEM_ADDR_W'(chans[i].ring_base);
      vif.sch_reg_bs_size[chans[i].ch*FV_RING_W+:FV_RING_W] = FV_RING_W'(chans[i].ring_size);
    end
  endfunction

  // Drivers to their idle values (reset asserted): table entries invalid, no abort, channels
  // disabled, read pointers 0, memory and record queues empty.
  function void idle_ports();
    vif.rst_n              = 1'b0;
    vif.sch_ftab           = '0;
    vif.sch_ftab_vld       = '0;
    vif.sch_abort          = '0;
    vif.sch_reg_ch_en      = '0;
    vif.sch_reg_bs_size_wr = '0;
    vif.sch_reg_bs_rd_ptr  = '0;
    mem.reset_ports();
    drv.reset_ports();
  endfunction

  // Reset released; then a CH_BS_SIZE write and CH_CTRL.EN of every channel.
  task start();
    repeat (10) @(negedge vif.clk);
    vif.rst_n = 1'b1;
    repeat (3) @(negedge vif.clk);
    foreach (chans[i]) vif.sch_reg_bs_size_wr[chans[i].ch] = 1'b1;
    @(negedge vif.clk);
    vif.sch_reg_bs_size_wr = '0;
    @(negedge vif.clk);
    foreach (chans[i]) vif.sch_reg_ch_en[chans[i].ch] = 1'b1;
    @(negedge vif.clk);
    sb.t_last_report = now;
    t_phase          = now;
  endtask

  // +reset_mid: rst_n asserted with traffic in flight; every component starts afresh with new
  // channels and frames (memory keeps its contents, as a memory does across a reset).
  task mid_reset();
    int held_slots;
    held_slots = 0;
    foreach (chans[i]) held_slots += chans[i].held;
    reset_state = $sformatf(
      "reset at cycle %0d: %0d reads, %0d writes and %0d write responses outstanding, %s",
      now,
      mem.rq.size(),
      mem.wq.size(),
      mem.bq.size(),
      $sformatf(
        "%0d slots held, %0d slices published before", held_slots, sb.published
      )
    );
    $display("%s", reset_state);
    reset_done = 1'b1;
    idle_ports();
    others_done_in_hold = 1'b0;
    held_stalls         = 0;
    sb                  = new(vif, mem);
    chans.delete();
    n_ft      = '{0, 0, 0};
    n_slh     = '{0, 0, 0};
    n_hdr     = 0;
    n_allskip = 0;
    n_pcm     = 0;
    n_allpcm  = 0;
    n_carr    = 0;
    n_err     = 0;
    n_werr    = 0;
    for (int i = 0; i < UT_NUM_CH; i++) tp_open[i] = 1'b0;
    build();
    set_regs();
    start();
  endtask

  // +en_rise: before each listed frame, once the channel is idle and its ring drained, CH_CTRL.EN
  // falls, CH_STG_SLOT_CNT changes (and, before the last listed frame, a CH_BS_SIZE write), and
  // EN rises; the packer's slot counter and the coder's start again at slot 0.
  function void en_step();
    fv_nal_ut_chan c;
    fv_nal_ut_rdr  r;
    c = en_chan;
    if (c == null || c.en_frs.size() == 0) return;
    r = sb.rdrs[c.ch];
    case (en_st)
      0:
      if (c.fi_disp == c.en_frs[0] && c.fi_rep >= c.en_frs[0] && c.held == 0 && r.drained()) begin
        if (c.stg_rd != 0) en_nonzero++;
        vif.sch_reg_ch_en[c.ch] = 1'b0;
        en_t                    = now;
        en_st                   = 1;
      end
      1:
      if (now >= en_t + 8) begin
        c.stg_cnt = (c.en_frs.size() > 1) ? en_slot_cnt(c.hmb) : $urandom_range(4, 8);
        vif.sch_reg_stg_cnt[c.ch*5+:5] = 5'(c.stg_cnt);
        if (c.en_frs.size() == 1) begin
          vif.sch_reg_bs_size_wr[c.ch] = 1'b1;
          r.ring_reset();
          c.wp = 0;
        end
        en_st = 2;
      end
      2: begin
        vif.sch_reg_bs_size_wr[c.ch] = 1'b0;
        if (now >= en_t + 12) begin
          vif.sch_reg_ch_en[c.ch] = 1'b1;
          c.stg_wr                = 0;
          c.stg_rd                = 0;
          void'(c.en_frs.pop_front());
          en_rises++;
          en_st = 0;
        end
      end
      default: en_st = 0;
    endcase
  endfunction

  task run();
    idle_ports();
    build();
    set_regs();
    start();
    while (!all_done()) begin
      @(negedge vif.clk);
      now++;
      mem.step(now);
      if (vif.sdn_fire_q) ring_done(int'(vif.sdn_data_q[FV_SDN_CH_LSB+:FV_SDN_CH_W]));
      sb.step(now);
      foreach (chans[i]) sb.rdrs[chans[i].ch].step(now);
      foreach (chans[i]) chans[i].step(now, sb.tag_busy, sb.tag_frame);
      drv.step(now);
      en_step();
      ring_wait_step();
      if (sb.rdrs[held_ch].hold && (others_done() || now - t_phase > HOLD_MAX)) begin
        others_done_in_hold   = others_done();
        held_stalls           = sb.chans[held_ch].stalls;
        sb.rdrs[held_ch].hold = 1'b0;
      end
      // The reset comes with a staging read and a ring write outstanding (any transfer after
      // 100,000 further cycles without such a moment).
      if (opt_rst && !reset_done && now >= reset_at &&
          ((mem.rq.size() > 0 && mem.wq.size() + mem.bq.size() > 0) ||
           (now >= reset_at + 100000 && mem.rq.size() + mem.wq.size() + mem.bq.size() > 0)))
        mid_reset();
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

  // The checks and figures of the phases of their own tests.
  function void phase_checks();
    int    m;
    string miss;
    real   r_win;
    real   r_sus;
    if (opt_rst) begin
      if (!reset_done) fv_ut_report::error("+reset_mid: no reset under traffic was applied");
      else
        $display(
          "reset under traffic: %s; all checks after it passed the fresh start", reset_state
        );
    end
    if (opt_ovf) begin
      foreach (chans[i])
      foreach (chans[i].frames[k])
      if (chans[i].frames[k].with_ovf && chans[i].frames[k].aborted) n_ovf++;
      if (n_ovf == 0) fv_ut_report::error("+ovf: no overflowed row was released");
      else $display("overflowed rows (RWF_OVF) released and their slices dropped: %0d", n_ovf);
    end
    if (mem.err_resp == FV_MRSP_DECERR) $display("error responses were DECERR");
    if (opt_rabt) begin
      if (n_rabt == 0) fv_ut_report::error("+rec_abort: no slice-table record write was aborted");
      else $display("slice-table record writes aborted (FV_MRSP_DROP): %0d", n_rabt);
    end
    if (opt_rwait && rw_st != 3)
      fv_ut_report::error($sformatf(
                          "+ring_abort: the ring-wait abort did not complete (state %0d)", rw_st));
    if (opt_en) begin
      if (en_rises != 2 || en_nonzero != 2)
        fv_ut_report::error($sformatf(
                            "+en_rise: %0d of 2 CH_CTRL.EN rises, %0d with the slot counter %s",
                            en_rises,
                            en_nonzero,
                            "away from 0 before them"
                            ));
      else
        $display(
          "CH_CTRL.EN rises on channel %0d: %0d (slot counter away from 0 before each)",
          en_chan.ch,
          en_rises
        );
    end
    if (opt_wrap) begin
      m = 0;
      foreach (chans[i]) m |= sb.rdrs[chans[i].ch].wrap_mask();
      miss = "";
      for (int k = 0; k < 3; k++) begin
        if (!m[k]) miss = {miss, $sformatf(" start code after byte %0d;", k + 1)};
        if (!m[3+k]) miss = {miss, $sformatf(" 00 00 03 xx after byte %0d;", k + 1)};
      end
      if (miss != "") fv_ut_report::error({"+wrap_bins: ring end never fell at:", miss});
    end
    foreach (chans[i]) begin
      fv_nal_ut_rdr r;
      r = sb.rdrs[chans[i].ch];
      $display("ring %0d: ring end inside a start code after byte 1/2/3: %0d/%0d/%0d, %s",
               chans[i].ch, r.sc_wrap[0], r.sc_wrap[1], r.sc_wrap[2],
               $sformatf("inside 00 00 03 xx after byte 1/2/3: %0d/%0d/%0d", r.ep_wrap[0],
                         r.ep_wrap[1], r.ep_wrap[2]));
    end
    if (opt_tput) begin
      if (tp_beats == 0 || tp_sus_slices == 0) begin
        fv_ut_report::error($sformatf(
                            "+tput: %0d ring beats, %0d slices of 64 beats or more: no figure",
                            tp_beats,
                            tp_sus_slices
                            ));
      end else begin
        r_win = real'(tp_beats) / real'(tp_window_cycles());
        r_sus = real'(tp_sus_beats) / real'(tp_sus_cycles);
        $display(
          "FIGURE ring write beats per cycle, no back-pressure: %0.3f within the ring %s", r_win,
          $sformatf("slices (%0d beats of %0d bytes in %0d cycles); sustained %0.3f (%0d slices)",
                    tp_beats, UT_BEAT_B, tp_window_cycles(), r_sus, tp_sus_slices));
        if (opt_tput_target && r_sus < 1.0)
          fv_ut_report::error($sformatf(
                              "sustained ring write rate %0.3f beats per cycle, %s",
                              r_sus,
                              "target one beat per cycle (doc/ec.rst)"
                              ));
      end
    end
    if (opt_fill) begin
      $display("held ring %0d: filled to %0d of %0d bytes while its reader was held", held_ch,
               fill_max, sb.chans[held_ch].ring_size);
      if (fill_max < sb.chans[held_ch].ring_size - UT_BEAT_B)
        fv_ut_report::error($sformatf(
                            "+ring_fill: held ring %0d filled to %0d of %0d bytes, %s",
                            held_ch,
                            fill_max,
                            sb.chans[held_ch].ring_size,
                            "not within one beat of full (slice not suspended at a full ring)"
                            ));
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
    // Throughput runs hold no ring.
    if (!opt_tput && !others_done_in_hold)
      fv_ut_report::error($sformatf(
                          "the other channels did not finish while ring %0d was held", held_ch));
    if (!opt_tput && held_stalls == 0)
      fv_ut_report::error($sformatf("ring %0d held but its channel never waited for space", held_ch
                          ));
    phase_checks();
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
