// fv_ime_ut_seq: the frame sequencer and source queue of the coarse-search testbench. Frames run
// in order; a frame starts once the previous frame of its tag has all its records transferred
// and its last write-back applied: the sequencer then clears the tag's valid bit, writes the
// frame-parameter table entry, sets the valid bit again and offers the frame's MBs on
// src_ime_mb (FV_SUBMB records) with random gaps (gap_pct), holding valid and data until the
// transfer (doc/interfaces.rst, frame-parameter table lookup, source queue outputs). A reset
// ends the frame being offered; the sequencer goes on with the next one.
class fv_ime_ut_seq;
  virtual fv_ime_if vif;
  fv_ime_ut_trk trk;
  int gap_pct;
  int mbs_accepted;
  int frames_started;
  local fv_ime_ut_frame frames[$];
  local fv_ime_ut_frame by_tag[FV_TAG_N];
  local fv_ime_ut_frame cur;
  local int k;
  local int phase;  // 0 no frame, 1 valid bit cleared, 2 entry written, 3 sending
  local bit offered;
  local logic [FV_TAG_N*FV_FTB_W-1:0] ftab;
  local logic [FV_TAG_N-1:0] vld;

  function new(virtual fv_ime_if vif, fv_ime_ut_trk trk);
    this.vif = vif;
    this.trk = trk;
    ftab     = '0;
    vld      = '0;
  endfunction

  function void add(fv_ime_ut_frame f);
    frames.push_back(f);
  endfunction

  function bit idle();
    return frames.size() == 0 && cur == null;
  endfunction

  task init();
    vif.mb_valid <= 1'b0;
    vif.mb_data  <= '0;
    vif.ftab     <= ftab;
    vif.ftab_vld <= vld;
  endtask

  // Reset: the frame being offered ends (its remaining MBs are never sent)
  function void reset();
    if (cur != null) cur.aborted = 1'b1;
    cur     = null;
    phase   = 0;
    offered = 1'b0;
  endfunction

  task step();
    // Transfer of the offered MB
    if (offered && vif.mb_valid && vif.mb_ready) begin
      trk.accept(cur.mbs[k]);
      mbs_accepted++;
      offered = 1'b0;
      k++;
      if (k == cur.mbs.size()) begin
        cur   = null;
        phase = 0;
      end
    end
    // Frame start
    if (cur == null && frames.size() != 0) begin
      fv_ime_ut_frame f;
      f = frames[0];
      if (by_tag[f.tag] == null || by_tag[f.tag].finished()) begin
        cur             = frames.pop_front();
        by_tag[cur.tag] = cur;
        k               = 0;
        phase           = 1;
        vld[cur.tag]    = 1'b0;
        frames_started++;
      end
    end else if (cur != null && phase == 1) begin
      ftab[cur.tag*FV_FTB_W+:FV_FTB_W] = cur.ftab_entry();
      phase                            = 2;
    end else if (cur != null && phase == 2) begin
      vld[cur.tag] = 1'b1;
      phase        = 3;
    end
    // Offer the next MB
    if (cur != null && phase == 3 && !offered && $urandom_range(1, 100) > gap_pct) begin
      offered = 1'b1;
      vif.mb_data <= cur.mbs[k].submb();
    end
    vif.mb_valid <= offered;
    vif.ftab     <= ftab;
    vif.ftab_vld <= vld;
  endtask
endclass
