// fv_dbf_src: producer of the tq-to-dbf handoff (doc/interfaces.rst, stage handoff) and of
// the frame-parameter table. A run starts on a free tag (a resumed run waits for the done
// event of the run before it, or, every other time at random, starts without waiting): the
// tag's valid bit goes low, the entry is written, and the valid bit rises in the next cycle,
// before the run's first MB. Each MB: owns write half
// wh while the free count is at least 1, writes the 24 FV_TDB words in random order with
// random gaps, raises the FV_TDH header in a later cycle, counts a half free again in the
// cycle after each release pulse. In fast mode (throughput) it has no gaps.
class fv_dbf_src;
  virtual fv_dbf_if vif;
  fv_dbf_gen gen;
  fv_dbf_sb sb;
  int to_send;
  int sent;
  int early_restores;  // resumed DIDC 0 runs begun before the saving run's done
  int gap_pct = 20;
  bit fast;
  longint hdr_cyc[$];  // cycle of every header transfer
  local longint cycle;
  local int wh;
  local int free;
  local fv_dbf_run run;
  local int mb_i;
  local fv_dbf_mbx cur;
  local int words_q[$];
  local int vld_tag = -1;
  local bit early;  // the next resumed run may start before that done event

  function new(virtual fv_dbf_if vif, fv_dbf_gen gen, fv_dbf_sb sb, int to_send);
    this.vif     = vif;
    this.gen     = gen;
    this.sb      = sb;
    this.to_send = to_send;
  endfunction

  // Starts the next run of the schedule when a tag is free; returns 1 when it wrote an entry
  local function bit start_run();
    fv_dbf_run r = gen.peek();
    int        t = sb.free_tag();
    if (t < 0) return 0;
    // A resumed run waits for the done event of the run before it, or (every other run) does
    // not: its restore must then wait inside dbf for the save (doc/dbf.rst)
    if (r.k > 0 && r.frm.runs_done < r.k && !early) return 0;
    gen.pop();
    if (r.k > 0 && r.frm.runs_done < r.k && r.frm.didc == 0) early_restores++;
    early = $urandom_range(0, 1) != 0;
    sb.run_start(r, t);
    run  = r;
    mb_i = 0;
    vif.ftab[t*FV_FTB_W+:FV_FTB_W] <= r.frm.ftab(r.k);
    vif.ftab_vld[t]                <= 1'b0;
    vld_tag = t;
    return 1;
  endfunction

  local function void start_mb();
    cur     = run.mbs[mb_i];
    cur.tag = run.tag;
    words_q.delete();
    for (int a = 0; a < FV_TDB_WORDS; a++) words_q.push_back(a);
    words_q.shuffle();
  endfunction

  task run_src();
    int a;
    vif.wr_en     <= 1'b0;
    vif.hdr_valid <= 1'b0;
    vif.ftab_vld  <= '0;
    wh   = 0;
    free = 2;
    forever begin
      @(posedge vif.clk);
      cycle++;
      if (!vif.rst_n) begin
        vif.wr_en     <= 1'b0;
        vif.hdr_valid <= 1'b0;
        vif.ftab_vld  <= '0;
        wh      = 0;
        free    = 2;
        cur     = null;
        run     = null;
        vld_tag = -1;
        continue;
      end
      if (vif.rel === 1'b1) begin
        free++;
        if (free > 2) fv_ut_report::error("tq_dbf: release pulse without a half owned by dbf");
      end
      vif.wr_en <= 1'b0;
      if (vif.hdr_valid && vif.hdr_ready) begin
        vif.hdr_valid <= 1'b0;
        hdr_cyc.push_back(cycle);
        run.sent++;
        sent++;
        free--;
        wh  = 1 - wh;
        cur = null;
        mb_i++;
        if (mb_i == run.mbs.size()) run = null;
      end else if (vif.hdr_valid) begin
        continue;
      end
      if (vld_tag >= 0) begin
        vif.ftab_vld[vld_tag] <= 1'b1;
        vld_tag = -1;
        continue;
      end
      if (run == null) begin
        // Stops only between frame pairs, so that every frame begun is completed
        if (sent >= to_send && gen.sched.size() == 0) continue;
        void'(start_run());
        continue;
      end
      if (cur == null) begin
        if (free < 1 || (!fast && $urandom_range(0, 99) < gap_pct)) continue;
        start_mb();
      end
      if (words_q.size() > 0) begin
        if (!fast && $urandom_range(0, 99) < gap_pct) continue;
        a = words_q.pop_front();
        vif.wr_en   <= 1'b1;
        vif.wr_half <= wh[0];
        vif.wr_addr <= FV_TDB_AW'(a);
        vif.wr_data <= cur.word(a);
      end else if (fast || $urandom_range(0, 99) >= gap_pct) begin
        vif.hdr_valid <= 1'b1;
        vif.hdr_data  <= cur.tdh();
      end
    end
  endtask
endclass
