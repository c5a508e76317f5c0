// fv_ime_ut_nbr: the neighbor unit as the coarse search sees it (doc/interfaces.rst, neighbor
// scoreboard, neighbor context interface). Scoreboard: per tag, nbr_sb_me_nxt is 1 + POS of the
// latest ME-final write-back; each MB's write-back is applied in coding order, wb_min ..
// wb_max cycles after its record transfers (a long_pct share of them long_min .. long_max
// cycles), and the counter returns to 0 in the cycle after the run's last write-back. In the
// ahead mode every counter shows all MBs of the tag's frame final. Predictor queries are
// accepted with ready_pct and answered after 0 .. rsp_max cycles; FIN = 1 when DEPV = 0 or the
// counter shown passes DEP at service time, with the MB's predictors, else FIN = 0 with junk
// predictors. Checks: each query carries the MB header of the next P or B MB still waiting for
// its predictor, one query outstanding, and a query after FIN = 0 only once the counter shown
// in the cycle before has passed DEP.
class fv_ime_ut_nbr;
  virtual fv_ime_if vif;
  fv_ime_ut_trk trk;
  int ready_pct;
  int rsp_max;
  int wb_min;
  int wb_max;
  int long_pct;
  int long_min;
  int long_max;
  bit ahead;
  int queries;
  int requeries;
  int fin0;
  int waited_fin0;  // FIN = 0 answers whose MB then waited for the counter
  local int cnt[FV_TAG_N];
  local int shown[FV_TAG_N];  // value shown in the cycle that ended at this edge
  local int shown_prev[FV_TAG_N];  // value shown in the cycle before
  local bit clear_next[FV_TAG_N];
  local fv_ime_ut_mb wb_mb[$];
  local longint wb_due[$];
  local bit out;  // query outstanding
  local int rsp_wait;
  local bit rsp_valid;
  local fv_ime_ut_mb q_mb;
  local bit last_fin0;  // the previous answer to the head MB had FIN = 0
  local bit pq_seen;  // pq_valid seen high in the previous cycle (without transfer)
  local bit pr_pend;

  function new(virtual fv_ime_if vif, fv_ime_ut_trk trk);
    this.vif = vif;
    this.trk = trk;
  endfunction

  function bit idle();
    return wb_mb.size() == 0 && !out;
  endfunction

  task init();
    vif.pq_ready  <= 1'b0;
    vif.pr_valid  <= 1'b0;
    vif.pr_data   <= '0;
    vif.sb_me_nxt <= '0;
  endtask

  // Reset: counters cleared, write-backs and the outstanding query dropped (their frames ended)
  function void reset();
    foreach (wb_mb[i]) wb_mb[i].frame.aborted = 1'b1;
    wb_mb.delete();
    wb_due.delete();
    for (int t = 0; t < FV_TAG_N; t++) begin
      cnt[t]        = 0;
      shown[t]      = 0;
      shown_prev[t] = 0;
      clear_next[t] = 1'b0;
    end
    out       = 1'b0;
    rsp_valid = 1'b0;
    last_fin0 = 1'b0;
    pq_seen   = 1'b0;
  endfunction

  local function logic [FV_TAG_N*(FV_POS_W+1)-1:0] sb_word();
    logic [FV_TAG_N*(FV_POS_W+1)-1:0] w;
    for (int t = 0; t < FV_TAG_N; t++) w[t*(FV_POS_W+1)+:FV_POS_W+1] = (FV_POS_W + 1)'(cnt[t]);
    return w;
  endfunction

  local function bit fin_of(fv_ime_ut_mb mb);
    return mb.depv == 0 || shown[mb.tag] > mb.dep;
  endfunction

  task step();
    logic [FV_NPR_W-1:0] d;
    for (int t = 0; t < FV_TAG_N; t++) begin
      shown_prev[t] = shown[t];
      shown[t]      = cnt[t];
    end
    // Write-backs of transferred records, in coding order, at most one per cycle
    while (trk.wb_q.size() != 0) begin
      fv_ime_ut_mb mb;
      longint      due;
      mb  = trk.wb_q.pop_front();
      due = trk.cyc + longint'($urandom_range(wb_min, wb_max));
      if ($urandom_range(1, 100) <= long_pct)
        due = trk.cyc + longint'($urandom_range(long_min, long_max));
      if (wb_due.size() != 0 && due <= wb_due[$]) due = wb_due[$] + 1;
      wb_mb.push_back(mb);
      wb_due.push_back(due);
    end
    for (int t = 0; t < FV_TAG_N; t++) begin
      if (clear_next[t]) begin
        cnt[t]        = 0;
        clear_next[t] = 1'b0;
      end
    end
    if (wb_mb.size() != 0 && wb_due[0] <= trk.cyc) begin
      fv_ime_ut_mb mb;
      mb = wb_mb.pop_front();
      void'(wb_due.pop_front());
      cnt[mb.tag] = mb.pos + 1;
      if (mb.flg[FV_MBF_RUN_LAST]) begin
        clear_next[mb.tag] = 1'b1;
        mb.frame.wb_done   = 1'b1;
      end
    end
    if (ahead) begin
      for (int i = 0; i < trk.acc_q.size(); i++) begin
        if (!clear_next[trk.acc_q[i].tag]) cnt[trk.acc_q[i].tag] = trk.acc_q[i].frame.mbs.size();
      end
    end
    // Response transfer
    if (rsp_valid && vif.pr_valid && vif.pr_ready) begin
      rsp_valid = 1'b0;
      out       = 1'b0;
      if (pr_pend) begin
        void'(trk.nbr_q.pop_front());
        last_fin0 = 1'b0;
      end else begin
        last_fin0 = 1'b1;
      end
    end
    // Query transfer
    if (vif.pq_valid && !pq_seen && trk.nbr_q.size() != 0 && last_fin0) begin
      fv_ime_ut_mb mb;
      mb = trk.nbr_q[0];
      if (mb.depv != 0 && shown_prev[mb.tag] <= mb.dep) begin
        fv_ut_report::error($sformatf(
                            "predictor query again with nbr_sb_me_nxt %0d, DEP %0d (%s)",
                            shown_prev[mb.tag],
                            mb.dep,
                            mb.describe()
                            ));
      end
    end
    pq_seen = vif.pq_valid && !vif.pq_ready;
    if (vif.pq_valid && vif.pq_ready) begin
      queries++;
      if (out) fv_ut_report::error("predictor query while another is outstanding");
      if (trk.nbr_q.size() == 0) begin
        fv_ut_report::error("predictor query without a P or B MB waiting for its predictor");
      end else begin
        q_mb = trk.nbr_q[0];
        q_mb.queries++;
        if (q_mb.queries > 1) requeries++;
        if (vif.pq_data !== q_mb.mbh()) begin
          fv_ut_report::error(
            $sformatf(
            "predictor query header %h, expected %h (%s)", vif.pq_data, q_mb.mbh(), q_mb.describe()
            ));
        end
        out      = 1'b1;
        rsp_wait = $urandom_range(0, rsp_max);
      end
    end
    // Response
    if (out && !rsp_valid) begin
      if (rsp_wait == 0) begin
        d       = '0;
        pr_pend = fin_of(q_mb);
        if (pr_pend) begin
          d[FV_NPR_PMV_LSB+:FV_NPR_PMV_N*FV_NPR_PMV_W] = q_mb.pmv_field();
        end else begin
          for (int l = 0; l < FV_NLIST; l++) begin
            d[FV_NPR_PMV_LSB+l*FV_NPR_PMV_W+:FV_NPR_PMV_W] = FV_NPR_PMV_W'($urandom);
          end
          fin0++;
        end
        d[FV_NPR_FIN_LSB] = pr_pend;
        rsp_valid         = 1'b1;
        vif.pr_data <= d;
      end else begin
        rsp_wait--;
      end
    end
    vif.pr_valid  <= rsp_valid;
    vif.pq_ready  <= ($urandom_range(1, 100) <= ready_pct);
    vif.sb_me_nxt <= sb_word();
  endtask
endclass
