// fv_sch_ut_pipe: the pipeline units around the command processor. src, rfc and nbr take MB
// commands with random ready; rfc takes group-start events with random ready; rc takes row QP
// requests and answers each after a random delay with the QP of fv_sch_ut_geom::row_qp; nbr
// sends a motion report for every MB it took (in coding order, values from the frame
// reference); nal frees each row's staging slot after its last MB, publishes each slice after
// its last MB (random byte counts, ABT = 1 for the last slice of an aborted run, whose other
// slices are discarded) and reports RLAST with the run's last slice; dbf and nbr send their done
// reports after a random delay once the run's last MB has passed all three streams. The
// interrupt record stream is taken with random ready. Error injections (overflow, ring stall)
// come from the test. A held channel (hold_pack: its bitstream ring full) gets no slot frees and
// no published slices until release_pack; a channel with held motion (hold_mot: d16 not final)
// gets no motion reports, and its runs no nbr done reports, until release_mot. A channel with
// held run ends (hold_rlast: its ring full when a best-effort run's last slice is to be written)
// gets no slice report from the RLAST report of a best-effort run on, in order, until
// release_rlast; its slot frees go on, so that its frame stays ready to resume. While a run's
// done reports are outstanding its tag must be valid in the frame-parameter table.
class fv_sch_ut_pipe;
  typedef struct {
    longint due;
    int     a;
    int     b;
    int     c;
    int     d;
  } ev_t;

  virtual fv_sch_ut_if vif;
  fv_sch_ut_sb sb;
  fv_sch_ut_chan chans[];
  int rdy_pct[3];
  int grp_rdy_pct;
  int rq_rdy_pct;
  int irq_rdy_pct;
  int qp_lat_max;
  int done_lat_min;
  int done_lat_max;
  int stall_len;  // a stream holds ready low this many cycles now and then
  ev_t mot_q[$];
  fv_sch_ut_frame mot_fr[$];
  ev_t fill_q[$];
  fv_sch_ut_frame fill_fr[$];
  longint fill_last;
  ev_t free_q[$];
  ev_t dbf_q[$];
  ev_t nbr_q[$];
  ev_t qp_q[$];
  ev_t sdn_q[$];
  ev_t ovf_q[$];
  ev_t stall_q[$];
  local bit qp_on;
  local bit ev_off;
  local longint ev_t_o;
  local bit sdn_on;
  local int rl_cnt[FV_TAG_N];
  local int pend[FV_TAG_N];  // done reports still to send for the tag's run
  local bit pend_bad[FV_TAG_N];  // the tag was seen free while they were due (reported once)
  local fv_sch_ut_frame run_fr[FV_TAG_N];
  local int row_stg[FV_TAG_N][int];
  local bit row_free[FV_TAG_N][int];
  local int nal_wptr[];
  local int hold[3];
  longint mot_last;
  longint sdn_last;
  int pack_hold_ch;  // channel whose packing is held (-1: none)
  int mot_hold_ch;  // channel whose motion reports are held (-1: none)
  local ev_t free_held[$];
  local ev_t sdn_held[$];
  local ev_t mot_held[$];
  local fv_sch_ut_frame mot_held_fr[$];
  local ev_t nbr_held[$];
  local bit rl_hold[];  // per channel: RLAST reports of best-effort runs held
  local bit rl_on[];  // per channel: a report is held, the later ones follow it
  local ev_t rl_held[$];

  function new(virtual fv_sch_ut_if vif, fv_sch_ut_sb sb, fv_sch_ut_chan chans[]);
    this.vif   = vif;
    this.sb    = sb;
    this.chans = chans;
    nal_wptr   = new[chans.size()];
    rl_hold    = new[chans.size()];
    rl_on      = new[chans.size()];
    foreach (rdy_pct[s]) rdy_pct[s] = 70;
    grp_rdy_pct  = 60;
    rq_rdy_pct   = 60;
    irq_rdy_pct  = 50;
    qp_lat_max   = 25;
    done_lat_min = 20;
    done_lat_max = 150;
    stall_len    = 40;
    pack_hold_ch = -1;
    mot_hold_ch  = -1;
  endfunction

  // A full bitstream ring of channel ch: its slot frees and slices are kept back, in order
  function void hold_pack(int ch);
    pack_hold_ch = ch;
  endfunction

  function int frees_held();
    return free_held.size();
  endfunction

  // Software has read the ring: the kept-back frees and slices go out in order from cycle cyc
  function void release_pack(longint cyc);
    pack_hold_ch = -1;
    for (int i = free_held.size() - 1; i >= 0; i--) begin
      free_held[i].due = cyc;
      free_q.push_front(free_held[i]);
    end
    for (int i = sdn_held.size() - 1; i >= 0; i--) begin
      sdn_held[i].due = cyc;
      sdn_q.push_front(sdn_held[i]);
    end
    free_held.delete();
    sdn_held.delete();
  endfunction

  // nbr's motion reports of channel ch are late: kept back in order, and with them the done
  // reports of its runs (nbr reports an MB's motion before its run's done)
  function void hold_mot(int ch);
    mot_hold_ch = ch;
  endfunction

  function int mots_held();
    return mot_held.size();
  endfunction

  function void release_mot(longint cyc);
    mot_hold_ch = -1;
    for (int i = mot_held.size() - 1; i >= 0; i--) begin
      mot_held[i].due = cyc;
      mot_q.push_front(mot_held[i]);
      mot_fr.push_front(mot_held_fr[i]);
    end
    for (int i = nbr_held.size() - 1; i >= 0; i--) begin
      nbr_held[i].due = cyc + mot_held.size() + 2;
      nbr_q.push_front(nbr_held[i]);
    end
    mot_held.delete();
    mot_held_fr.delete();
    nbr_held.delete();
  endfunction

  // Channel ch's ring is full whenever a best-effort run's last slice is to be published: that
  // RLAST report and the channel's later slice reports are kept back, in order
  function void hold_rlast(int ch);
    rl_hold[ch] = 1'b1;
  endfunction

  function int rlast_held();
    return rl_held.size();
  endfunction

  // Software has read the rings: the kept-back slice reports go out in order from cycle cyc
  function void release_rlast(longint cyc);
    foreach (rl_hold[i]) begin
      rl_hold[i] = 1'b0;
      rl_on[i]   = 1'b0;
    end
    for (int i = rl_held.size() - 1; i >= 0; i--) begin
      rl_held[i].due = cyc;
      sdn_q.push_front(rl_held[i]);
    end
    rl_held.delete();
  endfunction

  function void ring_reset(int ch);
    nal_wptr[ch] = 0;
  endfunction

  function bit idle();
    foreach (pend[t]) if (pend[t] != 0) return 1'b0;
    return mot_q.size() == 0 && free_q.size() == 0 && dbf_q.size() == 0 && nbr_q.size() == 0 &&
        qp_q.size() == 0 && fill_q.size() == 0 && sdn_q.size() == 0 && !qp_on && !sdn_on &&
        ovf_q.size() == 0 && stall_q.size() == 0 && free_held.size() == 0 &&
        sdn_held.size() == 0 && mot_held.size() == 0 && nbr_held.size() == 0 &&
        rl_held.size() == 0;
  endfunction

  function void ovf(int tag, longint cyc);
    ev_t e;
    e.due = cyc + 1;
    e.a   = tag;
    ovf_q.push_back(e);
  endfunction

  function void stall(int ch, longint cyc);
    ev_t e;
    e.due = cyc + 1;
    e.a   = ch;
    stall_q.push_back(e);
  endfunction

  local function void done_dec(int tag, longint cyc);
    pend[tag]--;
    if (pend[tag] == 0 && run_fr[tag] != null) begin
      run_fr[tag].runs_done++;
      run_fr[tag].last_done_cycle = cyc;
      run_fr[tag].last_done_tick  = vif.stat_tick;
    end
  endfunction

  // An MB accepted on stream s
  local function void took(int s, logic [FV_MBH_W-1:0] m, longint cyc);
    fv_sch_ut_frame fr;
    int             k;
    int             tag;
    int             ch;
    int             y;
    int             flg;
    ev_t            e;
    fr = sb.mb(s, m, k);
    if (fr == null) return;
    tag = fv_sch_ut_sb::mfld(m, FV_MBH_TAG_LSB, FV_MBH_TAG_W);
    ch  = fv_sch_ut_sb::mfld(m, FV_MBH_CH_LSB, FV_MBH_CH_W);
    y   = fv_sch_ut_sb::mfld(m, FV_MBH_MBY_LSB, FV_MBH_MBY_W);
    flg = fv_sch_ut_sb::mfld(m, FV_MBH_FLG_LSB, FV_MBH_FLG_W);
    if (s == 2) begin
      e.due = cyc + $urandom_range(2, 20);
      if (e.due < mot_last) e.due = mot_last;
      mot_last = e.due;
      e.a      = tag;
      e.b      = fr.mb[k].pos;
      e.c      = y;
      e.d      = fr.ft;
      mot_q.push_back(e);
      mot_fr.push_back(fr);
    end
    // rfc reads reference tiles for some MBs (fill reports, 256 bytes each)
    if (s == 1 && fr.ft != FV_FTYPE_I && $urandom_range(0, 99) < 30) begin
      e.due = cyc + $urandom_range(1, 10);
      if (e.due < fill_last) e.due = fill_last;
      fill_last = e.due;
      e.a       = tag;
      e.b       = 0;
      fill_q.push_back(e);
      fill_fr.push_back(fr);
    end
    if (s == 0) begin
      if (flg[FV_MBF_RUN_FIRST]) begin
        row_stg[tag].delete();
        row_free[tag].delete();
        run_fr[tag]   = fr;
        pend[tag]     = 3;
        pend_bad[tag] = 1'b0;
      end
      if (!row_stg[tag].exists(y)) begin
        row_stg[tag][y]  = fv_sch_ut_sb::mfld(m, FV_MBH_STG_LSB, FV_MBH_STG_W);
        row_free[tag][y] = 1'b0;
      end
      if (flg[FV_MBF_ROW_LAST] && !row_free[tag][y]) begin
        e.due = cyc + $urandom_range(2, 15);
        e.a   = ch;
        e.b   = row_stg[tag][y];
        free_q.push_back(e);
        row_free[tag][y] = 1'b1;
      end
      if (flg[FV_MBF_SLC_LAST]) begin
        e.due = cyc + $urandom_range(5, 60);
        if (e.due < sdn_last) e.due = sdn_last;
        sdn_last = e.due;
        e.a      = ch;
        e.b      = tag;
        e.c      = flg[FV_MBF_RUN_LAST];
        sdn_q.push_back(e);
      end
    end
    if (flg[FV_MBF_RUN_LAST]) begin
      rl_cnt[tag]++;
      if (rl_cnt[tag] == 3) begin
        rl_cnt[tag] = 0;
        foreach (row_free[tag][r]) begin
          if (!row_free[tag][r]) begin
            e.due = cyc + $urandom_range(2, 15);
            e.a   = ch;
            e.b   = row_stg[tag][r];
            free_q.push_back(e);
            row_free[tag][r] = 1'b1;
          end
        end
        // the done reports follow the run's last fill report
        e.due = cyc + 20 + $urandom_range(done_lat_min, done_lat_max);
        if (e.due < fill_last + 2) e.due = fill_last + 2;
        e.a = tag;
        dbf_q.push_back(e);
        e.due = cyc + 20 + $urandom_range(done_lat_min, done_lat_max);
        if (e.due < fill_last + 2) e.due = fill_last + 2;
        nbr_q.push_back(e);
      end
    end
  endfunction

  // Pulse of an event queue whose head is due
  local function bit due(ref ev_t q[$], input longint cyc, output ev_t e);
    if (q.size() == 0 || q[0].due > cyc) return 1'b0;
    e = q.pop_front();
    return 1'b1;
  endfunction

  function void step(longint cyc);
    ev_t e;
    // A tag is not retired before its run's three done reports (doc/sched.rst, retirement)
    foreach (pend[t]) begin
      if (pend[t] > 0 && vif.ftab_vld[t] !== 1'b1 && !pend_bad[t]) begin
        pend_bad[t] = 1'b1;
        fv_sch_ut_log::error(
          $sformatf("frame tag %0d not valid while %0d done reports of its run are due", t, pend[t]
          ));
      end
    end
    // MB command streams
    for (int s = 0; s < 3; s++) begin
      if (vif.mbc_valid[s] === 1'b1 && vif.mbc_ready[s] === 1'b1) took(s, vif.mbc_data[s], cyc);
      if (hold[s] > 0) hold[s]--;
      else if (stall_len > 0 && $urandom_range(0, 999) < 3) hold[s] = $urandom_range(1, stall_len);
      vif.mbc_ready[s] <= (hold[s] == 0) && ($urandom_range(0, 99) < rdy_pct[s]);
    end
    // src's free slots are not modelled: two are free whenever src is not stalled
    vif.src_room2 <= (hold[0] == 0);
    // Group-start events
    if (vif.grp_valid === 1'b1 && vif.grp_ready === 1'b1) sb.grp(vif.grp_data);
    vif.grp_ready <= ($urandom_range(0, 99) < grp_rdy_pct);
    // Row QP requests and answers
    if (vif.rq_valid === 1'b1 && vif.rq_ready === 1'b1) begin
      sb.rq(vif.rq_data);
      e.due = cyc + $urandom_range(1, qp_lat_max);
      e.a = fv_sch_ut_geom::row_qp(
        int'(vif.rq_data[FV_RCQ_CH_LSB+:FV_RCQ_CH_W]),
        int'(vif.rq_data[FV_RCQ_MBY_LSB+:FV_RCQ_MBY_W]),
        int'(vif.rq_data[FV_RCQ_POS_LSB+:FV_RCQ_POS_W])
      );
      // Self-test: one wrong answer
      if (fv_sch_ut_log::breaking("qp") && sb.rqs == 5) e.a = (e.a + 1) % 52;
      qp_q.push_back(e);
    end
    vif.rq_ready <= ($urandom_range(0, 99) < rq_rdy_pct);
    if (qp_on && vif.qp_ready === 1'b1) begin
      qp_on = 1'b0;
      void'(qp_q.pop_front());
    end
    if (!qp_on && qp_q.size() > 0 && qp_q[0].due <= cyc) begin
      vif.qp_valid <= 1'b1;
      vif.qp_data  <= qp_q[0].a;
      qp_on = 1'b1;
    end else if (!qp_on) begin
      vif.qp_valid <= 1'b0;
    end
    // Motion reports
    while (mot_q.size() > 0 && mot_q[0].due <= cyc && mot_fr[0] != null &&
           mot_fr[0].ch == mot_hold_ch) begin
      mot_held.push_back(mot_q.pop_front());
      mot_held_fr.push_back(mot_fr.pop_front());
    end
    if (due(mot_q, cyc, e)) begin
      logic           [FV_MOT_W-1:0] m;
      fv_sch_ut_frame                fr;
      fr                              = mot_fr.pop_front();
      m                               = '0;
      m[FV_MOT_TAG_LSB+:FV_MOT_TAG_W] = e.a;
      m[FV_MOT_POS_LSB+:FV_MOT_POS_W] = e.b;
      m[FV_MOT_MBY_LSB+:FV_MOT_MBY_W] = e.c;
      if (fr != null) begin
        m[FV_MOT_INTER_LSB]                          = fr.mot_inter[e.b];
        m[FV_MOT_PF_LSB+:FV_MOT_PF_W]                = fr.mot_pf[e.b];
        m[FV_MOT_MVY_LSB+:FV_MOT_MVY_W]              = fr.mot_mvy0[e.b];
        m[FV_MOT_MVY_LSB+FV_MOT_MVY_W+:FV_MOT_MVY_W] = fr.mot_mvy1[e.b];
      end
      // Self-test: list 0's vertical MVs reported with the wrong sign
      if (fv_sch_ut_log::breaking("mot")) begin
        m[FV_MOT_MVY_LSB+:FV_MOT_MVY_W] = -m[FV_MOT_MVY_LSB+:FV_MOT_MVY_W];
      end
      vif.mot_valid <= 1'b1;
      vif.mot_data  <= m;
    end else begin
      vif.mot_valid <= 1'b0;
    end
    // Staging slot frees
    while (free_q.size() > 0 && free_q[0].due <= cyc && free_q[0].a == pack_hold_ch) begin
      free_held.push_back(free_q.pop_front());
    end
    if (due(free_q, cyc, e)) begin
      vif.free_valid <= 1'b1;
      vif.free_ch    <= e.a;
      vif.free_slot  <= e.b;
    end else begin
      vif.free_valid <= 1'b0;
    end
    // Done reports
    if (due(dbf_q, cyc, e)) begin
      vif.dbf_done_valid <= 1'b1;
      vif.dbf_done_tag   <= e.a;
      done_dec(e.a, cyc);
    end else begin
      vif.dbf_done_valid <= 1'b0;
    end
    while (nbr_q.size() > 0 && nbr_q[0].due <= cyc && run_fr[nbr_q[0].a] != null &&
           run_fr[nbr_q[0].a].ch == mot_hold_ch) begin
      nbr_held.push_back(nbr_q.pop_front());
    end
    if (due(nbr_q, cyc, e)) begin
      vif.nbr_done_valid <= 1'b1;
      vif.nbr_done_tag   <= e.a;
      done_dec(e.a, cyc);
    end else begin
      vif.nbr_done_valid <= 1'b0;
    end
    // Slices
    if (sdn_on && vif.sdn_ready === 1'b1) begin
      logic [FV_SDN_W-1:0] d;
      d = vif.sdn_data;
      sb.slice_done(int'(d[FV_SDN_CH_LSB+:FV_SDN_CH_W]), int'(d[FV_SDN_WPTR_LSB+:FV_SDN_WPTR_W]),
                    d[FV_SDN_ABT_LSB]);
      if (d[FV_SDN_RLAST_LSB]) done_dec(int'(d[FV_SDN_TAG_LSB+:FV_SDN_TAG_W]), cyc);
      sdn_on = 1'b0;
    end
    while (!sdn_on && sdn_q.size() > 0 && sdn_q[0].due <= cyc) begin
      logic [FV_SDN_W-1:0] d;
      bit                  abt;
      e = sdn_q.pop_front();
      if (e.a == pack_hold_ch) begin
        sdn_held.push_back(e);
        continue;
      end
      if (rl_hold[e.a] && (rl_on[e.a] || (e.c && chans[e.a].cls == FV_CLS_BE))) begin
        rl_on[e.a] = 1'b1;
        rl_held.push_back(e);
        continue;
      end
      abt = vif.sch_abort[e.b] === 1'b1;
      if (abt && !e.c) continue;  // nal discards the aborted run's rows
      if (!abt) begin
        nal_wptr[e.a] = (nal_wptr[e.a] + $urandom_range(16, 3000)) % chans[e.a].bs_size;
      end
      d                                 = '0;
      d[FV_SDN_CH_LSB+:FV_SDN_CH_W]     = e.a;
      d[FV_SDN_TAG_LSB+:FV_SDN_TAG_W]   = e.b;
      d[FV_SDN_WPTR_LSB+:FV_SDN_WPTR_W] = abt ? 0 : nal_wptr[e.a];
      d[FV_SDN_RLAST_LSB]               = e.c;
      d[FV_SDN_ABT_LSB]                 = abt;
      vif.sdn_valid <= 1'b1;
      vif.sdn_data  <= d;
      sdn_on = 1'b1;
    end
    if (!sdn_on) vif.sdn_valid <= 1'b0;
    // Fill reports
    if (due(fill_q, cyc, e)) begin
      fv_sch_ut_frame fr;
      fr = fill_fr.pop_front();
      // Self-test: one fill report sent twice (the model counts it once)
      if (e.b == 0) begin
        fr.fills++;
        if (fv_sch_ut_log::breaking("fill") && fr.fills == 3) begin
          e.b = 1;
          fill_q.push_front(e);
          fill_fr.push_front(fr);
        end
      end
      if ($test$plusargs("fv_trace")) begin
        $display("[%0t] fill tag %0d for %s (%0d)", $time, e.a, fr.str(), fr.fills);
      end
      vif.fill_valid <= 1'b1;
      vif.fill_tag   <= e.a;
    end else begin
      vif.fill_valid <= 1'b0;
    end
    // Injections
    if (due(ovf_q, cyc, e)) begin
      vif.ovf_valid <= 1'b1;
      vif.ovf_tag   <= e.a;
    end else begin
      vif.ovf_valid <= 1'b0;
    end
    if (due(stall_q, cyc, e)) begin
      vif.stall_valid <= 1'b1;
      vif.stall_ch    <= e.a;
      sb.raise(e.a, fv_sch_ut_sb::C_STALL);
    end else begin
      vif.stall_valid <= 1'b0;
    end
    // Interrupt records
    if (vif.ev_valid === 1'b1 && !ev_off) begin
      ev_off = 1'b1;
      ev_t_o = cyc;
    end
    if (vif.ev_valid === 1'b1 && vif.ev_ready === 1'b1) begin
      sb.irq(int'(vif.ev_ch), int'(vif.ev_cause), ev_t_o);
      ev_off = 1'b0;
    end
    vif.ev_ready <= ($urandom_range(0, 99) < irq_rdy_pct);
  endfunction
endclass
