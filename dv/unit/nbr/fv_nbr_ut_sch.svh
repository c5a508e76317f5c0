// fv_nbr_ut_sch: the command processor's side of nbr: the frame-parameter table
// (doc/interfaces.rst, frame-parameter table lookup) and the MB commands on sch_nbr_mbc. Frames
// start in submission order, each on a free tag: the entry is written while its valid bit is
// low, the valid bit rises a cycle later, and only then do the frame's MBs enter the pipeline
// and the command stream. A B frame whose colocated data comes from an earlier frame starts
// only after that frame's run-done event (doc/architecture.rst, ordering). MB commands of
// every frame type are offered in pipeline order with probability offer_pct per cycle; each B
// command transferred is expected as a colocated read. For an aborted frame the memory starts
// dropping the tag's requests when the command of MB abort_at - 3 transfers. A tag retires
// (valid bit low) after its run-done event and the coding-final write-back of its last MB.
class fv_nbr_ut_sch;
  virtual fv_nbr_if vif;
  fv_nbr_ut_trk trk;
  fv_nbr_ut_mem mem;
  int offer_pct;
  int sent;
  fv_nbr_ut_frame tag_frame[FV_TAG_N];
  local bit tag_busy[FV_TAG_N];
  local bit tag_cool[FV_TAG_N];  // retired in this step: entry unchanged until next
  local bit offered;
  local int next_frame;
  local int pend_tag;  // tag whose valid bit rises in this step, -1 none
  local logic [FV_TAG_N-1:0] vld;

  function new(virtual fv_nbr_if vif, fv_nbr_ut_trk trk, fv_nbr_ut_mem mem);
    this.vif  = vif;
    this.trk  = trk;
    this.mem  = mem;
    offer_pct = 100;
    pend_tag  = -1;
  endfunction

  task init();
    vld = '0;
    vif.ftab_vld  <= '0;
    vif.ftab      <= '0;
    vif.mbc_valid <= 1'b0;
    vif.mbc_data  <= '0;
  endtask

  local function logic [FV_MBH_W-1:0] junk();
    logic [FV_MBH_W-1:0] r;
    for (int b = 0; b < FV_MBH_W; b++) r[b] = 1'($urandom_range(0, 1));
    return r;
  endfunction

  function bit all_sent();
    return next_frame == trk.frames.size() && sent == trk.pipe.size() && pend_tag < 0;
  endfunction

  function bit all_retired();
    foreach (tag_busy[t]) if (tag_busy[t]) return 1'b0;
    return all_sent();
  endfunction

  local task start_frames();
    // The valid bit of the entry written in the previous step rises; the MBs enter
    if (pend_tag >= 0) begin
      fv_nbr_ut_frame f;
      f             = tag_frame[pend_tag];
      vld[pend_tag] = 1'b1;
      f.started     = 1'b1;
      f.start_cyc   = trk.cyc;
      trk.add_run(f);
      pend_tag = -1;
    end
    if (next_frame < trk.frames.size()) begin
      fv_nbr_ut_frame f;
      f = trk.frames[next_frame];
      if (f.col_from_frame && f.ft == FT_B) begin
        foreach (trk.frames[i]) begin
          if (i < next_frame && trk.frames[i].colw_base == f.colr_base &&
              !trk.frames[i].done_seen) begin
            return;
          end
        end
      end
      for (int t = 0; t < FV_TAG_N; t++) begin
        if (!tag_busy[t] && !tag_cool[t]) begin
          logic [FV_TAG_N*FV_FTB_W-1:0] tab;
          tag_busy[t]  = 1'b1;
          tag_frame[t] = f;
          f.set_tag(t);
          void'(nbrut_run(t, f.wmb, f.hmb));
          mem.aborting[t]           = 1'b0;
          tab                       = vif.ftab;
          tab[t*FV_FTB_W+:FV_FTB_W] = f.entry();
          vif.ftab <= tab;
          pend_tag = t;
          next_frame++;
          break;
        end
      end
    end
  endtask

  // Reset under traffic: the runs in flight are abandoned, their tags free, and the command
  // stream restarts after the MBs dispatched so far
  function void reset();
    for (int t = 0; t < FV_TAG_N; t++) begin
      if (tag_busy[t]) begin
        tag_frame[t].retired   = 1'b1;
        tag_frame[t].done_seen = 1'b1;
        tag_frame[t].abandoned = 1'b1;
      end
      tag_busy[t] = 1'b0;
      tag_cool[t] = 1'b0;
    end
    vld      = '0;
    pend_tag = -1;
    offered  = 1'b0;
    sent     = trk.pipe.size();
  endfunction

  local task retire();
    for (int t = 0; t < FV_TAG_N; t++) begin
      if (tag_busy[t] && tag_frame[t].started && tag_frame[t].done_seen &&
          tag_frame[t].mbs[tag_frame[t].mbs.size()-1].wc_done) begin
        tag_busy[t]          = 1'b0;
        tag_cool[t]          = 1'b1;
        vld[t]               = 1'b0;
        tag_frame[t].retired = 1'b1;
        tag_frame[t].end_cyc = trk.cyc;
      end
    end
  endtask

  local task step_mbc();
    if (offered && vif.mbc_ready) begin
      fv_nbr_ut_mb m;
      m         = trk.pipe[sent];
      m.cmd_cyc = trk.cyc;
      if (m.ft == FT_B) mem.exp_rd.push_back(m);
      if (m.frm.abort_at >= 0 && m.idx == ((m.frm.abort_at > 3) ? m.frm.abort_at - 3 : 0)) begin
        mem.aborting[m.tag] = 1'b1;
      end
      offered = 1'b0;
      sent++;
    end
    if (!offered && sent < trk.pipe.size() && $urandom_range(1, 100) <= offer_pct) begin
      offered = 1'b1;
      vif.mbc_data <= trk.pipe[sent].mbh();
    end else if (!offered) begin
      vif.mbc_data <= junk();
    end
    vif.mbc_valid <= offered;
  endtask

  task run();
    forever begin
      @(posedge vif.clk);
      if (vif.rst_n) begin
        foreach (tag_cool[t]) tag_cool[t] = 1'b0;
        step_mbc();
        retire();
        start_frames();
        vif.ftab_vld <= vld;
      end
    end
  endtask
endclass
