// fv_md_ut_nbr: the neighbor-context side of md (doc/interfaces.rst, Neighbor context interface,
// Neighbor scoreboard). Context queries: random ready; each must be the next MB in coding order
// (exactly one per MB), sent only once nbr_sb_cf_nxt[TAG] > DEP or DEPV = 0; the response
// (FIN = 1, the model's context of the MB) follows after a random delay and is held until
// ready. MVP queries: random ready; the response (fvm::predict_mv over the coding-final motion
// with the query's own partitions) after a random delay, held until ready. ME-final
// write-backs: random ready, each compared field by field with the model's FV_NWM of the next
// MB. The coding-final write-back of an MB (tq's) is modelled as the scoreboard update
// 1 + POS of its tag, in coding order, a random time after both its md to tq header and its
// ME-final write-back; the count returns to 0 a cycle after the run's last MB.
class fv_md_ut_nbr;
  virtual fv_md_if vif;
  fv_md_ut_cfg cfg;
  fv_md_ut_mb exp_cq[$];  // MBs whose context query is still due
  fv_md_ut_mb exp_wm[$];  // MBs whose write-back is still due
  fv_md_ut_mb cf_q[$];  // MBs waiting for their coding-final update, coding order
  longint cf_due[$];
  fv_md_ut_mb cur_f;  // MB of md's latest fme header transfer (the MB in F)
  fv_md_ut_mb cur_cq;  // MB of the latest context query (md's chroma reads follow its response)
  int sb[FV_TAG_N];
  int sb_zero_tag;  // tag whose count returns to 0 next cycle, -1 if none
  // Context response
  bit cr_on;
  longint cr_at;
  logic [FV_NCR_W-1:0] cr_d;
  bit cq_seen;  // cq_valid was high at the previous sample
  // MVP responses
  logic [FV_NMR_W-1:0] mr_q[$];
  longint mr_at[$];
  bit mr_on;
  int n_cq;
  int n_mq;
  int n_wm;
  int n_bad;
  bit verbose;  // +md_verbose: one line per query

  function new(virtual fv_md_if v, fv_md_ut_cfg c);
    vif     = v;
    cfg     = c;
    verbose = $test$plusargs("md_verbose");
    flush();
  endfunction

  function void add(fv_md_ut_mb mb);
    exp_cq.push_back(mb);
    exp_wm.push_back(mb);
  endfunction

  function bit busy();
    return exp_cq.size() != 0 || exp_wm.size() != 0 || cf_q.size() != 0 || cr_on ||
        mr_q.size() != 0 || mr_on;
  endfunction

  // The coding-final update of MB mb may be scheduled once both its transfers happened
  function void maybe_cf(fv_md_ut_mb mb);
    longint t;
    if (mb.t_hdr < 0 || mb.t_wm < 0) return;
    t = (mb.t_hdr > mb.t_wm) ? mb.t_hdr : mb.t_wm;
    cf_q.push_back(mb);
    cf_due.push_back(t + fv_md_ut_cfg::urand(cfg.cf_lat_max, cfg.cf_lat_min));
  endfunction

  function void check_wm(fv_md_ut_mb mb, logic [FV_NWM_W-1:0] d);
    logic [FV_NWM_W-1:0] e = mb.nwm();
    if (d === e) return;
    n_bad++;
    fv_md_ut_log::bad(
      "write-back (FV_NWM)", $sformatf(
      "ME-final write-back of %s (%s): %s", mb.name(), mbk_name(mb.mbk()), nwm_diff(d, e)));
  endfunction

  static function string nwm_diff(logic [FV_NWM_W-1:0] d, logic [FV_NWM_W-1:0] e);
    string s = "";
    if (d[FV_NWM_MBH_LSB+:FV_NWM_MBH_W] !== e[FV_NWM_MBH_LSB+:FV_NWM_MBH_W])
      s = {
        s,
        $sformatf(
          " MBH %h exp %h;", d[FV_NWM_MBH_LSB+:FV_NWM_MBH_W], e[FV_NWM_MBH_LSB+:FV_NWM_MBH_W]
        )
      };
    if (d[FV_NWM_MBK_LSB+:FV_NWM_MBK_W] !== e[FV_NWM_MBK_LSB+:FV_NWM_MBK_W])
      s = {
        s,
        $sformatf(
          " MBK %0d exp %0d;", d[FV_NWM_MBK_LSB+:FV_NWM_MBK_W], e[FV_NWM_MBK_LSB+:FV_NWM_MBK_W]
        )
      };
    for (int k = 0; k < 8; k++) begin
      if (d[FV_NWM_REF_LSB+k*2+:2] !== e[FV_NWM_REF_LSB+k*2+:2])
        s = {
          s,
          $sformatf(" REF[%0d] %0d exp %0d;", k, d[FV_NWM_REF_LSB+k*2+:2], e[FV_NWM_REF_LSB+k*2+:2])
        };
      if (d[FV_NWM_MV_LSB+k*FV_MV2_W+:FV_MV2_W] !== e[FV_NWM_MV_LSB+k*FV_MV2_W+:FV_MV2_W])
        s = {
          s,
          $sformatf(
            " MV[%0d] %s exp %s;",
            k,
            fmt_mv(
              d[FV_NWM_MV_LSB+k*FV_MV2_W+:FV_MV2_W]
            ),
            fmt_mv(
              e[FV_NWM_MV_LSB+k*FV_MV2_W+:FV_MV2_W]
            )
          )
        };
    end
    for (int b = 0; b < 16; b++) begin
      if (d[FV_NWM_I4M_LSB+4*b+:4] !== e[FV_NWM_I4M_LSB+4*b+:4])
        s = {
          s,
          $sformatf(" I4M[%0d] %0d exp %0d;", b, d[FV_NWM_I4M_LSB+4*b+:4], e[FV_NWM_I4M_LSB+4*b+:4])
        };
    end
    return s;
  endfunction

  static function string fmt_mv(logic [FV_MV2_W-1:0] v);
    return $sformatf("(%0d, %0d)", sx(longint'(v[0+:FV_MV_W]), FV_MV_W),
                     sx(longint'(v[FV_MV_W+:FV_MV_W]), FV_MV_W));
  endfunction

  function void sample (longint cyc);
    // Context query
    if (vif.cq_valid && !cq_seen && exp_cq.size() != 0) begin
      fv_md_ut_mb m = exp_cq[0];
      if (m.g[G_DEPV] != 0 && sb[m.tag] <= m.g[G_DEP])
        fv_md_ut_log::bad("context query", $sformatf(
                          "context query of %s with DEP %0d while the scoreboard is %0d",
                          m.name(),
                          m.g[G_DEP],
                          sb[m.tag]
                          ));
    end
    cq_seen = vif.cq_valid && !vif.cq_ready;
    if (cr_on && vif.cr_valid && vif.cr_ready) cr_on = 1'b0;
    if (vif.cq_valid && vif.cq_ready) begin
      n_cq++;
      if (exp_cq.size() == 0) fv_md_ut_log::bad("context query", "context query without an MB due");
      else begin
        fv_md_ut_mb m = exp_cq.pop_front();
        if (vif.cq_data !== m.mbh())
          fv_md_ut_log::bad(
            "context query", $sformatf(
            "context query %h, expected the header of %s (%h)", vif.cq_data, m.name(), m.mbh()));
        if (cr_on)
          fv_md_ut_log::bad("context query",
                            "context query before the previous response was taken");
        m.t_cq = cyc;
        cur_cq = m;
        cr_d   = m.ncr();
        cr_at  = cyc + fv_md_ut_cfg::urand(cfg.cr_lat_max, 1);
        cr_on  = 1'b1;
        if (verbose)
          $display(
            "[%0d] context query of %s: SKMV (%0d, %0d) DREF %0d %0d, expected %s",
            cyc,
            m.name(),
            m.g[G_SKMVX],
            m.g[G_SKMVY],
            m.g[G_DREF],
            m.g[G_DREF+1],
            mbk_name(
              m.mbk()
            )
          );
      end
    end
    // MVP query
    if (vif.mq_valid && vif.mq_ready) begin
      logic [FV_NMQ_W-1:0] d = vif.mq_data;
      logic [FV_NMR_W-1:0] r = '0;
      logic [FV_MBH_W-1:0] h = d[FV_NMQ_MBH_LSB+:FV_NMQ_MBH_W];
      int                  pt = int'(d[FV_NMQ_PT_LSB+:FV_NMQ_PT_W]);
      n_mq++;
      if (cur_f == null || h !== cur_f.mbh()) begin
        fv_md_ut_log::bad("MVP query", $sformatf(
                          "MVP query with header %h: not the MB in F (%s)",
                          h,
                          (cur_f == null) ? "none" : cur_f.name()
                          ));
      end else begin
        for (int e = 0; e < 8; e++) begin
          logic [FV_MV2_W-1:0] v = d[FV_NMQ_MV_LSB+e*FV_MV2_W+:FV_MV2_W];
          void'(mdut_mvp_cur(
            e,
            sx(
              longint'(d[FV_NMQ_REF_LSB+e*FV_REFIDX_W+:FV_REFIDX_W]), FV_REFIDX_W
            ),
            sx(
              longint'(v[0+:FV_MV_W]), FV_MV_W
            ),
            sx(
              longint'(v[FV_MV_W+:FV_MV_W]), FV_MV_W)
          ));
        end
        if (mdut_mvp(cur_f.fid, cur_f.g[G_MBX], cur_f.g[G_MBY], pt) != 0)
          fv_md_ut_log::bad("MVP query", "glue: MVP query not computed");
        for (int e = 0; e < 8; e++) begin
          r[FV_NMR_MVP_LSB+e*FV_MV2_W+:FV_MV2_W] =
            mv2(mdut_mvp_get(2 * e), mdut_mvp_get(2 * e + 1));
        end
      end
      if (verbose)
        $display(
          "[%0d] MVP query PT %0d ref %h mv %h: response %h",
          cyc,
          pt,
          d[FV_NMQ_REF_LSB+:8*FV_REFIDX_W],
          d[FV_NMQ_MV_LSB+:8*FV_MV2_W],
          r
        );
      mr_q.push_back(r);
      mr_at.push_back(cyc + fv_md_ut_cfg::urand(cfg.mr_lat_max, 1));
    end
    if (mr_on && vif.mr_valid && vif.mr_ready) begin
      mr_on = 1'b0;
      void'(mr_q.pop_front());
      void'(mr_at.pop_front());
    end
    // ME-final write-back
    if (vif.wm_valid && vif.wm_ready) begin
      n_wm++;
      if (exp_wm.size() == 0)
        fv_md_ut_log::bad("write-back (FV_NWM)", "ME-final write-back without an MB due");
      else begin
        fv_md_ut_mb m = exp_wm.pop_front();
        check_wm(m, vif.wm_data);
        m.t_wm = cyc;
        maybe_cf(m);
      end
    end
    // Scoreboard
    if (sb_zero_tag >= 0) begin
      sb[sb_zero_tag] = 0;
      sb_zero_tag     = -1;
    end
    if (cf_q.size() != 0 && cf_due[0] <= cyc) begin
      fv_md_ut_mb m = cf_q.pop_front();
      void'(cf_due.pop_front());
      sb[m.tag] = m.g[G_POS] + 1;
      if (m.g[G_FLG][FV_MBF_RUN_LAST]) sb_zero_tag = m.tag;
    end
  endfunction

  function void drive(longint cyc);
    logic [FV_TAG_N*(FV_POS_W+1)-1:0] s;
    for (int t = 0; t < FV_TAG_N; t++) s[t*(FV_POS_W+1)+:FV_POS_W+1] = (FV_POS_W + 1)'(sb[t]);
    vif.sb_cf_nxt <= s;
    vif.cq_ready  <= fv_md_ut_cfg::chance(cfg.cq_ready_pct);
    vif.mq_ready  <= fv_md_ut_cfg::chance(cfg.mq_ready_pct);
    vif.wm_ready  <= fv_md_ut_cfg::chance(cfg.wm_ready_pct);
    vif.cr_valid  <= cr_on && cr_at <= cyc;
    vif.cr_data   <= cr_d;
    if (!mr_on && mr_q.size() != 0 && mr_at[0] <= cyc) mr_on = 1'b1;
    vif.mr_valid <= mr_on;
    if (mr_q.size() != 0) vif.mr_data <= mr_q[0];
  endfunction

  function void flush();
    exp_cq.delete();
    exp_wm.delete();
    cf_q.delete();
    cf_due.delete();
    mr_q.delete();
    mr_at.delete();
    cur_f       = null;
    cur_cq      = null;
    cr_on       = 1'b0;
    mr_on       = 1'b0;
    cq_seen     = 1'b0;
    sb_zero_tag = -1;
    foreach (sb[t]) sb[t] = 0;
    if (vif != null) begin
      vif.cr_valid <= 1'b0;
      vif.mr_valid <= 1'b0;
    end
  endfunction
endclass
