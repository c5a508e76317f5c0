// fv_rc_ut_pipe: the MB pipeline between dispatch and CAVLC in the rate-control testbench.
// Dispatched MBs (all channels, in dispatch order) leave in the same order as vlc_rc_sz
// events, at most one per cycle, each after a random delay; at most `depth` MBs are in flight
// (depth <= FV_RC_K, so every size is reported before 32 later MBs have been dispatched, the
// pipeline bound of doc/algorithms-coding.rst, the row QP and the K rule). It records the
// cycle at which each size was reported, per channel and reset epoch, for the K-rule check,
// and counts the reports of frames that an IDR frame of their channel has already reset
// (stale sizes that rc must discard). It is started after the reset; a later reset ends it.
class fv_rc_ut_pipe;
  virtual fv_rc_if vif;
  int depth;
  int delay_min;
  int delay_max;
  int reports;
  int stale_reports;
  int cur_epoch[CFG_NUM_CH];  // set by the sequencer at each IDR request
  time rep_time[longint];  // report time by key(ch, epoch, index)
  local fv_rc_ut_frame q_frame[$];
  local int q_k[$];
  local longint q_due[$];
  local longint cyc;

  function new(virtual fv_rc_if vif);
    this.vif = vif;
  endfunction

  static function longint key(int ch, int epoch, int index);
    return (longint'(ch) << 48) | (longint'(epoch) << 24) | longint'(index);
  endfunction

  function int in_flight();
    return q_frame.size();
  endfunction

  function longint now();
    return cyc;
  endfunction

  // Dispatch of MB k of frame f
  function void dispatch(fv_rc_ut_frame f, int k);
    longint due;
    due = cyc + longint'($urandom_range(delay_min, delay_max));
    if (q_due.size() != 0 && due <= q_due[$]) due = q_due[$] + 1;
    q_frame.push_back(f);
    q_k.push_back(k);
    q_due.push_back(due);
  endfunction

  task run();
    vif.sz_valid <= 1'b0;
    vif.sz_data  <= '0;
    forever begin
      @(posedge vif.clk);
      cyc++;
      vif.sz_valid <= 1'b0;
      // a reset under traffic ends the run (the pipeline's MBs are lost)
      if (!vif.rst_n) return;
      if (q_frame.size() != 0 && q_due[0] <= cyc) begin
        fv_rc_ut_frame                f;
        int                           k;
        logic          [FV_RCS_W-1:0] d;
        f = q_frame.pop_front();
        k = q_k.pop_front();
        void'(q_due.pop_front());
        d                                 = '0;
        d[FV_RCS_TAG_LSB+:FV_RCS_TAG_W]   = FV_RCS_TAG_W'(f.tag);
        d[FV_RCS_CH_LSB+:FV_RCS_CH_W]     = FV_RCS_CH_W'(f.ch);
        d[FV_RCS_POS_LSB+:FV_RCS_POS_W]   = FV_RCS_POS_W'(k);
        d[FV_RCS_BITS_LSB+:FV_RCS_BITS_W] = FV_RCS_BITS_W'(f.bits[k]);
        vif.sz_valid <= 1'b1;
        vif.sz_data  <= d;
        rep_time[key(f.ch, f.epoch, f.idx[k])] = $time;
        if (f.epoch < cur_epoch[f.ch]) stale_reports++;
        f.reported++;
        reports++;
      end
    end
  endtask
endclass
