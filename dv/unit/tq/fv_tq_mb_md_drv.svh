// fv_tq_mb_md_drv: producer of the md-to-tq handoff (doc/interfaces.rst, stage handoff):
// owns write half wh while its free count is at least 1, writes the source (and for intra
// MBs the prediction) in random word order with random gaps, raises the header in a later
// cycle, hands the half over on the transfer, and counts a half free again in the cycle after
// each release pulse. It also writes the frame-parameter table entry of a frame's tag before
// the frame's first MB, and hands every MB to the mc producer (inter MBs) and the scoreboard.
class fv_tq_mb_md_drv;

  virtual fv_tq_mb_if vif;
  fv_tq_mb_gen        gen;
  fv_tq_mb_sb         sb;
  fv_tq_mb_txn        mc_q    [$];
  int                 to_send;
  int                 sent;
  int                 gap_pct      = 20;
  local int           wh;
  local int           free;
  local fv_tq_mb_txn  cur;
  local int           words   [$];

  function new(virtual fv_tq_mb_if vif, fv_tq_mb_gen gen, fv_tq_mb_sb sb, int to_send);
    this.vif     = vif;
    this.gen     = gen;
    this.sb      = sb;
    this.to_send = to_send;
  endfunction

  local function void start_mb();
    logic [FV_FTB_W-1:0] e;
    cur = gen.next();
    if (cur.is_inter()) mc_q.push_back(cur);
    words.delete();
    for (int w = 0; w < FV_SRCW_N; w++) words.push_back(FV_MDB_SRC0 + w);
    if (cur.is_intra()) for (int w = 0; w < FV_SRCW_N; w++) words.push_back(FV_MDB_PRED0 + w);
    words.shuffle();
    if (cur.flg[FV_MBF_FRM_FIRST]) begin
      // The entry of a tag changes only while no MB of the tag is in flight
      for (int i = 0; i < FV_FTB_W; i += 32) e[i+:32] = $urandom;
      e[FV_FTB_CH_LSB+:FV_FTB_CH_W]     = FV_FTB_CH_W'(cur.tag);
      e[FV_FTB_FT_LSB+:FV_FTB_FT_W]     = FV_FTB_FT_W'(cur.ft);
      e[FV_FTB_CQPO_LSB+:FV_FTB_CQPO_W] = FV_FTB_CQPO_W'(cur.cqpo);
      vif.ftab[cur.tag*FV_FTB_W+:FV_FTB_W] <= e;
      vif.ftab_vld[cur.tag]                <= 1'b1;
    end
  endfunction

  task run();
    int w;
    vif.md_wr_en     <= 1'b0;
    vif.md_hdr_valid <= 1'b0;
    wh   = 0;
    free = 2;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        vif.md_wr_en     <= 1'b0;
        vif.md_hdr_valid <= 1'b0;
        wh   = 0;
        free = 2;
        cur  = null;
        mc_q.delete();
        continue;
      end
      if (vif.md_rel === 1'b1) begin
        free++;
        if (free > 2) fv_ut_report::error("md_tq: release pulse without a half owned by tq");
      end
      vif.md_wr_en <= 1'b0;
      if (vif.md_hdr_valid && vif.md_hdr_ready) begin
        vif.md_hdr_valid <= 1'b0;
        sb.handed(cur);
        sent++;
        free--;
        wh  = 1 - wh;
        cur = null;
      end else if (vif.md_hdr_valid) begin
        continue;
      end
      if (cur == null) begin
        if (free < 1 || sent >= to_send || $urandom_range(0, 99) < gap_pct) continue;
        start_mb();
      end
      if (words.size() > 0) begin
        if ($urandom_range(0, 99) < gap_pct) continue;
        w = words.pop_front();
        vif.md_wr_en   <= 1'b1;
        vif.md_wr_half <= wh[0];
        vif.md_wr_addr <= FV_MDB_AW'(w);
        vif.md_wr_data <= cur.srcw_word(w % FV_SRCW_N, w >= FV_MDB_PRED0);
      end else if ($urandom_range(0, 99) >= gap_pct) begin
        vif.md_hdr_valid <= 1'b1;
        vif.md_hdr_data  <= cur.mdr();
      end
    end
  endtask
endclass
