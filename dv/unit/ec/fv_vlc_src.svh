// fv_vlc_src: producer of the tq-to-vlc handoff (doc/interfaces.rst, stage handoff): MBs of
// the reconstruction-stage generator (frames in wavefront order, every kind, carriers, I_PCM)
// with neighbor counts and the model's bits; owns write half wh while its free count is at
// least 1, writes the FV_TVB words in random order with random gaps, raises the FV_TVH header
// in a later cycle, counts a half free again in the cycle after each release pulse. Before a
// frame's first MB it waits until no MB or row of the frame's tag is in flight, clears the
// tag's valid bit, writes the frame-parameter entry (width, staging base and slot size) and
// sets the valid bit again in the next cycle, before the first word of the MB (doc/interfaces.rst,
// frame-parameter table lookup). In fast mode (throughput) it has no gaps and writes only the
// words of the blocks with nonzero levels (the coder reads no other).
class fv_vlc_src;
  virtual fv_vlc_if vif;
  fv_tq_mb_gen      gen;
  fv_vlc_sb         sb;
  int               to_send;
  int               sent;
  int               gap_pct      = 20;
  bit               fast;
  longint           stgb    [4];
  int               stgsz   [4];
  local int         wh;
  local int         free;
  local fv_vlc_mbx  cur;
  local int         words_q [$];
  local int         vld_tag      = -1;  // entry written in the last cycle, valid bit still low

  function new(virtual fv_vlc_if vif, fv_tq_mb_gen gen, fv_vlc_sb sb, int to_send);
    this.vif     = vif;
    this.gen     = gen;
    this.sb      = sb;
    this.to_send = to_send;
  endfunction

  local function void start_mb();
    logic        [FV_FTB_W-1:0] e;
    fv_tq_mb_txn                t = gen.next();
    cur = new(t, gen.cur_w, gen.cur_h);
    cur.words(fast, words_q);
    words_q.shuffle();
    if (t.flg[FV_MBF_FRM_FIRST]) begin
      // The entry of a tag changes only while its valid bit is low. Slots of 4 KB
      // (more than the 3,201 W + 401 W bytes bound for W <= 8: never overflows), one staging
      // area of 16 slots per tag.
      stgb[t.tag]  = 64'h20_0000_0000 + 64'(t.tag) * 64'h10_0000 + 64'($urandom_range(0, 15)) * 256;
      stgsz[t.tag] = 4096 * $urandom_range(1, 2);
      for (int i = 0; i < FV_FTB_W; i += 32) e[i+:32] = $urandom;
      e[FV_FTB_CH_LSB+:FV_FTB_CH_W]       = FV_FTB_CH_W'(t.tag);
      e[FV_FTB_FT_LSB+:FV_FTB_FT_W]       = FV_FTB_FT_W'(t.ft);
      e[FV_FTB_MBWM1_LSB+:FV_FTB_MBWM1_W] = FV_FTB_MBWM1_W'(gen.cur_w - 1);
      e[FV_FTB_MBHM1_LSB+:FV_FTB_MBHM1_W] = FV_FTB_MBHM1_W'(gen.cur_h - 1);
      e[FV_FTB_CQPO_LSB+:FV_FTB_CQPO_W]   = FV_FTB_CQPO_W'(t.cqpo);
      e[FV_FTB_STGB_LSB+:FV_FTB_STGB_W]   = FV_FTB_STGB_W'(stgb[t.tag]);
      e[FV_FTB_STGSZ_LSB+:FV_FTB_STGSZ_W] = FV_FTB_STGSZ_W'(stgsz[t.tag]);
      vif.ftab[t.tag*FV_FTB_W+:FV_FTB_W] <= e;
      vif.ftab_vld[t.tag]                <= 1'b0;
      vld_tag = t.tag;
    end
  endfunction

  task run();
    int a;
    vif.wr_en     <= 1'b0;
    vif.hdr_valid <= 1'b0;
    wh   = 0;
    free = 2;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        vif.wr_en     <= 1'b0;
        vif.hdr_valid <= 1'b0;
        wh   = 0;
        free = 2;
        cur  = null;
        if (vld_tag >= 0) vif.ftab_vld[vld_tag] <= 1'b1;
        vld_tag = -1;
        continue;
      end
      if (vif.rel === 1'b1) begin
        free++;
        if (free > 2) fv_ut_report::error("tq_vlc: release pulse without a half owned by vlc");
      end
      vif.wr_en <= 1'b0;
      if (vif.hdr_valid && vif.hdr_ready) begin
        vif.hdr_valid <= 1'b0;
        sb.handed(cur, stgb[cur.t.tag], stgsz[cur.t.tag]);
        sent++;
        free--;
        wh  = 1 - wh;
        cur = null;
      end else if (vif.hdr_valid) begin
        continue;
      end
      if (vld_tag >= 0) begin
        vif.ftab_vld[vld_tag] <= 1'b1;
        vld_tag = -1;
        continue;
      end
      if (cur == null) begin
        if (free < 1 || sent >= to_send || (!fast && $urandom_range(0, 99) < gap_pct)) continue;
        // A new frame reuses its tag's entry only when nothing of the tag is in flight
        if (gen.frame_q.size() == 0 && sb.tag_busy(gen.next_tag)) continue;
        start_mb();
        if (vld_tag >= 0) continue;
      end
      if (words_q.size() > 0) begin
        if (!fast && $urandom_range(0, 99) < gap_pct) continue;
        a = words_q.pop_front();
        vif.wr_en   <= 1'b1;
        vif.wr_half <= wh[0];
        vif.wr_addr <= FV_TVB_AW'(a);
        vif.wr_data <= cur.word(a);
      end else if (fast || $urandom_range(0, 99) >= gap_pct) begin
        vif.hdr_valid <= 1'b1;
        vif.hdr_data  <= cur.tvh();
      end
    end
  endtask
endclass
