// fv_nbr_ut_mon: monitor of nbr's registered outputs towards ime, md, tq and sch:
// - scoreboard counters (doc/interfaces.rst, neighbor scoreboard; doc/nbr.rst, write-back
//   pipelines): per tag and kind, every change must be the next expected value, POS + 1 of the
//   write-back (0 for RUN_LAST), seen first in the cycle after edge t + 2 for a transfer at
//   edge t; no change without a write-back, none late;
// - motion reports (doc/nbr.rst, motion report): one per coding-final write-back of a P or B
//   frame, in order, in the same cycle as the counter, with TAG, POS, MBY, INTER, PF and MVY of
//   quadrant 0 from the testbench's records;
// - run-done events (doc/nbr.rst, done events): one per run, never before the condition (I, P:
//   the last MB's colocated write requested and every write of the tag answered; B: the last
//   MB's coding-final write-back applied), at most DONE_MAX cycles after it.
class fv_nbr_ut_mon;
  localparam longint DONE_MAX = 8;
  localparam int SB_DUE_I = UT_SB_LAT + 1;  // sample of the first new value
  localparam longint SB_DUE = longint'(SB_DUE_I);
  typedef struct {
    int     val;
    longint due;
  } sb_exp_t;
  typedef struct {
    fv_nbr_ut_mb mb;
    longint      due;
  } mot_exp_t;

  virtual fv_nbr_if vif;
  fv_nbr_ut_trk     trk;
  fv_nbr_ut_sch     sch;
  int               sb_changes;
  int               mots;
  int               dones;
  int               done_lat_max;
  int               reset_checks;  // cycles checked in reset
  local sb_exp_t    sbq                                      [2] [FV_TAG_N] [$];
  local int         prev                                     [2] [FV_TAG_N];
  local mot_exp_t   motq                                     [$];
  local bit         have_prev;

  function new(virtual fv_nbr_if vif, fv_nbr_ut_trk trk, fv_nbr_ut_sch sch);
    this.vif = vif;
    this.trk = trk;
    this.sch = sch;
  endfunction

  // kind 0: ME-final (nbr_sb_me_nxt), 1: coding-final (nbr_sb_cf_nxt)
  function void expect_sb(int kind, fv_nbr_ut_mb m, longint cyc);
    sb_exp_t e;
    e.val = m.flg[FV_MBF_RUN_LAST] ? 0 : m.pos + 1;
    e.due = cyc + SB_DUE;
    if (fv_nbr_ut_brk::fault("sb")) e.due++;
    sbq[kind][m.tag].push_back(e);
  endfunction

  function void expect_mot(fv_nbr_ut_mb m, longint cyc);
    mot_exp_t e;
    e.mb  = m;
    e.due = cyc + SB_DUE;
    motq.push_back(e);
  endfunction

  local function int sbv(int kind, int t);
    return (kind == 0) ? int'(vif.sb_me[t*(FV_POS_W+1)+:FV_POS_W+1]) :
        int'(vif.sb_cf[t*(FV_POS_W+1)+:FV_POS_W+1]);
  endfunction

  local function void step_sb();
    for (int k = 0; k < 2; k++) begin
      for (int t = 0; t < FV_TAG_N; t++) begin
        int    v;
        string nm;
        nm = (k == 0) ? "nbr_sb_me_nxt" : "nbr_sb_cf_nxt";
        v  = sbv(k, t);
        if (have_prev && v != prev[k][t]) begin
          sb_changes++;
          if (sbq[k][t].size() == 0) begin
            fv_ut_report::error(
              $sformatf("%s[%0d] changed from %0d to %0d without a write-back", nm, t, prev[k][t], v
              ));
          end else begin
            sb_exp_t e;
            e = sbq[k][t].pop_front();
            if (v != e.val || trk.cyc != e.due) begin
              fv_nbr_ut_brk::error("sb", $sformatf(
                                   {
                                     "%s[%0d] became %0d %0d cycles after the write-back, ",
                                     "expected %0d after %0d"
                                   },
                                   nm,
                                   t,
                                   v,
                                   trk.cyc - e.due + SB_DUE,
                                   e.val,
                                   SB_DUE_I
                                   ));
            end
          end
        end else if (sbq[k][t].size() != 0 && trk.cyc >= sbq[k][t][0].due) begin
          // A write-back that leaves the value unchanged (a one-MB run from 0 back to 0)
          if (sbq[k][t][0].val == v) void'(sbq[k][t].pop_front());
          else begin
            fv_ut_report::error($sformatf(
                                "%s[%0d] still %0d, %0d cycles after a write-back that sets %0d",
                                nm,
                                t,
                                v,
                                SB_DUE_I,
                                sbq[k][t][0].val
                                ));
            void'(sbq[k][t].pop_front());
          end
        end
        prev[k][t] = v;
      end
    end
    have_prev = 1'b1;
  endfunction

  local function void step_mot();
    if (vif.mot_valid) begin
      mots++;
      if (motq.size() == 0) begin
        fv_ut_report::error("motion report without a coding-final write-back of a P or B frame");
      end else begin
        mot_exp_t                   e;
        fv_nbr_ut_mb                m;
        logic        [FV_MOT_W-1:0] x;
        bit                         pf[2];
        e                               = motq.pop_front();
        m                               = e.mb;
        x                               = '0;
        x[FV_MOT_TAG_LSB+:FV_MOT_TAG_W] = FV_MOT_TAG_W'(m.tag);
        x[FV_MOT_POS_LSB+:FV_MOT_POS_W] = FV_MOT_POS_W'(m.pos);
        x[FV_MOT_MBY_LSB+:FV_MOT_MBY_W] = FV_MOT_MBY_W'(m.mby);
        x[FV_MOT_INTER_LSB]             = m.inter_final();
        for (int l = 0; l < 2; l++) begin
          pf[l]                                          = m.inter_final() && m.mref[l] != REF_NONE;
          x[FV_MOT_PF_LSB+l]                             = pf[l];
          x[FV_MOT_MVY_LSB+l*FV_MOT_MVY_W+:FV_MOT_MVY_W] = pf[l] ? FV_MOT_MVY_W'(m.mvy[l]) : '0;
        end
        if (fv_nbr_ut_brk::fault("mot")) x[FV_MOT_INTER_LSB] = !x[FV_MOT_INTER_LSB];
        if (vif.mot_data !== x || trk.cyc != e.due) begin
          fv_nbr_ut_brk::error("mot", $sformatf(
                               "motion report %h at +%0d cycles, expected %h at +%0d for %s",
                               vif.mot_data,
                               trk.cyc - e.due + SB_DUE,
                               x,
                               SB_DUE_I,
                               m.describe()
                               ));
        end
      end
    end else if (motq.size() != 0 && trk.cyc > motq[0].due) begin
      fv_ut_report::error($sformatf("no motion report for %s", motq[0].mb.describe()));
      void'(motq.pop_front());
    end
  endfunction

  // Cycle from which the run-done condition holds, or -1
  local function longint done_cond(fv_nbr_ut_frame f);
    fv_nbr_ut_mb last;
    last = f.mbs[f.mbs.size()-1];
    if (!last.wc_done) return -1;
    if (f.ft == FT_B) return last.wc_cyc + SB_DUE - 1;
    if (f.wr_resp != f.mbs.size()) return -1;
    return f.last_b_cyc;
  endfunction

  local function void step_done();
    bit taken;
    taken = 1'b0;
    for (int t = 0; t < FV_TAG_N; t++) begin
      fv_nbr_ut_frame f;
      longint         c;
      f = sch.tag_frame[t];
      if (f == null || !f.started || f.done_seen) continue;
      c = done_cond(f);
      if (vif.done_valid && int'(vif.done_tag) == t) begin
        taken = 1'b1;
        if (c < 0 || trk.cyc <= c) begin
          fv_ut_report::error($sformatf(
                              {
                                "run-done event of tag %0d before its condition: %s, %0d of %0d ",
                                "writes answered"
                              },
                              t,
                              f.describe(),
                              f.wr_resp,
                              f.mbs.size()
                              ));
        end else if (trk.cyc - c > longint'(done_lat_max)) begin
          done_lat_max = int'(trk.cyc - c);
        end
        f.done_seen = 1'b1;
        dones++;
      end else if (c >= 0 && trk.cyc - c > DONE_MAX) begin
        fv_ut_report::error($sformatf(
                            "no run-done event of tag %0d %0d cycles after its condition: %s",
                            t,
                            DONE_MAX,
                            f.describe()
                            ));
        f.done_seen = 1'b1;
      end
    end
    if (vif.done_valid && !taken) begin
      fv_ut_report::error(
        $sformatf("run-done event of tag %0d without a run in flight, or a second one", vif.done_tag
        ));
    end
  endfunction

  // Reset under traffic: the expectations are dropped and the counters sampled afresh
  function void reset();
    foreach (sbq[k, t]) sbq[k][t].delete();
    motq.delete();
    have_prev = 1'b0;
  endfunction

  function bit idle();
    foreach (sbq[k, t]) if (sbq[k][t].size() != 0) return 1'b0;
    return motq.size() == 0;
  endfunction

  // Reset clears every valid (doc/interfaces.rst, streams), from any initial state
  local function void check_reset();
    if (vif.pr_valid !== 1'b0 || vif.cr_valid !== 1'b0 || vif.mr_valid !== 1'b0 ||
        vif.nr_valid !== 1'b0 || vif.ar_valid !== 1'b0 || vif.aw_valid !== 1'b0 ||
        vif.w_valid !== 1'b0 || vif.mot_valid !== 1'b0 || vif.done_valid !== 1'b0) begin
      fv_ut_report::error("a valid or event of fv_nbr is not low in reset");
    end
    if (vif.sb_me !== '0 || vif.sb_cf !== '0) begin
      fv_ut_report::error("a scoreboard counter of fv_nbr is not 0 in reset");
    end
    reset_checks++;
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) check_reset();
      if (vif.rst_n) begin
        if (vif.mot_valid === 1'bx || vif.done_valid === 1'bx) begin
          fv_ut_report::error("motion report or run-done valid unknown");
        end
        step_sb();
        step_mot();
        step_done();
      end
    end
  endtask
endclass
