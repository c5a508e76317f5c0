// fv_nbr_ut_tq: reconstruction's side of nbr, as two threads: for every MB whose ME-final
// write-back is done, in pipeline order, the query thread waits for nbr_sb_cf_nxt[TAG] > DEP,
// sends the total_coeff query and checks the answer against fv_nbr_ut_exp; the write-back
// thread then sends, in order and as soon as nbr takes it, the coding-final write-back of a
// random record: I_PCM for an I_PCM kind and as a fallback of any kind (then
// every total_coeff is 16), zero counts for skipped MBs, random counts 0..16 and random edges
// otherwise. At the transfer the model's coding-final field is updated, the scoreboard
// counter and (P, B) the motion report are expected, and (I, P) the model's colocated record
// is expected as the next colocated write.
class fv_nbr_ut_tq;
  virtual fv_nbr_if vif;
  fv_nbr_ut_trk trk;
  fv_nbr_ut_mon mon;
  fv_nbr_ut_mem mem;
  int offer_pct;
  int ready_pct;
  int gap_max;
  int pcm_pct;
  int nr_checked;
  int wc_sent;
  int pcm_sent;
  fv_nbr_ut_lat lat;
  int wc_close;  // write-backs within 4 cycles of the previous one
  local longint last_wc;
  local logic [FV_NNR_W-1:0] rsp[$];
  local int outstanding;
  local fv_nbr_ut_mb wc_q[$];
  local int ep_q;  // epoch of the MB of the query thread
  local int ep_w;  // epoch of the MB of the write-back thread

  function new(virtual fv_nbr_if vif, fv_nbr_ut_trk trk, fv_nbr_ut_mon mon, fv_nbr_ut_mem mem);
    this.vif  = vif;
    this.trk  = trk;
    this.mon  = mon;
    this.mem  = mem;
    offer_pct = 100;
    ready_pct = 100;
    gap_max   = 0;
    pcm_pct   = 6;
    lat       = new("total_coeff");
  endfunction

  task init();
    vif.nq_valid <= 1'b0;
    vif.nq_data  <= '0;
    vif.nr_ready <= 1'b0;
    vif.wc_valid <= 1'b0;
    vif.wc_data  <= '0;
  endtask

  function int sb(int tag);
    return int'(vif.sb_cf[tag*(FV_POS_W+1)+:FV_POS_W+1]);
  endfunction

  local task collect();
    bit rdy;
    rdy = 1'b0;
    forever begin
      @(posedge vif.clk);
      if (vif.rst_n && vif.nr_valid && rdy) begin
        if (outstanding == 0) fv_ut_report::error("total_coeff response without a query");
        else outstanding--;
        lat.got(trk.cyc);
        rsp.push_back(vif.nr_data);
      end
      rdy = $urandom_range(1, 100) <= ready_pct;
      vif.nr_ready <= rdy;
    end
  endtask

  local function void decide(fv_nbr_ut_mb m);
    bit skip;
    m.pcm = m.mbk == int'(FV_MBK_IPCM) || $urandom_range(1, 100) <= pcm_pct;
    skip  = m.mbk == int'(FV_MBK_P_SKIP) || m.mbk == int'(FV_MBK_B_SKIP);
    for (int b = 0; b < 24; b++) begin
      if (m.pcm) m.nnz[b] = 16;
      else if (skip) m.nnz[b] = 0;
      else m.nnz[b] = ($urandom_range(0, 2) == 0) ? 0 : $urandom_range(0, 16);
    end
    for (int i = 0; i < 16; i++) begin
      m.eby[i] = byte'($urandom());
      m.ery[i] = byte'($urandom());
    end
    for (int i = 0; i < 8; i++) begin
      m.ebcb[i] = byte'($urandom());
      m.ebcr[i] = byte'($urandom());
      m.ercb[i] = byte'($urandom());
      m.ercr[i] = byte'($urandom());
    end
  endfunction

  local function bit live(int e);
    return trk.epoch == e;
  endfunction

  // Reset under traffic: queries, responses and write-backs in flight are dropped
  function void reset();
    rsp.delete();
    wc_q.delete();
    outstanding = 0;
    lat.clear();
  endfunction

  local task send_nq(fv_nbr_ut_mb m);
    while ($urandom_range(1, 100) > offer_pct && live(ep_q)) @(posedge vif.clk);
    if (!live(ep_q)) return;
    vif.nq_valid <= 1'b1;
    vif.nq_data  <= m.mbh();
    do @(posedge vif.clk); while (!(vif.nq_ready && vif.rst_n) && live(ep_q));
    if (!live(ep_q)) return;
    outstanding++;
    lat.sent(trk.cyc);
    vif.nq_valid <= 1'b0;
    vif.nq_data  <= ~m.mbh();
  endtask

  local task send_wc(fv_nbr_ut_mb m);
    fv_nbr_ut_mem::req_t w;
    while ($urandom_range(1, 100) > offer_pct && live(ep_w)) @(posedge vif.clk);
    if (!live(ep_w)) return;
    vif.wc_valid <= 1'b1;
    vif.wc_data  <= m.nwc();
    do @(posedge vif.clk); while (!(vif.wc_ready && vif.rst_n) && live(ep_w));
    if (!live(ep_w)) return;
    vif.wc_valid <= 1'b0;
    vif.wc_data  <= ~m.nwc();
    m.wc_cyc = trk.cyc;
    void'(nbrut_wc(m.tag, m.mbx, m.mby, m.slice, int'(m.pcm)));
    mon.expect_sb(1, m, trk.cyc);
    if (m.ft != FT_I) mon.expect_mot(m, trk.cyc);
    if (m.ft != FT_B) begin
      w.mb   = m;
      w.drop = 1'b0;
      for (int c = 0; c < 4; c++) w.words[c] = nbrut_col(m.tag, m.mbx, m.mby, c);
      if (fv_nbr_ut_brk::fault("colw")) w.words[0] = w.words[0] ^ 1;
      mem.exp_wr.push_back(w);
    end
    m.wc_done = 1'b1;
    if (wc_sent != 0 && trk.cyc - last_wc <= 4) wc_close++;
    last_wc = trk.cyc;
    wc_sent++;
    if (m.pcm) pcm_sent++;
  endtask

  task serve();
    forever begin
      fv_nbr_ut_mb                m;
      logic        [FV_NNR_W-1:0] r;
      logic        [FV_NNR_W-1:0] e;
      while (!(trk.nq_next < trk.wm_next)) @(posedge vif.clk);
      m    = trk.pipe[trk.nq_next];
      ep_q = trk.epoch;
      repeat ($urandom_range(0, gap_max)) @(posedge vif.clk);
      if (m.depv) while (sb(m.tag) <= m.dep && live(ep_q)) @(posedge vif.clk);
      send_nq(m);
      while (rsp.size() == 0 && live(ep_q)) @(posedge vif.clk);
      if (!live(ep_q)) continue;
      r = rsp.pop_front();
      e = fv_nbr_ut_exp::nr_data(m);
      if (fv_nbr_ut_brk::fault("nnz")) e[0] = !e[0];
      if (r !== e) begin
        fv_nbr_ut_brk::error("nnz", $sformatf(
                             "%s: total_coeff response NA %h NB %h, expected NA %h NB %h (AVL %b)",
                             m.describe(),
                             r[FV_NNR_NA_LSB+:8*FV_NNR_NA_W],
                             r[FV_NNR_NB_LSB+:8*FV_NNR_NB_W],
                             e[FV_NNR_NA_LSB+:8*FV_NNR_NA_W],
                             e[FV_NNR_NB_LSB+:8*FV_NNR_NB_W],
                             m.avl
                             ));
      end
      nr_checked++;
      decide(m);
      if (!live(ep_q)) continue;
      wc_q.push_back(m);
      trk.nq_next++;
    end
  endtask

  // Coding-final write-backs in order, as soon as the MB's query is done
  task write_back();
    forever begin
      fv_nbr_ut_mb m;
      while (wc_q.size() == 0) @(posedge vif.clk);
      m    = wc_q.pop_front();
      ep_w = trk.epoch;
      if ($urandom_range(0, 1) != 0) repeat ($urandom_range(0, gap_max)) @(posedge vif.clk);
      send_wc(m);
      if (!live(ep_w)) continue;
      trk.tq_next++;
    end
  endtask

  task run();
    fork
      collect();
      serve();
      write_back();
    join_none
  endtask
endclass
