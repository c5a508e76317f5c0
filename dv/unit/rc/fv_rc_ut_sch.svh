// fv_rc_ut_sch: the MB sequencer side of the rate-control testbench. Runs the frames in their
// dispatch order, one run (tag) per frame: takes a random free tag, writes the frame's
// frame-parameter entry and its channel's rate-control registers, then dispatches the frame's
// MBs in coding order into the pipeline (fv_rc_ut_pipe) with random gaps. Before the first MB
// of each row it sends the row QP request (TAG, CH, FT, POS, MBY, FRM0, SLC0) and waits for
// the response, taken with random ready. Checks: every response equals the model's QP; the K
// rule (doc/interfaces.rst, rate control): the response to the request of index G appears
// only after the size of MB G - 32 of the same channel and reset epoch has reached rc. A tag
// is free again a few cycles after its frame's last size report. A reset ends the run.
class fv_rc_ut_sch;
  virtual fv_rc_if vif;
  fv_rc_ut_gen gen;
  fv_rc_ut_pipe pipe;
  int gap_pct;
  int qp_ready_pct;
  int requests;
  int responses;
  int k_waits;  // requests whose size G - 32 was not reported at the request
  int idr_resets;
  int frames_done;
  bit verbose;
  bit aborted;  // a reset ended the run
  local fv_rc_ut_frame tag_frame[FV_TAG_N];
  local time tag_free_t[FV_TAG_N];

  localparam time PERIOD = 2ns;

  function new(virtual fv_rc_if vif, fv_rc_ut_gen gen, fv_rc_ut_pipe pipe);
    this.vif  = vif;
    this.gen  = gen;
    this.pipe = pipe;
    verbose   = $test$plusargs("verbose");
  endfunction

  local function bit tag_free(int t);
    fv_rc_ut_frame f;
    f = tag_frame[t];
    if (f == null) return 1'b1;
    if (f.reported != f.mbs()) return 1'b0;
    if (tag_free_t[t] == 0) tag_free_t[t] = $time + 8 * PERIOD;
    return $time >= tag_free_t[t];
  endfunction

  local task take_tag(fv_rc_ut_frame f);
    int free[$];
    forever begin
      free.delete();
      for (int t = 0; t < FV_TAG_N; t++) if (tag_free(t)) free.push_back(t);
      if (free.size() != 0) break;
      tick();
      if (aborted) return;
    end
    free.shuffle();
    f.tag             = free[0];
    tag_frame[f.tag]  = f;
    tag_free_t[f.tag] = 0;
  endtask

  local function void write_regs(fv_rc_ut_frame f);
    int c;
    c = f.ch;
    vif.ftab[f.tag*FV_FTB_W+:FV_FTB_W] <= f.entry();
    vif.rcm[c*2+:2]                    <= 2'(f.mode);
    vif.qp_i[c*6+:6]                   <= 6'(f.qp_x[0]);
    vif.qp_p[c*6+:6]                   <= 6'(f.qp_x[1]);
    vif.qp_b[c*6+:6]                   <= 6'(f.qp_x[2]);
    vif.qp_min[c*6+:6]                 <= 6'(f.qp_min);
    vif.qp_max[c*6+:6]                 <= 6'(f.qp_max);
    vif.dqp_row[c*4+:4]                <= 4'(f.dqp_row);
    vif.tgt_i[c*24+:24]                <= 24'(f.tgt[0]);
    vif.tgt_p[c*24+:24]                <= 24'(f.tgt[1]);
    vif.tgt_b[c*24+:24]                <= 24'(f.tgt[2]);
    vif.gain[c*24+:24]                 <= 24'(f.gain);
  endfunction

  // Row QP request for the row starting with MB k of frame f, and its response
  local task row_request(fv_rc_ut_frame f, int k);
    logic   [FV_RCQ_W-1:0] d;
    int                    g;
    longint                key;
    bit                    seen;
    d                               = '0;
    d[FV_RCQ_TAG_LSB+:FV_RCQ_TAG_W] = FV_RCQ_TAG_W'(f.tag);
    d[FV_RCQ_CH_LSB+:FV_RCQ_CH_W]   = FV_RCQ_CH_W'(f.ch);
    d[FV_RCQ_FT_LSB+:FV_RCQ_FT_W]   = FV_RCQ_FT_W'(f.ft);
    d[FV_RCQ_POS_LSB+:FV_RCQ_POS_W] = FV_RCQ_POS_W'(k);
    d[FV_RCQ_MBY_LSB+:FV_RCQ_MBY_W] = FV_RCQ_MBY_W'(f.mb_y[k]);
    d[FV_RCQ_FRM0_LSB]              = (f.mb_y[k] == 0);
    d[FV_RCQ_SLC0_LSB]              = f.slc0(f.mb_y[k]);
    vif.rq_valid <= 1'b1;
    vif.rq_data  <= d;
    do begin
      tick();
      if (aborted) return;
    end while (!(vif.rq_valid && vif.rq_ready));
    vif.rq_valid <= 1'b0;
    requests++;
    if (f.mb_y[k] == 0 && f.ft == int'(FV_FTYPE_I)) begin
      pipe.cur_epoch[f.ch] = f.epoch;
      idr_resets++;
    end
    g   = f.idx[k];
    key = fv_rc_ut_pipe::key(f.ch, f.epoch, g - FV_RC_K);
    if (g >= FV_RC_K && !pipe.rep_time.exists(key)) k_waits++;
    seen = 1'b0;
    forever begin
      vif.qp_ready <= ($urandom_range(0, 99) < qp_ready_pct);
      tick();
      if (aborted) return;
      if (vif.qp_valid && !seen) begin
        seen = 1'b1;
        // the size of MB G - K, reported at a cycle edge, reaches rc at the next edge; a
        // response register cannot show it before the edge after that
        if (g >= FV_RC_K && !(pipe.rep_time.exists(
            key
          ) && pipe.rep_time[key] + 2 * PERIOD <= $time)) begin
          fv_ut_report::error($sformatf(
                              {
                                "QP of the row at index %0d answered before the size of index %0d ",
                                "was reported (%s, MB row %0d)"
                              },
                              g,
                              g - FV_RC_K,
                              f.describe(),
                              f.mb_y[k]
                              ));
        end
      end
      if (vif.qp_valid && vif.qp_ready) break;
    end
    vif.qp_ready <= 1'b0;
    responses++;
    if (int'(vif.qp_data) != f.exp_qp[f.mb_y[k]]) begin
      fv_ut_report::error($sformatf(
                          "row QP %0d, expected %0d (%s, MB row %0d, index %0d)",
                          vif.qp_data,
                          f.exp_qp[f.mb_y[k]],
                          f.describe(),
                          f.mb_y[k],
                          g
                          ));
    end
  endtask

  // One cycle; a reset (under traffic) ends the run: the sequencer drops its request and
  // response ready and stops
  local task tick();
    @(posedge vif.clk);
    if (!vif.rst_n) begin
      aborted = 1'b1;
      vif.rq_valid <= 1'b0;
      vif.qp_ready <= 1'b0;
    end
  endtask

  task run();
    vif.rq_valid <= 1'b0;
    vif.qp_ready <= 1'b0;
    foreach (gen.sched[i]) begin
      fv_rc_ut_frame f;
      f = gen.sched[i];
      take_tag(f);
      if (aborted) return;
      write_regs(f);
      if (verbose) $display("[%0t] start %s, %s", $time, f.describe(), f.regs());
      tick();
      for (int k = 0; k < f.mbs() && !aborted; k++) begin
        if (f.mb_x[k] == 0) row_request(f, k);
        if (aborted) break;
        while (pipe.in_flight() >= pipe.depth || $urandom_range(
          0, 99
        ) < gap_pct) begin
          tick();
          if (aborted) break;
        end
        if (aborted) break;
        pipe.dispatch(f, k);
        tick();
      end
      if (aborted) return;
      frames_done++;
    end
  endtask
endclass
