// fv_sch_ut_test: the test phases of fv_sch_cmd_multicam and fv_sch_cmd_sensor, run in one
// simulation on the configuration's parameters. Every phase ends when all its descriptors have
// completed and every interrupt cause has been reported, within a cycle budget.
//  order:   I, P and B frames of several sizes (short last groups, one-MB-wide and one-row
//           frames, the widest and the tallest frame) on real-time and best-effort channels at
//           once, with slice heights of one row, one group, the frame and the channel default;
//           a ring stall; the frame ordering rule (a frame starts after its predecessor's status
//           write response, so after its reference's done reports), once with done reports
//           1,500 cycles late.
//  checks:  every descriptor check and each status code a descriptor can complete with at once
//           (BAD_DESCRIPTOR cases, NEED_IDR, SKIPPED_LATE, BUS_ERROR on the fetch), the
//           sequence size rule, QP ignored without QP_OVR, LATE_SKIP only for real-time B
//           frames; completed while another channel's frame runs.
//  edf:     real-time frames start in deadline order, with one deadline in the past and one
//           near 2^31 ticks ahead (signed difference; multi-camera: five channels).
//  wrr:     best-effort frames share the sequencer by weighted round-robin (quantum in groups).
//  preempt: a failing real-time descriptor does not preempt; a real-time frame preempts a
//           best-effort frame at its next group boundary; the best-effort frame resumes at the
//           next group; CH_STATUS.PREEMPTED meanwhile.
//  abort:   CH_ABORT of a running frame and of an idle channel, a bus error report of a running
//           frame, a staging overflow; NEED_IDR after each; error capture and its clear; late
//           frames coded and counted in CH_DL_MISS.
class fv_sch_ut_test;
  fv_sch_ut_env env;
  int           done_phases;

  function new(fv_sch_ut_env env);
    this.env = env;
  endfunction

  local function fv_sch_ut_desc ok(int ft, bit idr, int w, int h, int slh);
    fv_sch_ut_desc d;
    d = new();
    d.make_ok(ft, idr, w, h, slh);
    return d;
  endfunction

  local function int pick_slh(int cls);
    int v;
    v = $urandom_range(0, 3);
    if (cls == FV_CLS_BE && v == 2) v = 0;
    return v;
  endfunction

  // Every run that starts a frame starts after the status write response of the channel's
  // earlier descriptors
  local function void check_ordering();
    for (int i = 0; i < env.sb.run_seq.size(); i++) begin
      fv_sch_ut_desc d;
      d = env.descs[env.sb.run_seq[i]];
      foreach (env.descs[j]) begin
        if (env.descs[j].ch == d.ch && env.descs[j].seq < d.seq &&
            env.descs[j].done_cyc >= env.sb.run_start_cyc[i]) begin
          fv_sch_ut_log::error(
            $sformatf("ordering: %s started before %s completed", d.str(), env.descs[j].str()));
        end
      end
    end
  endfunction

  task phase_order();
    int sizes[$];
    int nch;
    nch = (CFG_NUM_CH >= 4) ? 4 : 2;
    if (CFG_NUM_CH >= 4) begin
      env.setup(0, FV_CLS_RT, 16, 8, FV_SLH_GROUP, 4, 1'b0);
      env.setup(1, FV_CLS_RT, 16, 4, FV_SLH_FRAME, 4, 1'b0);
      env.setup(2, FV_CLS_BE, 16, 6, FV_SLH_ROW, 2, 1'b0);
      env.setup(3, FV_CLS_BE, 16, 16, FV_SLH_GROUP, 1, 1'b0);
    end else begin
      env.setup(0, FV_CLS_RT, 16, 8, FV_SLH_GROUP, 4, 1'b0);
      env.setup(1, FV_CLS_BE, 16, 5, FV_SLH_ROW, 2, 1'b0);
    end
    for (int ch = 0; ch < nch; ch++) begin
      sizes.delete();
      if (CFG_NUM_CH >= 4) begin
        case (ch)
          0:       sizes = '{5, 9, 1, 6, 12, 5};
          1:       sizes = '{2, 3, 8, 4, 1, 1};
          2:       sizes = '{3, 7, 16, 2, 4, 13};
          default: sizes = '{6, 5, 2, 9, 1, 4};
        endcase
      end else begin
        case (ch)
          0:       sizes = '{22, 5, 1, 6, 7, 9};
          default: sizes = '{3, 3, 22, 2, 2, 18};
        endcase
      end
      for (int i = 0; i < sizes.size(); i += 2) begin
        int cls;
        cls = env.chans[ch].cls;
        env.push(ch, ok(FV_FTYPE_I, 1'b1, sizes[i], sizes[i+1], pick_slh(cls)));
        env.push(ch, ok(FV_FTYPE_P, 1'b0, sizes[i], sizes[i+1], pick_slh(cls)));
        env.push(ch, ok(FV_FTYPE_B, 1'b0, sizes[i], sizes[i+1], pick_slh(cls)));
        env.push(ch, ok(FV_FTYPE_P, 1'b0, sizes[i], sizes[i+1], pick_slh(cls)));
      end
    end
    // The widest and the tallest frame of the configuration on channel 0
    env.push(0, ok(FV_FTYPE_I, 1'b1, FV_MAX_MBW, 2, FV_SLH_ROW));
    env.push(0, ok(FV_FTYPE_P, 1'b0, FV_MAX_MBW, 2, FV_SLH_FRAME));
    env.push(0, ok(FV_FTYPE_I, 1'b1, 1, FV_MAX_MBH, FV_SLH_GROUP));
    for (int ch = 0; ch < nch; ch++) env.ring(ch);
    // A ring stall of channel 0 sets CH_STATUS.RING_STALL until its next published slice
    env.pipe.stall(0, env.cyc);
    env.clocks(6);
    if (env.vif.stat_ring_stall[0] !== 1'b1) fv_sch_ut_log::error("RING_STALL not set by a stall");
    env.wait_idle("order", 600000);
    if (env.vif.stat_ring_stall[0] !== 1'b0)
      fv_sch_ut_log::error("RING_STALL not cleared by a slice");
    foreach (env.chans[i]) begin
      foreach (env.chans[i].codes[j]) begin
        if (env.chans[i].codes[j] != FV_ST_OK) begin
          fv_sch_ut_log::error(
            $sformatf("order: channel %0d completion %0d code %0d", i, j, env.chans[i].codes[j]));
        end
      end
    end
    check_ordering();
    // Directed ordering case: the done reports of an I frame come 1,500 cycles late; the P
    // frame that references it starts only after them and after the I frame's status write
    begin
      fv_sch_ut_desc di;
      fv_sch_ut_desc dp;
      int            r0;
      r0                    = env.sb.run_ch.size();
      env.pipe.done_lat_min = 1500;
      env.pipe.done_lat_max = 1600;
      di                    = ok(FV_FTYPE_I, 1'b1, 3, 5, FV_SLH_GROUP);
      dp                    = ok(FV_FTYPE_P, 1'b0, 3, 5, FV_SLH_ROW);
      env.push(0, di);
      env.push(0, dp);
      env.ring(0);
      env.wait_idle("order late done", 100000);
      env.pipe.done_lat_min = 20;
      env.pipe.done_lat_max = 150;
      if (env.sb.run_seq.size() != r0 + 2 || env.sb.run_seq[r0+1] != dp.seq) begin
        fv_sch_ut_log::error("order: the late-done pair did not run as two runs");
      end else if (env.sb.run_start_cyc[r0+1] <= di.done_cyc ||
                   env.sb.run_start_cyc[r0+1] < env.sb.run_start_cyc[r0] + 1500) begin
        fv_sch_ut_log::error($sformatf(
                             "order: P frame started at %0d, its reference completed at %0d",
                             env.sb.run_start_cyc[r0+1],
                             di.done_cyc
                             ));
      end
    end
    done_phases++;
    $display("[%0t] phase order: %0d runs, %0d/%0d/%0d MBs, %0d events, %0d requests, %0d statuses",
             $time, env.sb.run_ch.size(), env.sb.mbs[0], env.sb.mbs[1], env.sb.mbs[2], env.sb.grps,
             env.sb.rqs, env.sb.stat_writes);
  endtask

  local task expect_codes(int ch, int first, int exp[$], string what);
    for (int i = 0; i < exp.size(); i++) begin
      if (first + i >= env.chans[ch].codes.size()) begin
        fv_sch_ut_log::error($sformatf("%s: channel %0d completion %0d missing", what, ch, i));
      end else if (env.chans[ch].codes[first+i] != exp[i]) begin
        fv_sch_ut_log::error($sformatf(
                             "%s: channel %0d completion %0d code %0d, expected %0d",
                             what,
                             ch,
                             i,
                             env.chans[ch].codes[first+i],
                             exp[i]
                             ));
      end
    end
  endtask

  task phase_checks();
    fv_sch_ut_desc  d;
    fv_sch_ut_frame occ;
    int             w;
    int             h;
    int             c0;
    int             c1;
    int             exp0[$];
    int             exp1[$];
    w = (CFG_NUM_CH >= 4) ? 16 : 22;
    h = (CFG_NUM_CH >= 4) ? 8 : 9;
    env.setup(0, FV_CLS_RT, 32, 8, FV_SLH_GROUP, 4, 1'b1);
    env.reclass(1, FV_CLS_BE, FV_SLH_FRAME, 4, 1'b1);
    c0 = env.chans[0].codes.size();
    c1 = env.chans[1].codes.size();
    // Channel 0: NEED_IDR after CH_CTRL.EN, then every BAD_DESCRIPTOR case
    env.push(0, ok(FV_FTYPE_P, 1'b0, 3, 3, 0));
    exp0.push_back(FV_ST_NEED_IDR);
    for (int k = 0; k < 19; k++) begin
      d = ok(FV_FTYPE_I, 1'b1, 3, 3, 0);
      case (k)
        0: begin
          d.ftype = 3;
          d.idr   = 1'b0;
        end
        1:  d.ftype = FV_FTYPE_P;
        2:  d.ftype = FV_FTYPE_B;
        3:  d.dbf_idc = 3;
        4:  d.alpha = 7;
        5:  d.alpha = 8;
        6:  d.alpha = 9;
        7:  d.beta = 7;
        8:  d.beta = 8;
        9:  d.beta = 9;
        10: begin
          d.qp_ovr = 1'b1;
          d.qp     = 52;
        end
        11: d.crop_w = 0;
        12: d.crop_h = 16 * 3 - 1;
        13: d.crop_x = 3;
        14: begin
          d.crop_w   = CFG_MAX_WIDTH + 2;
          d.y_stride = 16 * ((d.crop_x + d.crop_w + 15) / 16);
        end
        15: d.crop_h = CFG_MAX_HEIGHT + 2;
        16: d.y_stride = d.y_stride + 8;
        17: d.c_stride = 8;
        default: begin
          d.y_stride = 16 * ((d.crop_x + d.crop_w - 1) / 16);
        end
      endcase
      env.push(0, d);
      exp0.push_back(FV_ST_BAD_DESC);
    end
    // A large frame that runs while channel 1's bad descriptors complete
    env.push(0, ok(FV_FTYPE_I, 1'b1, w, h, FV_SLH_ROW));
    exp0.push_back(FV_ST_OK);
    env.pipe.rdy_pct[0] = 15;
    env.ring(0);
    wait (env.chans[0].cur != null);
    occ = env.chans[0].cur;
    d   = ok(FV_FTYPE_I, 1'b1, 2, 2, FV_SLH_FRAME);
    env.push(1, d);
    d = ok(FV_FTYPE_I, 1'b1, 2, 2, 3);
    env.push(1, d);
    d            = ok(FV_FTYPE_I, 1'b1, 2, 2, FV_SLH_ROW);
    d.fetch_resp = FV_MRSP_DECERR;
    env.push(1, d);
    exp1 = '{FV_ST_BAD_DESC, FV_ST_BAD_DESC, FV_ST_BUS_ERR};
    env.ring(1);
    wait (env.chans[1].codes.size() >= c1 + 3 || env.chans[0].cur != occ);
    if (env.chans[0].cur != occ) begin
      fv_sch_ut_log::error("checks: channel 1's bad descriptors waited for channel 0's frame");
    end
    env.pipe.rdy_pct[0] = 70;
    env.wait_idle("checks part 1", 400000);
    // Channel 0, same sequence: late B skipped, B and P run, size change refused, NEED_IDR
    // after it, a fetch error, then an IDR frame
    d      = ok(FV_FTYPE_B, 1'b0, w, h, 0);
    d.late = 1'b1;
    env.push(0, d);
    exp0.push_back(FV_ST_SKIPPED_LATE);
    env.push(0, ok(FV_FTYPE_B, 1'b0, w, h, FV_SLH_GROUP));
    exp0.push_back(FV_ST_OK);
    env.push(0, ok(FV_FTYPE_P, 1'b0, w, h, FV_SLH_FRAME));
    exp0.push_back(FV_ST_OK);
    env.push(0, ok(FV_FTYPE_P, 1'b0, w - 1, h, 0));
    exp0.push_back(FV_ST_BAD_DESC);
    env.push(0, ok(FV_FTYPE_P, 1'b0, w, h, 0));
    exp0.push_back(FV_ST_NEED_IDR);
    d            = ok(FV_FTYPE_I, 1'b1, 2, 3, 0);
    d.fetch_resp = FV_MRSP_SLVERR;
    env.push(0, d);
    exp0.push_back(FV_ST_BUS_ERR);
    env.push(0, ok(FV_FTYPE_I, 1'b1, 2, 3, 3));
    exp0.push_back(FV_ST_OK);
    env.ring(0);
    env.push(1, ok(FV_FTYPE_I, 1'b1, 2, 5, FV_SLH_GROUP));
    exp1.push_back(FV_ST_OK);
    // QP is ignored without QP_OVR: a value above 51 passes
    d        = ok(FV_FTYPE_P, 1'b0, 2, 5, FV_SLH_ROW);
    d.qp_ovr = 1'b0;
    d.qp     = 60;
    env.push(1, d);
    exp1.push_back(FV_ST_OK);
    // LATE_SKIP skips late B frames of real-time channels only
    d      = ok(FV_FTYPE_B, 1'b0, 2, 5, FV_SLH_GROUP);
    d.late = 1'b1;
    env.push(1, d);
    exp1.push_back(FV_ST_OK);
    env.ring(1);
    env.wait_idle("checks part 2", 400000);
    expect_codes(0, c0, exp0, "checks");
    expect_codes(1, c1, exp1, "checks");
    done_phases++;
    $display("[%0t] phase checks: %0d + %0d descriptors", $time, exp0.size(), exp1.size());
  endtask

  task phase_edf();
    int dl   [5];
    int order[$];
    int r0;
    // Relative deadlines; channel 3's lies in the past and channel 4's 2^30 + 2^29 + 2^28
    // ticks ahead, so that the unsigned order of the words differs from the signed difference
    dl = '{5000, 3000, -6000, 32'h7000_0000, 7000};
    env.reclass(0, FV_CLS_RT, FV_SLH_GROUP, 4, 1'b0);
    for (int ch = 1; ch <= 5; ch++) begin
      if (ch >= 4) env.setup(ch, FV_CLS_RT, 8, 4, FV_SLH_ROW, 4, 1'b0);
      else env.reclass(ch, FV_CLS_RT, FV_SLH_ROW, 4, 1'b0);
    end
    env.pipe.rdy_pct[0] = 20;
    env.push(0, ok(FV_FTYPE_I, 1'b1, 16, 8, FV_SLH_GROUP));
    env.ring(0);
    wait (env.chans[0].cur != null);
    r0 = env.sb.run_ch.size();
    for (int ch = 1; ch <= 5; ch++) begin
      fv_sch_ut_desc d;
      d          = ok(FV_FTYPE_I, 1'b1, 2, 2, FV_SLH_ROW);
      d.deadline = env.vif.stat_tick + dl[ch-1];
      env.push(ch, d);
    end
    for (int ch = 1; ch <= 5; ch++) env.ring(ch);
    env.pipe.rdy_pct[0] = 70;
    env.wait_idle("edf", 300000);
    for (int i = r0; i < env.sb.run_ch.size(); i++) begin
      if (env.sb.run_ch[i] != 0) order.push_back(env.sb.run_ch[i]);
    end
    if (order.size() != 5 || order[0] != 3 || order[1] != 2 || order[2] != 1 || order[3] != 5 ||
        order[4] != 4) begin
      fv_sch_ut_log::error($sformatf(
                           "edf: run order %p after channel 0, expected '{3, 2, 1, 5, 4}", order));
    end
    done_phases++;
    $display("[%0t] phase edf: order %p", $time, order);
  endtask

  task phase_wrr();
    int     chs   [$];
    int     q     [$];
    int     rem   [int];
    int     r0;
    int     cur;
    int     exp_ch[$];
    int     exp_g [$];
    int     got_ch[$];
    int     got_g [$];
    longint t_rel;
    if (CFG_NUM_CH >= 5) begin
      chs = '{2, 3, 4};
      q   = '{1, 2, 3};
    end else begin
      chs = '{0, 1};
      q   = '{1, 2};
    end
    t_rel = env.cyc + 400;
    foreach (chs[i]) begin
      fv_sch_ut_desc d;
      env.reclass(chs[i], FV_CLS_BE, FV_SLH_ROW, q[i], 1'b0);
      d = ok(FV_FTYPE_I, 1'b1, 8, 16, (i % 2) ? FV_SLH_GROUP : FV_SLH_ROW);
      env.push(chs[i], d);
      env.mem.hold[d.addr] = t_rel;
      rem[chs[i]]          = 4;
    end
    r0                  = env.sb.run_ch.size();
    env.pipe.rdy_pct[0] = 50;
    foreach (chs[i]) env.ring(chs[i]);
    env.wait_idle("wrr", 400000);
    env.pipe.rdy_pct[0] = 70;
    for (int i = r0; i < env.sb.run_ch.size(); i++) begin
      got_ch.push_back(env.sb.run_ch[i]);
      got_g.push_back(env.sb.run_groups[i]);
    end
    // Reference: round-robin over the waiting frames from the first choice
    if (got_ch.size() > 0) begin
      cur = got_ch[0];
      while (rem.num() > 0) begin
        int n;
        int qi;
        foreach (chs[i]) if (chs[i] == cur) qi = q[i];
        n = (rem.num() > 1 && rem[cur] > qi) ? qi : rem[cur];
        exp_ch.push_back(cur);
        exp_g.push_back(n);
        rem[cur] -= n;
        if (rem[cur] == 0) rem.delete(cur);
        if (rem.num() == 0) break;
        do cur = (cur + 1) % CFG_NUM_CH; while (!rem.exists(cur));
      end
    end
    if (got_ch != exp_ch || got_g != exp_g) begin
      fv_sch_ut_log::error(
        $sformatf("wrr: runs %p groups %p, expected %p groups %p", got_ch, got_g, exp_ch, exp_g));
    end
    done_phases++;
    $display("[%0t] phase wrr: runs %p groups %p", $time, got_ch, got_g);
  endtask

  task phase_preempt();
    int be;
    int r0;
    int g_at;
    int hb;
    int ng;
    be = (CFG_NUM_CH >= 5) ? 2 : 1;
    hb = (CFG_NUM_CH >= 5) ? 24 : 18;
    ng = (hb + 3) / 4;
    env.reclass(0, FV_CLS_RT, FV_SLH_FRAME, 4, 1'b0);
    env.reclass(be, FV_CLS_BE, FV_SLH_GROUP, 255, 1'b0);
    r0                  = env.sb.run_ch.size();
    env.pipe.rdy_pct[0] = 40;
    env.push(be, ok(FV_FTYPE_I, 1'b1, (CFG_NUM_CH >= 5) ? 8 : 11, hb, FV_SLH_GROUP));
    env.ring(be);
    wait (env.sb.run_ch.size() > r0 && env.sb.run_groups[r0] >= 1);
    // A failing real-time descriptor completes at once and does not preempt
    begin
      fv_sch_ut_desc db;
      int            n0;
      n0       = env.chans[0].codes.size();
      db       = ok(FV_FTYPE_I, 1'b1, 3, 3, FV_SLH_FRAME);
      db.ftype = 3;
      db.idr   = 1'b0;
      env.push(0, db);
      env.ring(0);
      wait (env.chans[0].codes.size() > n0);
      env.clocks(100);
      if (env.sb.run_ch.size() != r0 + 1) begin
        fv_sch_ut_log::error("preempt: a failing real-time descriptor preempted the frame");
      end
    end
    g_at = env.sb.run_groups[r0];
    if (g_at + 2 >= ng) fv_sch_ut_log::error("preempt: the best-effort frame ran too far");
    env.push(0, ok(FV_FTYPE_I, 1'b1, 3, 3, FV_SLH_FRAME));
    env.ring(0);
    env.wait_idle("preempt", 300000);
    env.pipe.rdy_pct[0] = 70;
    if (env.sb.run_ch.size() != r0 + 3 || env.sb.run_ch[r0] != be || env.sb.run_ch[r0+1] != 0 ||
        env.sb.run_ch[r0+2] != be) begin
      fv_sch_ut_log::error(
        $sformatf(
        "preempt: runs %p from %0d, expected BE %0d, RT 0, BE %0d", env.sb.run_ch, r0, be, be));
    end else begin
      if (env.sb.run_frm_end[r0])
        fv_sch_ut_log::error("preempt: best-effort run was not preempted");
      if (env.sb.run_groups[r0] > g_at + 2) begin
        fv_sch_ut_log::error($sformatf(
                             "preempt: %0d groups before the switch, group %0d ran at the doorbell",
                             env.sb.run_groups[r0],
                             g_at
                             ));
      end
      if (env.sb.run_groups[r0] + env.sb.run_groups[r0+2] != ng) begin
        fv_sch_ut_log::error("preempt: the resumed run does not finish the frame's groups");
      end
    end
    if (!env.sb.preempted_seen[be]) fv_sch_ut_log::error("preempt: CH_STATUS.PREEMPTED never set");
    if (env.vif.stat_preempted[be] !== 1'b0) fv_sch_ut_log::error("preempt: PREEMPTED still set");
    done_phases++;
    $display("[%0t] phase preempt: runs of groups %0d + %0d around the real-time frame", $time,
             env.sb.run_groups[r0], env.sb.run_groups[r0+2]);
  endtask

  // Waits until channel ch's started frame has had n MBs accepted on src
  local task wait_running(int ch, int n);
    fv_sch_ut_frame fr;
    wait (env.chans[ch].cur != null && env.chans[ch].cur.next_k[0] >= n);
  endtask

  task phase_abort();
    fv_sch_ut_desc  d;
    fv_sch_ut_frame fr;
    int             c0;
    int             exp0[$];
    int             tag;
    env.reclass(0, FV_CLS_RT, FV_SLH_ROW, 4, 1'b0);
    if (!env.chans[1].en) env.enable(1);
    c0                  = env.chans[0].codes.size();
    env.pipe.rdy_pct[0] = 30;
    // Software abort of a running frame
    env.push(0, ok(FV_FTYPE_I, 1'b1, 6, 8, FV_SLH_ROW));
    env.ring(0);
    wait_running(0, 10);
    env.abort(0);
    exp0.push_back(FV_ST_ABORTED);
    env.wait_idle("abort", 200000);
    // Abort of an idle channel
    env.abort(1);
    env.wait_idle("abort idle", 20000);
    env.enable(1);
    // After the abort: NEED_IDR, then an IDR frame runs
    env.enable(0);
    env.push(0, ok(FV_FTYPE_P, 1'b0, 6, 8, FV_SLH_ROW));
    exp0.push_back(FV_ST_NEED_IDR);
    env.push(0, ok(FV_FTYPE_I, 1'b1, 6, 8, FV_SLH_GROUP));
    exp0.push_back(FV_ST_OK);
    env.ring(0);
    env.wait_idle("after abort", 200000);
    // Bus error report of a running frame
    env.push(0, ok(FV_FTYPE_P, 1'b0, 6, 8, FV_SLH_ROW));
    env.ring(0);
    wait_running(0, 10);
    fr           = env.chans[0].cur;
    d            = fr.d;
    tag          = fr.run_tag[$];
    d.inject     = fv_sch_ut_desc::INJ_BUSERR;
    d.inj_cli    = FV_CLI_FILL;
    d.inj_resp   = FV_MRSP_SLVERR;
    d.inj_wr     = 0;
    d.inj_addr   = 64'h00a5_1234_5600;
    fr.abort_req = 1'b1;
    env.mem.report(d.inj_cli, 0, tag, 1'b1, 1'b0, d.inj_resp, d.inj_addr);
    exp0.push_back(FV_ST_BUS_ERR);
    env.wait_idle("bus error", 200000);
    env.err_clear(0);
    // An error report without a tag is captured only
    env.mem.report(FV_CLI_DESC, 0, 0, 1'b0, 1'b1, FV_MRSP_DECERR, 64'h10_0000_0060);
    env.clocks(20);
    env.err_clear(0);
    // Staging overflow of a running frame (NEED_IDR first: the bus error set it)
    env.push(0, ok(FV_FTYPE_I, 1'b1, 6, 8, FV_SLH_FRAME));
    env.ring(0);
    wait_running(0, 12);
    fr           = env.chans[0].cur;
    fr.d.inject  = fv_sch_ut_desc::INJ_OVF;
    fr.abort_req = 1'b1;
    env.pipe.ovf(fr.run_tag[$], env.cyc);
    exp0.push_back(FV_ST_STG_OVF);
    env.wait_idle("overflow", 200000);
    // and a last IDR frame runs normally, after its deadline (counted in CH_DL_MISS)
    d      = ok(FV_FTYPE_I, 1'b1, 6, 8, FV_SLH_ROW);
    d.late = 1'b1;
    env.push(0, d);
    exp0.push_back(FV_ST_OK);
    // and a late B frame is coded, not skipped, with LATE_SKIP = 0
    d      = ok(FV_FTYPE_B, 1'b0, 6, 8, FV_SLH_GROUP);
    d.late = 1'b1;
    env.push(0, d);
    exp0.push_back(FV_ST_OK);
    env.ring(0);
    env.pipe.rdy_pct[0] = 70;
    env.wait_idle("end", 200000);
    // A fetched descriptor of a channel that is disabled before it starts is dropped and read
    // again after the channel is enabled
    begin
      fv_sch_ut_desc d1;
      int            c1;
      int            n_rd;
      c1                  = env.chans[1].codes.size();
      env.pipe.rdy_pct[0] = 15;
      env.push(0, ok(FV_FTYPE_I, 1'b1, (CFG_NUM_CH >= 4) ? 16 : 22, 8, FV_SLH_ROW));
      exp0.push_back(FV_ST_OK);
      env.ring(0);
      wait (env.chans[0].cur != null);
      d1 = ok(FV_FTYPE_I, 1'b1, 2, 2, FV_SLH_ROW);
      env.push(1, d1);
      n_rd = env.mem.rd_count.exists(d1.addr) ? env.mem.rd_count[d1.addr] : 0;
      env.ring(1);
      wait (env.chans[1].fetched);
      env.clocks(80);
      if (env.chans[0].cur == null || env.chans[1].cur != null) begin
        fv_sch_ut_log::error("abort: the drop case did not wait behind channel 0's frame");
      end
      env.ch_off(1);
      env.clocks(20);
      env.enable(1);
      env.pipe.rdy_pct[0] = 70;
      env.wait_idle("drop", 200000);
      if (env.mem.rd_count[d1.addr] != n_rd + 2) begin
        fv_sch_ut_log::error($sformatf(
                             "abort: the dropped descriptor was read %0d times, not 2",
                             env.mem.rd_count[d1.addr] - n_rd
                             ));
      end
      if (env.chans[1].codes.size() != c1 + 1 || env.chans[1].codes[$] != FV_ST_OK) begin
        fv_sch_ut_log::error("abort: the dropped descriptor did not run after the enable");
      end
    end
    expect_codes(0, c0, exp0, "abort");
    if (env.chans[0].dl_miss != 2) begin
      fv_sch_ut_log::error($sformatf(
                           "abort: %0d deadline misses counted, expected 2", env.chans[0].dl_miss));
    end
    done_phases++;
    $display("[%0t] phase abort: %0d descriptors", $time, exp0.size());
  endtask

  // +fv_phases=<names> runs only the phases named (comma-separated); all by default
  local function bit want(string name);
    string list;
    if (!$value$plusargs("fv_phases=%s", list)) return 1'b1;
    return fv_sch_ut_log::contains({",", list, ","}, {",", name, ","});
  endfunction

  task run();
    env.start();
    if (want("order")) phase_order();
    if (want("checks")) phase_checks();
    if (want("edf") && CFG_NUM_CH >= 6) phase_edf();
    if (want("wrr")) phase_wrr();
    if (want("preempt")) phase_preempt();
    if (want("abort")) phase_abort();
    check_ordering();
  endtask
endclass
