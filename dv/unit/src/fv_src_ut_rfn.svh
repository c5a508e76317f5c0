// fv_src_ut_rfn: the consumers of the source queue in the source fetch testbench: ime takes
// the subsampled MB records with random ready, and each record is checked against the next
// accepted MB (MB order, header, the slot of cyclic acceptance, the 16 subsampled pixels of
// the model); rfn then reads all 24 slot words of that MB through src_rfn_rd in random order
// with random gaps, checks each word (FV_SRCW layout, crop, edge replication) one cycle after
// its read strobe (FV_SRC_RD_LAT) against the model, and releases the slot after a random
// delay, oldest slot first. It records the cycle of every record transfer for the throughput
// figure. A reset discards the MBs it holds.
class fv_src_ut_rfn;
  virtual fv_src_if  vif;
  fv_src_ut_sch      sch;
  int                ready_pct;
  int                rd_gap_pct;
  int                rel_delay_max;
  int                checked_mbs;
  int                checked_words;
  int                released;  // MBs read completely and released
  int                flushed;  // offered MBs that a reset discarded
  bit                measure;
  int                meas_n;
  longint            meas_first;
  longint            meas_last;
  local fv_src_ut_mb offered                                                [$];
  local int          words                                                  [$];
  local bit          started;
  local int          rel_wait;
  local int          rd_left;  // read strobes whose data is not checked yet
  local bit          prev_v;
  local int          prev_w;
  local fv_src_ut_mb prev_mb;
  local bit          chk_v;
  local int          chk_w;
  local fv_src_ut_mb chk_mb;
  local longint      cyc;

  function new(virtual fv_src_if vif, fv_src_ut_sch sch);
    this.vif = vif;
    this.sch = sch;
  endfunction

  function bit idle();
    return offered.size() == 0 && sch.exp_q.size() == 0;
  endfunction

  local function void check_record();
    logic        [                   FV_SUBMB_W-1:0] d;
    fv_src_ut_mb                                     mb;
    logic        [FV_SUBMB_SUB_N*FV_SUBMB_SUB_W-1:0] sub;
    d = vif.ime_data;
    if (sch.exp_q.size() == 0) begin
      fv_ut_report::error("src_ime_mb transfer without an accepted MB");
      return;
    end
    mb = sch.exp_q.pop_front();
    if (d[FV_SUBMB_MBH_LSB+:FV_SUBMB_MBH_W] !== mb.mbh) begin
      fv_ut_report::error($sformatf(
                          "src_ime_mb header %h, expected %h (%s)",
                          d[FV_SUBMB_MBH_LSB+:FV_SUBMB_MBH_W],
                          mb.mbh,
                          mb.describe()
                          ));
    end
    if (d[FV_SUBMB_SLOT_LSB+:FV_SUBMB_SLOT_W] !== FV_SUBMB_SLOT_W'(mb.slot)) begin
      fv_ut_report::error($sformatf(
                          "src_ime_mb slot %0d, expected %0d (%s)",
                          d[FV_SUBMB_SLOT_LSB+:FV_SUBMB_SLOT_W],
                          mb.slot,
                          mb.describe()
                          ));
    end
    sub = mb.frame.sub(mb.k);
    if (d[FV_SUBMB_SUB_LSB+:FV_SUBMB_SUB_N*FV_SUBMB_SUB_W] !== sub) begin
      fv_ut_report::error($sformatf(
                          "src_ime_mb subsampled pixels %h, expected %h (%s)",
                          d[FV_SUBMB_SUB_LSB+:FV_SUBMB_SUB_N*FV_SUBMB_SUB_W],
                          sub,
                          mb.describe()
                          ));
    end
    checked_mbs++;
    offered.push_back(mb);
    if (measure) begin
      if (meas_n == 0) meas_first = cyc;
      meas_last = cyc;
      meas_n++;
    end
  endfunction

  local function void check_word();
    logic [FV_BUF_W-1:0] e;
    e = chk_mb.frame.word(chk_mb.k, chk_w);
    if (vif.rd_data !== e) begin
      fv_ut_report::error(
        $sformatf("slot word %0d = %h, expected %h (%s)", chk_w, vif.rd_data, e, chk_mb.describe()
        ));
    end
    checked_words++;
    rd_left--;
  endfunction

  task run();
    vif.ime_ready <= 1'b0;
    vif.rd_en     <= 1'b0;
    vif.rel_valid <= 1'b0;
    vif.rd_slot   <= '0;
    vif.rd_addr   <= '0;
    vif.rel_slot  <= '0;
    forever begin
      @(posedge vif.clk);
      cyc++;
      if (!vif.rst_n) begin
        vif.ime_ready <= 1'b0;
        vif.rd_en     <= 1'b0;
        vif.rel_valid <= 1'b0;
        flushed += offered.size();
        offered.delete();
        started = 1'b0;
        rd_left = 0;
        prev_v  = 1'b0;
        chk_v   = 1'b0;
        continue;
      end
      // read data of the strobe two edges ago (driven before the last edge, sampled by it)
      if (chk_v) check_word();
      chk_v  = prev_v;
      chk_w  = prev_w;
      chk_mb = prev_mb;
      prev_v = 1'b0;
      if (vif.ime_valid && vif.ime_ready) check_record();
      vif.ime_ready <= ($urandom_range(0, 99) < ready_pct);
      vif.rd_en     <= 1'b0;
      vif.rel_valid <= 1'b0;
      if (offered.size() == 0) continue;
      if (!started) begin
        words.delete();
        for (int w = 0; w < FV_SRCW_N; w++) words.push_back(w);
        words.shuffle();
        started  = 1'b1;
        rel_wait = $urandom_range(0, rel_delay_max);
      end
      if (words.size() != 0) begin
        if ($urandom_range(0, 99) < rd_gap_pct) continue;
        prev_v  = 1'b1;
        prev_w  = words.pop_front();
        prev_mb = offered[0];
        rd_left++;
        vif.rd_en   <= 1'b1;
        vif.rd_slot <= FV_SRC_SLOT_W'(offered[0].slot);
        vif.rd_addr <= FV_SRCW_AW'(prev_w);
        continue;
      end
      if (rd_left != 0) continue;
      if (rel_wait > 0) begin
        rel_wait--;
        continue;
      end
      vif.rel_valid <= 1'b1;
      vif.rel_slot  <= FV_SRC_SLOT_W'(offered[0].slot);
      offered[0].frame.released++;
      released++;
      sch.in_use--;
      void'(offered.pop_front());
      started = 1'b0;
    end
  endtask
endclass
