// fv_sch_ut_sb: scoreboard of the command processor testbench. Every output is checked against
// the specification through the reference classes: the three MB command streams (coding order
// across runs, every header field, run boundaries only at group ends of best-effort frames and
// at frame ends of real-time ones, the one-more-MB end of an aborted run with sch_abort set),
// the group-start events (fields, RUNF against the runs seen on the MB streams, each before its
// segment's MBs), the row QP requests (fields, TAG, each before its row), the frame-parameter
// table entry at each run's first MB, the descriptor fetches (address, burst, once per
// descriptor, ring order), the status area of every completed descriptor (code, error fields,
// byte count, slices, ring index, times, ring end), the frame ordering rule, sch_abort only on
// tags of frames with an error cause, the settled core-domain registers (TAIL, LAST_STATUS,
// LAST_DESC, BUSY, NEED_IDR, DESC_EMPTY, CH_BS_WR_PTR, CH_REF_BYTES, CH_DL_MISS, error capture),
// the timer period and the interrupt cause records. Tag reserve (doc/sched.rst): the
// valid table entries of best-effort runs (CLS 0) are counted every cycle and may never exceed
// FV_TAG_BE; the count's history gives, for the issue window of each best-effort group's last MB,
// whether a best-effort tag was free in some or in every cycle of it (the quantum rule's
// condition, checked by the tests).
class fv_sch_ut_sb;
  typedef longint cyc_q_t[$];

  virtual fv_sch_ut_if vif;
  fv_sch_ut_chan       chans         [];
  longint              cyc;
  int                  tdiv;
  // Stream state: 0 src, 1 rfc, 2 nbr
  fv_sch_ut_frame      cur_fr        [3       ];
  int                  cur_tag       [3       ];
  bit                  in_run        [3       ];
  fv_sch_ut_frame      cur_grp_fr;
  int                  cur_grp_tag;
  // Observations for the tests
  int                  run_ch        [$       ];  // src stream: channel of each run in start order
  int                  run_groups    [$       ];  // groups of each run
  bit                  run_frm_end   [$       ];  // run ended at the frame's last MB
  int                  run_seq       [$       ];  // submission number of the run's descriptor
  longint              run_start_cyc [$       ];
  int                  mbs           [3       ];
  int                  grps;
  int                  rqs;
  int                  stat_writes;
  bit                  preempted_seen[];
  // Timer check
  longint              last_tick_cyc;
  int                  last_tick;
  bit                  tick_known;
  // Settling of the core-domain registers
  longint              last_change   [];
  fv_sch_ut_frame      tag_fr        [FV_TAG_N];  // frame of each tag's latest run (src)
  // Tag reserve: best-effort table entries valid (now, the most seen, each change), the cycles
  // at which each stream took each MB, and per best-effort run and group end (key: run index *
  // 256 + groups of the run) whether a best-effort tag was free in some or every cycle of the
  // window in which the group's last MB was issued
  int                  be_tags_now;
  int                  be_tags_max;
  longint              be_chg_cyc    [$       ];
  int                  be_chg_cnt    [$       ];
  cyc_q_t              take_cyc      [3       ];
  bit                  dec_any[int];
  bit                  dec_all[int];
  // Status write in progress
  longint              st_addr;
  int                  st_ch;
  int                  st_tick_aw;

  localparam int C_SLICE = 1;
  localparam int C_FDONE = 2;
  localparam int C_FERR = 4;
  localparam int C_ABORT = 8;
  localparam int C_STALL = 16;
  localparam int C_EMPTY = 32;

  function new(virtual fv_sch_ut_if vif, fv_sch_ut_chan chans[]);
    this.vif       = vif;
    this.chans     = chans;
    preempted_seen = new[chans.size()];
    last_change    = new[chans.size()];
  endfunction

  // ---- Descriptor checks (doc/formats.rst, descriptor checks; doc/sched.rst, outcome) -------
  static function bit bad_ofs(int v);
    return v == 7 || v == 8 || v == 9;
  endfunction

  function int eff_slh(fv_sch_ut_chan c, fv_sch_ut_desc d);
    return (d.slice_h == 3) ? c.slice_h : d.slice_h;
  endfunction

  // Immediate outcome of the descriptor at TAIL, or FV_ST_OK when it starts
  function int check_code(fv_sch_ut_chan c, fv_sch_ut_desc d);
    bit bad;
    if (d.fetch_resp != 0) return FV_ST_BUS_ERR;
    // CTRL word
    bad = d.ftype == 3 || (d.idr && d.ftype != 0) || d.dbf_idc == 3;
    bad |= bad_ofs(d.alpha) || bad_ofs(d.beta);
    bad |= d.qp_ovr && d.qp > 51;
    bad |= eff_slh(c, d) == FV_SLH_FRAME && c.cls == FV_CLS_BE;
    // Crop and size
    bad |= d.crop_w == 0 || d.crop_h == 0;
    bad |= (d.crop_w % 2) != 0 || (d.crop_h % 2) != 0;
    bad |= (d.crop_x % 2) != 0 || (d.crop_y % 2) != 0;
    bad |= 16 * d.wmb() > CFG_MAX_WIDTH || 16 * d.hmb() > CFG_MAX_HEIGHT;
    // Strides
    bad |= (d.y_stride % 16) != 0 || (d.c_stride % 16) != 0;
    bad |= d.y_stride < d.crop_x + d.crop_w;
    // Sequence size
    bad |= !d.idr && c.has_seq && (d.wmb() != c.seq_w || d.hmb() != c.seq_h);
    if (bad) return FV_ST_BAD_DESC;
    if (!d.idr && c.need_idr) return FV_ST_NEED_IDR;
    if (d.ftype == FV_FTYPE_B && c.cls == FV_CLS_RT && c.late_skip && d.late) begin
      return FV_ST_SKIPPED_LATE;
    end
    return FV_ST_OK;
  endfunction

  // ---- Frames ------------------------------------------------------------------------------
  // The started frame of channel ch, created at its first sign (MB, event or request)
  function fv_sch_ut_frame frame_of(int ch, string what);
    fv_sch_ut_chan  c;
    fv_sch_ut_desc  d;
    fv_sch_ut_frame fr;
    int             code;
    if (ch >= chans.size()) begin
      fv_sch_ut_log::error($sformatf("%s of channel %0d, beyond NUM_CH", what, ch));
      return null;
    end
    c = chans[ch];
    if (c.cur != null) return c.cur;
    if (c.ring_empty()) begin
      fv_sch_ut_log::error($sformatf("%s of channel %0d, which has no descriptor", what, ch));
      return null;
    end
    d = c.ring[c.tail];
    if (!c.fetched) begin
      fv_sch_ut_log::error($sformatf("%s: %s started before its fetch", what, d.str()));
    end
    code = check_code(c, d);
    if (code != FV_ST_OK) begin
      fv_sch_ut_log::error($sformatf(
                           "%s: %s started, expected immediate code %0d", what, d.str(), code));
    end
    fr = new(d, c.cls, eff_slh(c, d), -1, c.stg_cnt, d.idr ? 0 : c.fnum_next);
    if (d.ftype != FV_FTYPE_B) c.fnum_next = (fr.fnum + 1) % 256;
    if (d.idr) begin
      c.need_idr = 1'b0;
      c.has_seq  = 1'b1;
      c.seq_w    = fr.w;
      c.seq_h    = fr.h;
    end
    fr.ring_start = c.wptr;
    fr.ring_end   = c.wptr;
    fr.bytes      = 0;
    c.cur         = fr;
    return fr;
  endfunction

  // ---- Field extraction --------------------------------------------------------------------
  function longint ftab_fld(int tag, int lsb, int w);
    logic [FV_FTB_W-1:0] e;
    logic [FV_FTB_W-1:0] sh;
    e  = vif.ftab[tag*FV_FTB_W+:FV_FTB_W];
    sh = e >> lsb;
    return longint'(sh[63:0]) & ((w >= 64) ? -1 : ((longint'(1) << w) - 1));
  endfunction

  static function int mfld(logic [FV_MBH_W-1:0] m, int lsb, int w);
    logic [FV_MBH_W-1:0] sh;
    sh = m >> lsb;
    return int'(sh[31:0]) & ((1 << w) - 1);
  endfunction

  static function int sx(int v, int w);
    return (v >= (1 << (w - 1))) ? v - (1 << w) : v;
  endfunction

  function void cmp(string what, longint got, longint exp, string ctx);
    if (got != exp) begin
      fv_sch_ut_log::error(
        $sformatf("%s: %s is %0d (0x%0h), expected %0d (0x%0h)", ctx, what, got, got, exp, exp));
    end
  endfunction

  // Frame-parameter table entry of the run with tag t whose first MB is k of frame fr
  function void check_ftab(fv_sch_ut_frame fr, int t, int k);
    fv_sch_ut_desc d;
    fv_sch_ut_chan c;
    string         ctx;
    d   = fr.d;
    c   = chans[fr.ch];
    ctx = $sformatf("table entry %0d of %s at k %0d", t, fr.str(), k);
    if (vif.ftab_vld[t] !== 1'b1) fv_sch_ut_log::error({ctx, ": not valid at the run's first MB"});
    cmp("CH", ftab_fld(t, FV_FTB_CH_LSB, FV_FTB_CH_W), fr.ch, ctx);
    cmp("FT", ftab_fld(t, FV_FTB_FT_LSB, FV_FTB_FT_W), fr.ft, ctx);
    cmp("IDR", ftab_fld(t, FV_FTB_IDR_LSB, 1), d.idr, ctx);
    // HDR on a resumed run is not stated by the specification; checked on a frame's first run
    if (k == 0) cmp("HDR", ftab_fld(t, FV_FTB_HDR_LSB, 1), d.idr | d.spspps, ctx);
    cmp("CLS", ftab_fld(t, FV_FTB_CLS_LSB, FV_FTB_CLS_W), c.cls, ctx);
    cmp("MBWM1", ftab_fld(t, FV_FTB_MBWM1_LSB, FV_FTB_MBWM1_W), fr.w - 1, ctx);
    cmp("MBHM1", ftab_fld(t, FV_FTB_MBHM1_LSB, FV_FTB_MBHM1_W), fr.h - 1, ctx);
    cmp("CROPX", ftab_fld(t, FV_FTB_CROPX_LSB, FV_FTB_CROPX_W), d.crop_x, ctx);
    cmp("CROPY", ftab_fld(t, FV_FTB_CROPY_LSB, FV_FTB_CROPY_W), d.crop_y, ctx);
    cmp("CROPW", ftab_fld(t, FV_FTB_CROPW_LSB, FV_FTB_CROPW_W), d.crop_w, ctx);
    cmp("CROPH", ftab_fld(t, FV_FTB_CROPH_LSB, FV_FTB_CROPH_W), d.crop_h, ctx);
    cmp("SFMT", ftab_fld(t, FV_FTB_SFMT_LSB, FV_FTB_SFMT_W), d.fmt, ctx);
    cmp("SRCY", ftab_fld(t, FV_FTB_SRCY_LSB, FV_FTB_SRCY_W), d.badr(0), ctx);
    cmp("SRCU", ftab_fld(t, FV_FTB_SRCU_LSB, FV_FTB_SRCU_W), d.badr(1), ctx);
    if (d.fmt) cmp("SRCV", ftab_fld(t, FV_FTB_SRCV_LSB, FV_FTB_SRCV_W), d.badr(2), ctx);
    cmp("SSTRY", ftab_fld(t, FV_FTB_SSTRY_LSB, FV_FTB_SSTRY_W), d.y_stride, ctx);
    cmp("SSTRC", ftab_fld(t, FV_FTB_SSTRC_LSB, FV_FTB_SSTRC_W), d.c_stride, ctx);
    cmp("RECY", ftab_fld(t, FV_FTB_RECY_LSB, FV_FTB_RECY_W), d.badr(10), ctx);
    cmp("RECC", ftab_fld(t, FV_FTB_RECC_LSB, FV_FTB_RECC_W), d.badr(11), ctx);
    if (fr.ft != FV_FTYPE_I) begin
      cmp("REFY0", ftab_fld(t, FV_FTB_REFY_LSB, FV_FTB_REFY_W), d.badr(4), ctx);
      cmp("REFC0", ftab_fld(t, FV_FTB_REFC_LSB, FV_FTB_REFC_W), d.badr(5), ctx);
    end
    if (fr.ft == FV_FTYPE_B) begin
      cmp("REFY1", ftab_fld(t, FV_FTB_REFY_LSB + FV_FTB_REFY_W, FV_FTB_REFY_W), d.badr(7), ctx);
      cmp("REFC1", ftab_fld(t, FV_FTB_REFC_LSB + FV_FTB_REFC_W, FV_FTB_REFC_W), d.badr(8), ctx);
      cmp("COLR", ftab_fld(t, FV_FTB_COLR_LSB, FV_FTB_COLR_W), d.badr(9), ctx);
    end else begin
      cmp("COLW", ftab_fld(t, FV_FTB_COLW_LSB, FV_FTB_COLW_W), d.badr(12), ctx);
    end
    cmp("QP", ftab_fld(t, FV_FTB_QP_LSB, FV_FTB_QP_W), d.qp, ctx);
    cmp("QPOVR", ftab_fld(t, FV_FTB_QPOVR_LSB, 1), d.qp_ovr, ctx);
    cmp("RCM", ftab_fld(t, FV_FTB_RCM_LSB, FV_FTB_RCM_W), c.rcm, ctx);
    cmp("SLH", ftab_fld(t, FV_FTB_SLH_LSB, FV_FTB_SLH_W), fr.slh, ctx);
    cmp("DIDC", ftab_fld(t, FV_FTB_DIDC_LSB, FV_FTB_DIDC_W), d.dbf_idc, ctx);
    cmp("DALPHA", ftab_fld(t, FV_FTB_DALPHA_LSB, FV_FTB_DALPHA_W), d.alpha, ctx);
    cmp("DBETA", ftab_fld(t, FV_FTB_DBETA_LSB, FV_FTB_DBETA_W), d.beta, ctx);
    cmp("CQPO", ftab_fld(t, FV_FTB_CQPO_LSB, FV_FTB_CQPO_W), c.cqpo, ctx);
    cmp("FNUM", ftab_fld(t, FV_FTB_FNUM_LSB, FV_FTB_FNUM_W), fr.fnum, ctx);
    cmp("POC", ftab_fld(t, FV_FTB_POC_LSB, FV_FTB_POC_W), d.poc & 255, ctx);
    cmp("IDRID", ftab_fld(t, FV_FTB_IDRID_LSB, FV_FTB_IDRID_W), d.idr_pic_id, ctx);
    cmp("LEVEL", ftab_fld(t, FV_FTB_LEVEL_LSB, FV_FTB_LEVEL_W), c.level, ctx);
    cmp("STGB", ftab_fld(t, FV_FTB_STGB_LSB, FV_FTB_STGB_W), c.stg_base, ctx);
    cmp("STGSZ", ftab_fld(t, FV_FTB_STGSZ_LSB, FV_FTB_STGSZ_W), c.stg_size, ctx);
    cmp("DBSV", ftab_fld(t, FV_FTB_DBSV_LSB, FV_FTB_DBSV_W), c.save_base, ctx);
    cmp("RUNR", ftab_fld(t, FV_FTB_RUNR_LSB, 1), k != 0, ctx);
    cmp("RUNY0", ftab_fld(t, FV_FTB_RUNY0_LSB, FV_FTB_RUNY0_W), fr.mb[k].y, ctx);
    cmp("FME", ftab_fld(t, FV_FTB_FME_LSB, 1), vif.reg_fme_en, ctx);
    cmp("SAMEREF", ftab_fld(t, FV_FTB_SAMEREF_LSB, 1),
        (fr.ft == FV_FTYPE_B) && (d.adr[4] == d.adr[7]), ctx);
  endfunction

  // ---- MB command streams ------------------------------------------------------------------
  // Returns the frame of an accepted MB (null on a fatal mismatch) and its index k
  function fv_sch_ut_frame mb(int s, logic [FV_MBH_W-1:0] m, output int k_out);
    int             tag;
    int             ch;
    int             flg;
    int             k;
    bit             abt_end;
    string          ctx;
    fv_sch_ut_frame fr;
    fv_sch_ut_mb_t  e;
    localparam int RUNMASK = (1 << FV_MBF_RUN_FIRST) | (1 << FV_MBF_RUN_LAST);
    localparam int ABTFLG = (1 << FV_MBF_FRM_LAST) | (1 << FV_MBF_RUN_LAST) |
        (1 << FV_MBF_GRP_LAST) | (1 << FV_MBF_SLC_LAST);
    k_out = -1;
    mbs[s]++;
    take_cyc[s].push_back(cyc);
    tag = mfld(m, FV_MBH_TAG_LSB, FV_MBH_TAG_W);
    ch  = mfld(m, FV_MBH_CH_LSB, FV_MBH_CH_W);
    flg = mfld(m, FV_MBH_FLG_LSB, FV_MBH_FLG_W);
    ctx = $sformatf("stream %0d MB %0d", s, mbs[s]);
    if (!in_run[s]) begin
      if (!flg[FV_MBF_RUN_FIRST]) begin
        fv_sch_ut_log::error({ctx, ": first MB of a run without RUN_FIRST"});
      end
      fr = frame_of(ch, ctx);
      if (fr == null) return null;
      if (fr.next_k[s] >= fr.n) begin
        fv_sch_ut_log::error($sformatf(
                             "%s: run of channel %0d after the end of %s", ctx, ch, fr.str()));
        return null;
      end
      if (!fr.mb[fr.next_k[s]].flg[FV_MBF_GRP_FIRST]) begin
        fv_sch_ut_log::error(
          $sformatf("%s: run starts inside a group of %s (k %0d)", ctx, fr.str(), fr.next_k[s]));
      end
      in_run[s]  = 1'b1;
      cur_fr[s]  = fr;
      cur_tag[s] = tag;
      if (s == 0) begin
        check_ftab(fr, tag, fr.next_k[s]);
        run_ch.push_back(ch);
        run_groups.push_back(0);
        run_frm_end.push_back(1'b0);
        run_seq.push_back(fr.d.seq);
        run_start_cyc.push_back(cyc);
        fr.runs_started++;
        fr.run_tag.push_back(tag);
        tag_fr[tag] = fr;
      end
    end else begin
      fr = cur_fr[s];
      if (flg[FV_MBF_RUN_FIRST]) fv_sch_ut_log::error({ctx, ": RUN_FIRST inside a run"});
    end
    k = fr.next_k[s];
    if (k >= fr.n) begin
      fv_sch_ut_log::error($sformatf("%s: more MBs than %s has", ctx, fr.str()));
      return null;
    end
    e       = fr.mb[k];
    ctx     = $sformatf("%s (%s k %0d)", ctx, fr.str(), k);
    abt_end = fr.abort_req && flg[FV_MBF_RUN_LAST];
    cmp("TAG", tag, cur_tag[s], ctx);
    cmp("CH", ch, fr.ch, ctx);
    cmp("FT", mfld(m, FV_MBH_FT_LSB, FV_MBH_FT_W), fr.ft, ctx);
    cmp("MBX", mfld(m, FV_MBH_MBX_LSB, FV_MBH_MBX_W), e.x, ctx);
    cmp("MBY", mfld(m, FV_MBH_MBY_LSB, FV_MBH_MBY_W), e.y, ctx);
    cmp("POS", mfld(m, FV_MBH_POS_LSB, FV_MBH_POS_W), e.pos, ctx);
    if (!abt_end) begin
      cmp("DEPV", mfld(m, FV_MBH_DEPV_LSB, 1), e.depv, ctx);
      if (e.depv) cmp("DEP", mfld(m, FV_MBH_DEP_LSB, FV_MBH_DEP_W), e.dep, ctx);
      cmp("GROW", mfld(m, FV_MBH_GROW_LSB, FV_MBH_GROW_W), e.grow, ctx);
      cmp("AVL", mfld(m, FV_MBH_AVL_LSB, FV_MBH_AVL_W), e.avl, ctx);
      cmp("FLG (without RUN_*)", flg & ~RUNMASK, e.flg, ctx);
      cmp("QP", mfld(m, FV_MBH_QP_LSB, FV_MBH_QP_W), e.qp, ctx);
      cmp("STG", mfld(m, FV_MBH_STG_LSB, FV_MBH_STG_W), (fr.stg_base + e.y) % fr.stg_cnt, ctx);
      cmp("BTOP0", sx(mfld(m, FV_MBH_BTOP_LSB, FV_MBH_BTOP_W), FV_MBH_BTOP_W), e.btop0, ctx);
      cmp("BTOP1", sx(mfld(m, FV_MBH_BTOP_LSB + FV_MBH_BTOP_W, FV_MBH_BTOP_W), FV_MBH_BTOP_W),
          e.btop1, ctx);
      if (flg[FV_MBF_RUN_LAST] && !e.flg[FV_MBF_GRP_LAST]) begin
        fv_sch_ut_log::error({ctx, ": run ends inside a group"});
      end
      if (flg[FV_MBF_RUN_LAST] && fr.cls == FV_CLS_RT && k != fr.n - 1) begin
        fv_sch_ut_log::error({ctx, ": a real-time run ends before the frame's last MB"});
      end
      if (k == fr.n - 1 && !flg[FV_MBF_RUN_LAST]) begin
        fv_sch_ut_log::error({ctx, ": frame's last MB without RUN_LAST"});
      end
    end else if ((flg & ABTFLG) != ABTFLG) begin
      fv_sch_ut_log::error(
        $sformatf(
        "%s: aborted run's last MB flags 0x%0h lack FRM_, RUN_, GRP_ or SLC_LAST", ctx, flg));
    end
    fr.next_k[s] = k + 1;
    // RUNF of the group's event and TAG of the row's QP request, against the MB stream
    if (s == 1 && !fr.abort_req && e.flg[FV_MBF_GRP_FIRST]) begin
      int j;
      j = fr.ev_of_group(e.y / 4);
      if (fr.ev_runf[j] < 0) fv_sch_ut_log::error({ctx, ": MB before its group-start event"});
      else cmp("RUNF of the group's event", fr.ev_runf[j], flg[FV_MBF_RUN_FIRST], ctx);
    end
    if (s == 1 && !fr.abort_req && CFG_ROWS_IN_TURN != 0 && e.flg[FV_MBF_ROW_FIRST] &&
        fr.ev_runf[fr.ev_of_group(
        e.y / 4
      )+e.grow] < 0) begin
      fv_sch_ut_log::error({ctx, ": row's first MB before its row-start event"});
    end
    if (s == 0 && !fr.abort_req && e.flg[FV_MBF_ROW_FIRST]) begin
      if (fr.rq_tag[e.y] < 0) fv_sch_ut_log::error({ctx, ": row's first MB before its QP request"});
      else cmp("TAG of the row's QP request", fr.rq_tag[e.y], tag, ctx);
    end
    if (s == 0 && vif.stat_busy[fr.ch] !== 1'b1) begin
      fv_sch_ut_log::error({ctx, ": CH_STATUS.BUSY is 0 while the frame is dispatched"});
    end
    if (abt_end && vif.sch_abort[tag] !== 1'b1) begin
      fv_sch_ut_log::error({ctx, ": the aborted run ends without sch_abort of its tag"});
    end
    if (s == 0) begin
      if (k == 0) begin
        fr.first_src_seen = 1'b1;
        fr.first_src_tick = vif.stat_tick;
      end
      if (e.flg[FV_MBF_GRP_FIRST]) run_groups[$]++;
      if (fr.cls == FV_CLS_BE && e.flg[FV_MBF_GRP_LAST] && k != fr.n - 1) grp_end_window();
    end
    if (flg[FV_MBF_RUN_LAST]) begin
      in_run[s] = 1'b0;
      if (abt_end) fr.next_k[s] = fr.n;
      if (s == 0) run_frm_end[$] = (k == fr.n - 1) || abt_end;
      if (fr.next_k[0] == fr.n && fr.next_k[1] == fr.n && fr.next_k[2] == fr.n) fr.ended = 1'b1;
    end
    k_out = k;
    return fr;
  endfunction

  // ---- Tag reserve ---------------------------------------------------------------------------
  // Whether fewer than FV_TAG_BE best-effort entries were valid in some (any) and in every (all)
  // cycle from lo to hi
  function void be_free_in(longint lo, longint hi, output bit any, output bit all);
    any = 1'b0;
    all = 1'b1;
    for (int i = be_chg_cyc.size() - 1; i >= -1; i--) begin
      longint c0;
      longint c1;
      int     n;
      c0 = (i < 0) ? 0 : be_chg_cyc[i];
      c1 = (i == be_chg_cyc.size() - 1) ? hi + 1 : be_chg_cyc[i+1];
      n  = (i < 0) ? 0 : be_chg_cnt[i];
      if (c1 <= lo) break;
      if (c0 > hi) continue;
      if (n < FV_TAG_BE) any = 1'b1;
      else all = 1'b0;
    end
  endfunction

  // The last MB of a best-effort group (not the frame's last) taken by src now. The sequencer
  // decides on the run's end when it issues the MB into its header register, and again in every
  // cycle it holds it there (doc/sched.rst, run end); the issue follows the push of the MB
  // before it, which needs room in all three five-header FIFOs, so it comes after every stream
  // has taken the MB seven before it (one more than the FIFOs' depth, for the output register's
  // handover), and before src takes the MB. Four cycles more at the start cover the registered
  // count (st_be_tag_ok) and the sampling here.
  local function void grp_end_window();
    longint lo;
    int     idx;
    int     key;
    bit     any;
    bit     all;
    idx = mbs[0] - 1 - 7;
    lo  = 0;
    for (int q = 0; q < 3; q++) begin
      if (idx >= 0 && idx < take_cyc[q].size() && take_cyc[q][idx] > lo) lo = take_cyc[q][idx];
    end
    be_free_in(lo - 4, cyc, any, all);
    key          = (run_ch.size() - 1) * 256 + run_groups[$];
    dec_any[key] = any;
    dec_all[key] = all;
  endfunction

  // Best-effort table entries valid in this cycle: at most FV_TAG_BE (doc/sched.rst, tag reserve)
  local function void be_tags_step();
    int n;
    n = 0;
    for (int t = 0; t < FV_TAG_N; t++) begin
      if (vif.ftab_vld[t] === 1'b1 && ftab_fld(t, FV_FTB_CLS_LSB, FV_FTB_CLS_W) == FV_CLS_BE) n++;
    end
    if (n == be_tags_now) return;
    if (n > FV_TAG_BE && be_tags_now <= FV_TAG_BE) begin
      fv_sch_ut_log::error(
        $sformatf(
        "%0d valid table entries belong to best-effort runs, FV_TAG_BE is %0d", n, FV_TAG_BE));
    end
    be_tags_now = n;
    if (n > be_tags_max) be_tags_max = n;
    be_chg_cyc.push_back(cyc);
    be_chg_cnt.push_back(n);
  endfunction

  // ---- Group-start events ------------------------------------------------------------------
  function void grp(logic [FV_GRP_W-1:0] g);
    int             tag;
    int             ch;
    int             rrow;
    int             runf;
    int             j;
    string          ctx;
    fv_sch_ut_frame fr;
    fv_sch_ut_ev_t  e;
    grps++;
    tag  = int'(g[FV_GRP_TAG_LSB+:FV_GRP_TAG_W]);
    ch   = int'(g[FV_GRP_CH_LSB+:FV_GRP_CH_W]);
    rrow = int'(g[FV_GRP_RROW_LSB+:FV_GRP_RROW_W]);
    runf = int'(g[FV_GRP_RUNF_LSB]);
    ctx  = $sformatf("group event %0d", grps);
    if (runf && rrow == 0) begin
      fr = frame_of(ch, ctx);
      if (fr == null) return;
      cur_grp_fr  = fr;
      cur_grp_tag = tag;
    end else begin
      fr = cur_grp_fr;
      if (fr == null) begin
        fv_sch_ut_log::error({ctx, ": first event without RUNF"});
        return;
      end
    end
    // Staging slots: a group's rows take the next slots of the channel before its event
    if (fr.stg_base < 0) fr.stg_base = chans[fr.ch].stg_ctr;
    if (rrow == 0) begin
      chans[fr.ch].stg_ctr = (chans[fr.ch].stg_ctr + int'(g[FV_GRP_ROWS_LSB+:FV_GRP_ROWS_W])) %
          chans[fr.ch].stg_cnt;
    end
    if (fr.abort_req) return;  // the aborted run's remaining events are not defined
    j = fr.next_ev;
    if (j >= fr.ev.size()) begin
      fv_sch_ut_log::error($sformatf("%s: more events than %s has", ctx, fr.str()));
      return;
    end
    e   = fr.ev[j];
    ctx = $sformatf("%s (%s event %0d)", ctx, fr.str(), j);
    cmp("TAG", tag, cur_grp_tag, ctx);
    cmp("CH", ch, fr.ch, ctx);
    cmp("FT", g[FV_GRP_FT_LSB+:FV_GRP_FT_W], fr.ft, ctx);
    cmp("GY0", g[FV_GRP_GY0_LSB+:FV_GRP_GY0_W], e.gy0, ctx);
    cmp("ROWS", g[FV_GRP_ROWS_LSB+:FV_GRP_ROWS_W], e.rows, ctx);
    cmp("BTOP0", sx(int'(g[FV_GRP_BTOP_LSB+:FV_GRP_BTOP_W]), FV_GRP_BTOP_W), e.btop0, ctx);
    cmp("BTOP1", sx(int'(g[FV_GRP_BTOP_LSB+FV_GRP_BTOP_W+:FV_GRP_BTOP_W]), FV_GRP_BTOP_W), e.btop1,
        ctx);
    cmp("RIT", g[FV_GRP_RIT_LSB], e.rit, ctx);
    cmp("RROW", rrow, e.rrow, ctx);
    if (e.rrow == 0) begin
      cmp("FRMF", g[FV_GRP_FRMF_LSB], e.gy0 == 0, ctx);
    end
    fr.ev_runf[j] = runf;
    fr.next_ev    = j + 1;
  endfunction

  // ---- Row QP requests ---------------------------------------------------------------------
  function void rq(logic [FV_RCQ_W-1:0] q);
    int             ch;
    int             tag;
    int             j;
    string          ctx;
    fv_sch_ut_frame fr;
    rqs++;
    tag = int'(q[FV_RCQ_TAG_LSB+:FV_RCQ_TAG_W]);
    ch  = int'(q[FV_RCQ_CH_LSB+:FV_RCQ_CH_W]);
    ctx = $sformatf("row QP request %0d", rqs);
    fr  = frame_of(ch, ctx);
    if (fr == null || fr.abort_req) return;
    j = fr.next_rq;
    if (j >= fr.h) begin
      fv_sch_ut_log::error($sformatf("%s: more requests than %s has rows", ctx, fr.str()));
      return;
    end
    ctx = $sformatf("%s (%s row %0d)", ctx, fr.str(), j);
    if (vif.ftab_vld[tag] !== 1'b1) fv_sch_ut_log::error({ctx, ": TAG not valid"});
    else cmp("TAG's table CH", ftab_fld(tag, FV_FTB_CH_LSB, FV_FTB_CH_W), ch, ctx);
    cmp("FT", q[FV_RCQ_FT_LSB+:FV_RCQ_FT_W], fr.ft, ctx);
    cmp("POS", q[FV_RCQ_POS_LSB+:FV_RCQ_POS_W], fr.rq[j].pos, ctx);
    cmp("MBY", q[FV_RCQ_MBY_LSB+:FV_RCQ_MBY_W], fr.rq[j].mby, ctx);
    cmp("FRM0", q[FV_RCQ_FRM0_LSB], fr.rq[j].frm0, ctx);
    cmp("SLC0", q[FV_RCQ_SLC0_LSB], fr.rq[j].slc0, ctx);
    fr.rq_tag[j] = tag;
    fr.next_rq   = j + 1;
  endfunction

  // ---- Descriptor fetch and status write-back ----------------------------------------------
  function fv_sch_ut_chan chan_of_addr(longint a, output int idx);
    foreach (chans[i]) begin
      if (a >= chans[i].desc_base && a < chans[i].desc_base + 128 * chans[i].nring) begin
        idx = int'((a - chans[i].desc_base) / 128);
        return chans[i];
      end
    end
    idx = -1;
    return null;
  endfunction

  function void fetch(logic [FV_MRQ_W-1:0] r);
    longint        a;
    int            idx;
    fv_sch_ut_chan c;
    string         ctx;
    a   = longint'(r[FV_MRQ_ADDR_LSB+:FV_MRQ_ADDR_W]);
    ctx = $sformatf("descriptor read at 0x%0h", a);
    cmp("LEN", r[FV_MRQ_LEN_LSB+:FV_MRQ_LEN_W], 128 / FV_MEM_BEAT_B - 1, ctx);
    cmp("CLI", r[FV_MRQ_CLI_LSB+:FV_MRQ_CLI_W], FV_CLI_DESC, ctx);
    cmp("TAGV", r[FV_MRQ_TAGV_LSB], 0, ctx);
    c = chan_of_addr(a, idx);
    if (c == null || (a % 128) != 0) begin
      fv_sch_ut_log::error({ctx, ": not a descriptor address"});
      return;
    end
    cmp("CH", r[FV_MRQ_CH_LSB+:FV_MRQ_CH_W], c.ch, ctx);
    if (!c.en || !vif.reg_en) fv_sch_ut_log::error({ctx, ": channel or block disabled"});
    if (idx != c.tail) fv_sch_ut_log::error($sformatf("%s: index %0d, TAIL %0d", ctx, idx, c.tail));
    if (c.ring_empty()) fv_sch_ut_log::error({ctx, ": ring empty"});
    if (c.fetched) fv_sch_ut_log::error({ctx, ": descriptor read twice"});
    if ($test$plusargs("fv_trace")) $display("[%0t] fetch ch %0d index %0d", $time, c.ch, idx);
    c.fetched     = 1'b1;
    c.fetch_cycle = cyc;
    c.fetch_tick  = vif.stat_tick;
  endfunction

  // AW of a status write: record the target and the tick
  function void status_aw(logic [FV_MRQ_W-1:0] r);
    int            idx;
    fv_sch_ut_chan c;
    string         ctx;
    st_addr = longint'(r[FV_MRQ_ADDR_LSB+:FV_MRQ_ADDR_W]);
    ctx     = $sformatf("status write at 0x%0h", st_addr);
    cmp("LEN", r[FV_MRQ_LEN_LSB+:FV_MRQ_LEN_W], 32 / FV_MEM_BEAT_B - 1, ctx);
    cmp("CLI", r[FV_MRQ_CLI_LSB+:FV_MRQ_CLI_W], FV_CLI_DESC, ctx);
    cmp("TAGV", r[FV_MRQ_TAGV_LSB], 0, ctx);
    c     = chan_of_addr(st_addr, idx);
    st_ch = -1;
    if (c == null || (st_addr % 128) != 'h60) begin
      fv_sch_ut_log::error({ctx, ": not a status area"});
      return;
    end
    cmp("CH", r[FV_MRQ_CH_LSB+:FV_MRQ_CH_W], c.ch, ctx);
    if (idx != c.tail) fv_sch_ut_log::error($sformatf("%s: index %0d, TAIL %0d", ctx, idx, c.tail));
    st_ch      = c.ch;
    st_tick_aw = vif.stat_tick;
  endfunction

  // Write response of a status write: check the area, then apply the completion
  function void status_done(int unsigned w[8]);
    fv_sch_ut_chan  c;
    fv_sch_ut_desc  d;
    fv_sch_ut_frame fr;
    int             code;
    int             cli;
    int             resp;
    int             wr;
    longint         ea;
    int             bytes;
    int             slices;
    int unsigned    stat0;
    string          ctx;
    if (st_ch < 0) return;
    c  = chans[st_ch];
    d  = c.ring[c.tail];
    fr = (c.cur != null && c.cur.d == d) ? c.cur : null;
    stat_writes++;
    ctx    = $sformatf("status of %s", d.str());
    cli    = 0;
    resp   = 0;
    wr     = 0;
    ea     = 0;
    bytes  = 0;
    slices = 0;
    if (fr != null) begin
      if (!fr.ended) fv_sch_ut_log::error({ctx, ": written before the frame's dispatch ended"});
      if (fr.runs_done != fr.runs_started) begin
        fv_sch_ut_log::error(
          $sformatf(
          "%s: written after %0d of %0d runs' done reports", ctx, fr.runs_done, fr.runs_started));
      end
      case (d.inject)
        fv_sch_ut_desc::INJ_ABORT: code = FV_ST_ABORTED;
        fv_sch_ut_desc::INJ_OVF:   code = FV_ST_STG_OVF;
        fv_sch_ut_desc::INJ_BUSERR: begin
          code = FV_ST_BUS_ERR;
          cli  = d.inj_cli;
          resp = d.inj_resp;
          wr   = d.inj_wr;
          ea   = d.inj_addr;
        end
        default:                   code = FV_ST_OK;
      endcase
      slices = fr.slices;
      bytes  = fr.bytes;
      if (fr.first_src_seen && (w[4] > fr.first_src_tick + 1 || w[4] + 1 < fr.first_src_tick)) begin
        fv_sch_ut_log::error(
          $sformatf("%s: T_START %0d, first MB accepted at tick %0d", ctx, w[4], fr.first_src_tick
          ));
      end
      if (w[5] > st_tick_aw) fv_sch_ut_log::error({ctx, ": T_END after the status write request"});
      if (w[5] < fr.last_done_tick) begin
        fv_sch_ut_log::error({ctx, ": T_END before the last done report"});
      end
      if (c.cls == FV_CLS_RT && $signed(w[5] - d.deadline) > 0) c.dl_miss++;
    end else begin
      // A frame skipped late is counted in CH_DL_MISS as well (register map: CH_DL_MISS.COUNT,
      // real-time frames completed after their deadline or skipped late)
      code = check_code(c, d);
      if (code == FV_ST_SKIPPED_LATE) c.dl_miss++;
      if (code == FV_ST_OK) fv_sch_ut_log::error({ctx, ": completed without running"});
      if (code == FV_ST_BUS_ERR) begin
        cli  = FV_CLI_DESC;
        resp = d.fetch_resp;
        ea   = d.addr;
      end
      if (w[4] != w[5]) fv_sch_ut_log::error({ctx, ": T_START differs from T_END"});
      if (w[5] < c.fetch_tick) fv_sch_ut_log::error({ctx, ": T_END before the descriptor read"});
      if (w[5] > st_tick_aw) fv_sch_ut_log::error({ctx, ": T_END after the status write request"});
    end
    stat0 = code | (cli << 8) | (resp << 12) | (wr << 14) | ((int'(ea >> 32) & 255) << 16) |
        (1 << 31);
    cmp("STAT0", w[0], stat0, ctx);
    cmp("ERR_ADDR", w[1], ea & 32'hffff_ffff, ctx);
    cmp("BYTE_COUNT", w[2], bytes, ctx);
    cmp("STAT3", w[3], slices | (c.tail << 16), ctx);
    cmp("RING_END", w[6], c.wptr, ctx);
    cmp("reserved word", w[7], 0, ctx);
    if ($test$plusargs("fv_trace")) begin
      $display("[%0t] status %s code %0d T_END %0d deadline %0d", $time, ctx, code, w[5],
               d.deadline);
    end
    // Completion
    if (code != FV_ST_OK && code != FV_ST_SKIPPED_LATE) c.need_idr = 1'b1;
    d.done_cyc  = cyc;
    // CH_REF_BYTES: the reference traffic of a frame that ran; not stated for the others
    c.ref_known = fr != null && code == FV_ST_OK;
    if (fr != null) c.ref_bytes = 256 * fr.fills;
    c.codes.push_back(code);
    c.done_seq.push_back(d.seq);
    c.completed++;
    c.last_desc = c.tail;
    c.tail      = (c.tail + 1) % c.nring;
    c.fetched   = 1'b0;
    if (fr != null) c.cur = null;
    if (code == FV_ST_OK || code == FV_ST_SKIPPED_LATE) raise(c.ch, C_FDONE);
    else if (code != FV_ST_ABORTED) raise(c.ch, C_FERR);
    if (c.tail == c.head) raise(c.ch, C_EMPTY);
    last_change[c.ch] = cyc;
  endfunction

  // ---- Reports the testbench sends ---------------------------------------------------------
  function void slice_done(int ch, int wptr, bit abt);
    fv_sch_ut_frame fr;
    fv_sch_ut_chan  c;
    c = chans[ch];
    if (abt) return;
    fr = c.cur;
    if (fr == null) fv_sch_ut_log::error($sformatf("slice of channel %0d without a frame", ch));
    else begin
      fr.slices++;
      fr.bytes += (wptr - c.wptr + c.bs_size) % c.bs_size;
      fr.ring_end = wptr;
    end
    c.wptr = wptr;
    raise(ch, C_SLICE);
    if ($test$plusargs("fv_trace")) $display("[%0t] slice ch %0d wptr %0d", $time, ch, wptr);
    last_change[ch] = cyc;
  endfunction

  function void err_report(logic [FV_MERR_W-1:0] e);
    fv_sch_ut_chan c;
    int            ch;
    ch = int'(e[FV_MERR_CH_LSB+:FV_MERR_CH_W]);
    c  = chans[ch];
    if (!c.err_vld) begin
      c.err_vld  = 1'b1;
      c.err_addr = longint'(e[FV_MERR_ADDR_LSB+:FV_MERR_ADDR_W]);
      c.err_cli  = int'(e[FV_MERR_CLI_LSB+:FV_MERR_CLI_W]);
      c.err_resp = int'(e[FV_MERR_RESP_LSB+:FV_MERR_RESP_W]);
      c.err_wr   = int'(e[FV_MERR_WR_LSB]);
    end
    last_change[c.ch] = cyc;
  endfunction

  // A cause raised by the state it reports (published in this cycle)
  function void raise(int ch, int cause);
    chans[ch].cause_exp |= cause;
    for (int b = 0; b < 6; b++) begin
      if (cause[b]) begin
        chans[ch].cause_t[b].push_back(cyc);
        chans[ch].cause_m[b].push_back(1'b0);
      end
    end
  endfunction

  // An interrupt record first offered at cycle t_o. A raise at cycle e is in the pending set
  // before the record is formed when e <= t_o - 4, and cannot be in it when e >= t_o: the
  // record carries every raise of the first kind not carried before, and at least one raise of
  // the first or second kind; a raise in between may be in this record or the next one. Every
  // raise is carried by some record (checked when the test ends a phase).
  function void irq(int ch, int cause, longint t_o);
    fv_sch_ut_chan c;
    bit            found;
    if (cause == 0) fv_sch_ut_log::error("interrupt record without a cause");
    if (ch >= chans.size()) begin
      fv_sch_ut_log::error($sformatf("interrupt record of channel %0d", ch));
      return;
    end
    c = chans[ch];
    if ($test$plusargs("fv_trace")) begin
      $display("[%0t] irq ch %0d cause 0x%0h offered at %0d", $time, ch, cause, t_o);
    end
    for (int b = 0; b < 6; b++) begin
      if (!cause[b]) continue;
      found = 1'b0;
      for (int i = c.cause_t[b].size() - 1; i >= 0; i--) begin
        if (c.cause_t[b][i] <= t_o - 4) begin
          c.cause_t[b].delete(i);
          c.cause_m[b].delete(i);
          found = 1'b1;
        end
      end
      if (!found && c.cause_t[b].size() > 0 && c.cause_t[b][0] <= t_o - 1) begin
        c.cause_t[b].delete(0);
        c.cause_m[b].delete(0);
        found = 1'b1;
      end
      foreach (c.cause_t[b][i]) if (c.cause_t[b][i] <= t_o - 1) c.cause_m[b][i] = 1'b1;
      if (!found) begin
        fv_sch_ut_log::error($sformatf("channel %0d: interrupt cause bit %0d without a raise", ch, b
                             ));
      end
    end
    c.cause_seen |= cause;
    c.cause_exp = 0;
    for (int b = 0; b < 6; b++) if (c.cause_t[b].size() > 0) c.cause_exp |= 1 << b;
  endfunction

  // ---- Per-cycle checks --------------------------------------------------------------------
  function void step();
    int t;
    cyc++;
    t = vif.stat_tick;
    if (!tick_known) begin
      tick_known    = 1'b1;
      last_tick     = t;
      last_tick_cyc = cyc;
    end else if (t != last_tick) begin
      if (t != last_tick + 1) begin
        fv_sch_ut_log::error($sformatf("TIMER.TICK %0d after %0d", t, last_tick));
      end
      if (cyc - last_tick_cyc != tdiv + 1 && last_tick != 0 && tdiv != 0) begin
        fv_sch_ut_log::error($sformatf(
                             "TIMER.TICK period %0d cycles, DIV %0d", cyc - last_tick_cyc, tdiv));
      end
      last_tick     = t;
      last_tick_cyc = cyc;
    end
    be_tags_step();
    // sch_abort only for tags of frames with an error cause
    for (int t = 0; t < FV_TAG_N; t++) begin
      if (vif.sch_abort[t] === 1'b1 && vif.ftab_vld[t] !== 1'b1) begin
        fv_sch_ut_log::error($sformatf("sch_abort[%0d] set on a free tag", t));
      end
      if (vif.sch_abort[t] === 1'b1 && tag_fr[t] != null && !tag_fr[t].abort_req && int'(ftab_fld(
          t, FV_FTB_CH_LSB, FV_FTB_CH_W
        )) == tag_fr[t].ch) begin
        fv_sch_ut_log::error(
          $sformatf("sch_abort[%0d] set for %s, which has no error cause", t, tag_fr[t].str()));
      end
    end
    foreach (chans[i]) begin
      fv_sch_ut_chan c;
      c = chans[i];
      if (vif.stat_preempted[i] === 1'b1) preempted_seen[i] = 1'b1;
      if (cyc - last_change[i] < 6) continue;
      cmp("CH_DESC_TAIL", vif.stat_tail[i*16+:16], c.tail, $sformatf("channel %0d", i));
      if (c.completed > 0) begin
        cmp("CH_STATUS.LAST_STATUS", vif.stat_last_status[i*8+:8], c.codes[$], $sformatf(
            "channel %0d", i));
        cmp("CH_STATUS.LAST_DESC", vif.stat_last_desc[i*16+:16], c.last_desc, $sformatf(
            "channel %0d", i));
      end
      // CH_DL_MISS: a mismatch is reported once, with the last completion, and the model
      // takes the register's value so that later frames are still checked one by one
      if (vif.stat_dl_miss[i*16+:16] != c.dl_miss) begin
        fv_sch_ut_log::error($sformatf(
                             "channel %0d: CH_DL_MISS %0d, expected %0d after %s (code %0d)",
                             i,
                             vif.stat_dl_miss[i*16+:16],
                             c.dl_miss,
                             c.ring[c.last_desc].str(),
                             c.codes[$]
                             ));
        c.dl_miss = vif.stat_dl_miss[i*16+:16];
      end
      cmp("CH_BS_WR_PTR", vif.stat_bs_wr_ptr[i*FV_RING_W+:FV_RING_W], c.wptr, $sformatf(
          "channel %0d", i));
      cmp("CH_ERR_INFO.VALID", vif.stat_err_vld[i], c.err_vld, $sformatf("channel %0d", i));
      // (copied when a frame completes, before its status write: checked while no frame runs)
      if (c.ref_known && c.cur == null) begin
        cmp("CH_REF_BYTES", vif.stat_ref_bytes[i*32+:32], c.ref_bytes, $sformatf("channel %0d", i));
      end
      cmp("CH_STATUS.DESC_EMPTY", vif.stat_desc_empty[i], c.tail == c.head, $sformatf(
          "channel %0d", i));
      if (c.cur == null && (c.ring_empty() || !c.en)) begin
        cmp("CH_STATUS.BUSY", vif.stat_busy[i], 0, $sformatf("idle channel %0d", i));
        cmp("CH_STATUS.NEED_IDR", vif.stat_need_idr[i], c.need_idr, $sformatf("idle channel %0d", i
            ));
      end
      if (c.err_vld) begin
        cmp("CH_ERR_ADDR", vif.stat_err_addr[i*FV_MEM_ADDR_W+:FV_MEM_ADDR_W], c.err_addr, $sformatf(
            "channel %0d", i));
        cmp("CH_ERR_INFO.CLIENT", vif.stat_err_cli[i*4+:4], c.err_cli, $sformatf("channel %0d", i));
        cmp("CH_ERR_INFO.RESP", vif.stat_err_resp[i*2+:2], c.err_resp, $sformatf("channel %0d", i));
        cmp("CH_ERR_INFO.WRITE", vif.stat_err_wr[i], c.err_wr, $sformatf("channel %0d", i));
      end
    end
  endfunction
endclass
