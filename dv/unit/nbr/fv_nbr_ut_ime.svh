// fv_nbr_ut_ime: the coarse search's side of nbr, as its own thread (doc/interfaces.rst,
// neighbor context interface and wait rule): for every MB in pipeline order (at most `window`
// MBs ahead of tq) a 16x16 predictor query at MB entry; after a FIN = 0 answer it waits for
// nbr_sb_me_nxt[TAG] > DEP and queries again. FIN is checked against the counter seen at the
// query transfer (above DEP: FIN must be 1) and at the response (not above DEP: FIN must be 0);
// a FIN = 1 response must carry the model's PMV of each list from the ME-final field (PMV[1]
// = 0 unless B). Responses are taken with probability ready_pct per cycle.
class fv_nbr_ut_ime;
  virtual fv_nbr_if                vif;
  fv_nbr_ut_trk                    trk;
  int                              offer_pct;
  int                              ready_pct;
  int                              gap_max;
  int                              checked;
  int                              fin0;  // FIN = 0 answers (retried)
  fv_nbr_ut_lat                    lat;
  local logic       [FV_NPR_W-1:0] rsp                                [$];
  local int                        outstanding;
  local int                        ep;  // epoch of the MB in service

  function new(virtual fv_nbr_if vif, fv_nbr_ut_trk trk);
    this.vif  = vif;
    this.trk  = trk;
    offer_pct = 100;
    ready_pct = 100;
    gap_max   = 0;
    lat       = new("predictor");
  endfunction

  task init();
    vif.pq_valid <= 1'b0;
    vif.pq_data  <= '0;
    vif.pr_ready <= 1'b0;
  endtask

  function int sb(int tag);
    return int'(vif.sb_me[tag*(FV_POS_W+1)+:FV_POS_W+1]);
  endfunction

  local task collect();
    bit rdy;
    rdy = 1'b0;
    forever begin
      @(posedge vif.clk);
      if (vif.rst_n && vif.pr_valid && rdy) begin
        if (outstanding == 0) fv_ut_report::error("predictor response without a query");
        else outstanding--;
        lat.got(trk.cyc);
        rsp.push_back(vif.pr_data);
      end
      rdy = $urandom_range(1, 100) <= ready_pct;
      vif.pr_ready <= rdy;
    end
  endtask

  local function bit live();
    return trk.epoch == ep;
  endfunction

  // Reset under traffic: queries and responses in flight are dropped
  function void reset();
    rsp.delete();
    outstanding = 0;
    lat.clear();
  endfunction

  // Offers the query until it transfers; returns the counter seen at the transfer
  local task send(fv_nbr_ut_mb m, output int sb_q);
    sb_q = 0;
    while ($urandom_range(1, 100) > offer_pct && live()) @(posedge vif.clk);
    if (!live()) return;
    vif.pq_valid <= 1'b1;
    vif.pq_data  <= m.mbh();
    do @(posedge vif.clk); while (!(vif.pq_ready && vif.rst_n) && live());
    if (!live()) return;
    sb_q = sb(m.tag);
    outstanding++;
    lat.sent(trk.cyc);
    vif.pq_valid <= 1'b0;
    vif.pq_data  <= ~m.mbh();
  endtask

  local function void check(fv_nbr_ut_mb m, logic [FV_NPR_W-1:0] r, int sb_q, int sb_r, int try_n);
    bit fin;
    bit flt;
    fin = r[FV_NPR_FIN_LSB];
    if (!m.depv && !fin) fv_ut_report::error($sformatf("%s: FIN = 0 with DEPV = 0", m.describe()));
    if (m.depv && sb_q > m.dep && !fin) begin
      fv_ut_report::error($sformatf(
                          "%s: FIN = 0 although nbr_sb_me_nxt was %0d > DEP %0d at the query",
                          m.describe(),
                          sb_q,
                          m.dep
                          ));
    end
    if (m.depv && sb_r <= m.dep && fin) begin
      fv_ut_report::error($sformatf(
                          "%s: FIN = 1 although nbr_sb_me_nxt is %0d <= DEP %0d at the response",
                          m.describe(),
                          sb_r,
                          m.dep
                          ));
    end
    if (try_n > 0 && !fin) begin
      fv_ut_report::error($sformatf("%s: FIN = 0 on the query repeated after the wait", m.describe()
                          ));
    end
    if (!fin) return;
    void'(nbrut_pr(m.tag, m.mbx, m.mby, m.slice));
    flt = fv_nbr_ut_brk::fault("pmv");
    for (int l = 0; l < FV_NLIST; l++) begin
      int ex;
      int ey;
      int gx;
      int gy;
      ex = (l == 0 || m.ft == FT_B) ? nbrut_get(2 * l) : 0;
      ey = (l == 0 || m.ft == FT_B) ? nbrut_get(2 * l + 1) : 0;
      if (flt && l == 0) ex++;
      gx = mv_x(r[FV_NPR_PMV_LSB+l*FV_NPR_PMV_W+:FV_NPR_PMV_W]);
      gy = mv_y(r[FV_NPR_PMV_LSB+l*FV_NPR_PMV_W+:FV_NPR_PMV_W]);
      if (gx != ex || gy != ey) begin
        fv_nbr_ut_brk::error(
          "pmv", $sformatf(
          "%s: PMV[%0d] %s, expected %s", m.describe(), l, mv_str(gx, gy), mv_str(ex, ey)));
      end
    end
    checked++;
  endfunction

  task serve();
    forever begin
      fv_nbr_ut_mb m;
      int          try_n;
      bit          fin;
      while (!(trk.ime_next < trk.pipe.size() && trk.ime_next - trk.tq_next < trk.window)) begin
        @(posedge vif.clk);
      end
      m  = trk.pipe[trk.ime_next];
      ep = trk.epoch;
      repeat ($urandom_range(0, gap_max)) @(posedge vif.clk);
      if (!live()) continue;
      try_n = 0;
      fin   = 1'b0;
      while (!fin) begin
        int                  sb_q;
        int                  sb_r;
        logic [FV_NPR_W-1:0] r;
        send(m, sb_q);
        while (rsp.size() == 0 && live()) @(posedge vif.clk);
        if (!live()) break;
        sb_r = sb(m.tag);
        r    = rsp.pop_front();
        check(m, r, sb_q, sb_r, try_n);
        fin = r[FV_NPR_FIN_LSB];
        if (!fin) begin
          fin0++;
          while (sb(m.tag) <= m.dep && live()) @(posedge vif.clk);
          try_n++;
        end
      end
      if (!live()) continue;
      m.ime_done = 1'b1;
      trk.ime_next++;
    end
  endtask

  task run();
    fork
      collect();
      serve();
    join_none
  endtask
endclass
