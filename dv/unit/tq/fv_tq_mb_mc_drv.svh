// fv_tq_mb_mc_drv: producer of the mc-to-tq prediction handoff of inter MBs (same protocol
// as md-to-tq): writes the 24 prediction words of the next inter MB in random order with
// random gaps, then offers the MB header; it may run ahead of the md handoff by the two halves.
class fv_tq_mb_mc_drv;

  virtual fv_tq_mb_if vif;
  fv_tq_mb_md_drv     md;
  int                 gap_pct     = 20;
  int                 sent;
  local int           wh;
  local int           free;
  local fv_tq_mb_txn  cur;
  local int           words  [$];

  function new(virtual fv_tq_mb_if vif, fv_tq_mb_md_drv md);
    this.vif = vif;
    this.md  = md;
  endfunction

  task run();
    int w;
    vif.mc_wr_en     <= 1'b0;
    vif.mc_hdr_valid <= 1'b0;
    wh   = 0;
    free = 2;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        vif.mc_wr_en     <= 1'b0;
        vif.mc_hdr_valid <= 1'b0;
        wh   = 0;
        free = 2;
        cur  = null;
        continue;
      end
      if (vif.mc_rel === 1'b1) begin
        free++;
        if (free > 2) fv_ut_report::error("mc_tq: release pulse without a half owned by tq");
      end
      vif.mc_wr_en <= 1'b0;
      if (vif.mc_hdr_valid && vif.mc_hdr_ready) begin
        vif.mc_hdr_valid <= 1'b0;
        sent++;
        free--;
        wh  = 1 - wh;
        cur = null;
      end else if (vif.mc_hdr_valid) begin
        continue;
      end
      if (cur == null) begin
        if (free < 1 || md.mc_q.size() == 0 || $urandom_range(0, 99) < gap_pct) continue;
        cur = md.mc_q.pop_front();
        words.delete();
        for (int i = 0; i < FV_SRCW_N; i++) words.push_back(i);
        words.shuffle();
      end
      if (words.size() > 0) begin
        if ($urandom_range(0, 99) < gap_pct) continue;
        w = words.pop_front();
        vif.mc_wr_en   <= 1'b1;
        vif.mc_wr_half <= wh[0];
        vif.mc_wr_addr <= FV_SRCW_AW'(w);
        vif.mc_wr_data <= cur.srcw_word(w, 1'b1);
      end else if ($urandom_range(0, 99) >= gap_pct) begin
        vif.mc_hdr_valid <= 1'b1;
        vif.mc_hdr_data  <= cur.mbh(cur.flg[FV_MBF_QPD]);
      end
    end
  endtask
endclass
