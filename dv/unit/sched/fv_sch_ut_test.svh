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
//  wrr:     best-effort frames share the sequencer by weighted round-robin (quantum in groups;
//           a channel with four staging slots ends its turn at each group, as its next group
//           needs every slot; another frame waits for the quantum rule only while a best-effort
//           tag is free).
//  preempt: a failing real-time descriptor does not preempt; a real-time frame preempts a
//           best-effort frame at its next group boundary; the best-effort frame resumes at the
//           next group; CH_STATUS.PREEMPTED meanwhile.
//  abort:   CH_ABORT of a running frame and of an idle channel, a bus error report of a running
//           frame, a staging overflow; NEED_IDR after each; error capture and its clear; late
//           frames coded and counted in CH_DL_MISS.
//  held:    a best-effort channel whose slot frees (a full bitstream ring) or motion reports
//           (d16 not final) the pipeline model keeps back: with four slots and four-row groups
//           the run ends at the first group (PREEMPTED); with five or eight slots, and for a P
//           frame's belt offset, the run holds the group's last MB, issues no MB of the next
//           group, and issues the held MB with RUN_LAST when a real-time frame is rung. The
//           real-time frame starts within rt_bound() cycles of its doorbell (as it does with
//           no best-effort frame) and completes before the release; then the best-effort frame
//           resumes and completes its groups in the runs that the slot rule gives.
//  tags:    best-effort runs keep their tags (RLAST slice reports held): a best-effort frame
//           does not wait for the quantum rule while no best-effort tag is free, no more than
//           FV_TAG_BE best-effort tags are ever valid, real-time frames rung then start within
//           rt_bound() cycles, and every frame completes once the reports come (phase_tags).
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
    int     qwin  [$];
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
    // Reference: round-robin over the waiting frames from the first choice. A turn ends at the
    // frame's end or at a group whose next group needs every staging slot of the channel
    // (CH_STG_SLOT_CNT - 1 below its rows: doc/sched.rst, run end), after which the frame resumes
    // in its next turn; and at a group end once its groups reach the quantum while another frame
    // waits, which a best-effort frame does only while a best-effort tag is free (doc/sched.rst,
    // waiting frames, tag reserve): from the scoreboard's window of the group's last MB, the turn
    // must end there when a tag was free in every cycle of it and may not when in none.
    if (got_ch.size() > 0) begin
      int i;
      i   = 0;
      cur = got_ch[0];
      while (rem.num() > 0) begin
        int n;
        int qi;
        int key;
        bit end_ok;
        if (i >= got_ch.size() || got_ch[i] != cur) begin
          fv_sch_ut_log::error($sformatf(
                               "wrr: run %0d of channel %0d, expected %0d (runs %p groups %p)",
                               i,
                               (i < got_ch.size()) ? got_ch[i] : -1,
                               cur,
                               got_ch,
                               got_g
                               ));
          break;
        end
        foreach (chs[j]) if (chs[j] == cur) qi = q[j];
        n = got_g[i];
        if (n < 1 || n > rem[cur]) begin
          fv_sch_ut_log::error(
            $sformatf("wrr: run %0d of channel %0d has %0d groups, %0d left", i, cur, n, rem[cur]));
          break;
        end
        for (int j = 1; j <= n; j++) begin
          bit slot_end;
          bit quantum;
          if (j == rem[cur]) break;
          key      = (r0 + i) * 256 + j;
          slot_end = fv_sch_ut_geom::grp_rows(16, 4 - rem[cur] + j) > env.chans[cur].stg_cnt - 1;
          quantum  = rem.num() > 1 && j >= qi;
          if (!env.sb.dec_any.exists(key)) begin
            fv_sch_ut_log::error($sformatf("wrr: run %0d, no window for group end %0d", i, j));
            continue;
          end
          if (j < n && slot_end) begin
            fv_sch_ut_log::error($sformatf(
                                 "wrr: run %0d of channel %0d continued past group %0d %s",
                                 i,
                                 cur,
                                 j,
                                 "whose next group needs every slot"
                                 ));
          end
          if (j < n && quantum && env.sb.dec_all[key]) begin
            fv_sch_ut_log::error($sformatf(
                                 "wrr: run %0d of channel %0d continued past its quantum at %s %0d",
                                 i,
                                 cur,
                                 "group end (a best-effort tag free and a frame waiting)",
                                 j
                                 ));
          end
          end_ok = slot_end || (quantum && env.sb.dec_any[key]);
          if (j == n && !end_ok) begin
            fv_sch_ut_log::error($sformatf(
                                 "wrr: run %0d of channel %0d ended at group end %0d %s (%s %0d)",
                                 i,
                                 cur,
                                 j,
                                 "without a reason",
                                 quantum ? "no best-effort tag free; quantum" : "quantum",
                                 qi
                                 ));
          end
          if (quantum) qwin.push_back(env.sb.dec_all[key] ? 2 : env.sb.dec_any[key]);
        end
        rem[cur] -= n;
        i++;
        if (rem[cur] == 0) rem.delete(cur);
        if (rem.num() == 0) break;
        do cur = (cur + 1) % CFG_NUM_CH; while (!rem.exists(cur));
      end
      if (i != got_ch.size()) begin
        fv_sch_ut_log::error($sformatf(
                             "wrr: %0d runs, the frames' groups end at run %0d (runs %p %s %p)",
                             got_ch.size(),
                             i,
                             got_ch,
                             "groups",
                             got_g
                             ));
      end
    end else begin
      fv_sch_ut_log::error("wrr: no run");
    end
    done_phases++;
    $display("[%0t] phase wrr: runs %p groups %p; quantum ends with a best-effort tag %s %p", $time,
             got_ch, got_g, "free in none (0), some (1) or every (2) cycle of the window", qwin);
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

  // Cycles from a real-time doorbell to its first MB taken by src when no best-effort group is in
  // progress, or when the group in progress waits at its last MB (doc/sched.rst, real-time start
  // latency and latencies), with the models of phase held (every ready high, no gaps between
  // read beats): 1 the HEAD copy taking the test's write, 1 the AR register, 1 the AR taken, the
  // memory model's longest read latency and the burst (8 beats at 128 bits, 16 at 64), 1 slot
  // full, 5 the choice, 1 + beats read (6 or 12) + 4 to the table write, 2 to the run start, 5 to
  // the group-start event, 1 to the row QP request, 1 the request taken, the rate-control
  // model's longest answer delay + 1, 3 from the answer to the first MB on the streams, 1 src
  // taking it; and 16 for the figures the specification gives as "about" (multi-camera 123,
  // sensor-node 137).
  local function int rt_bound();
    int beats;
    int rd;
    beats = 128 / FV_MEM_BEAT_B;
    rd    = 96 / FV_MEM_BEAT_B;
    return 1 + 1 + 1 + env.mem.lat_max + beats + 1 + 5 + (1 + rd + 4) + 2 + 5 + 1 + 1 +
        env.pipe.qp_lat_max + 1 + 3 + 1 + 16;
  endfunction

  // The runs of a best-effort frame of h MB rows from group g0 on while no other frame waits and
  // its quantum is not reached: a run continues past group g only when the held last MB can wait
  // for the next group's slots (its own row holds one: CH_STG_SLOT_CNT - 1 >= the next group's
  // rows), else it ends there and the frame resumes (doc/sched.rst, run end)
  local function void be_runs(int h, int stg, int g0, ref int gl[$]);
    int ng;
    int n;
    ng = (h + 3) / 4;
    n  = 0;
    for (int g = g0; g < ng; g++) begin
      n++;
      if (g == ng - 1 || fv_sch_ut_geom::grp_rows(h, g + 1) > stg - 1) begin
        gl.push_back(n);
        n = 0;
      end
    end
  endfunction

  // Every ready of the models high and no read beat gaps (1), or the earlier settings back (0)
  local int sv_rdy   [3];
  local int sv_grp;
  local int sv_rq;
  local int sv_stall;
  local int sv_ar;
  local int sv_gap;
  local task held_fast(bit on);
    if (on) begin
      foreach (sv_rdy[s]) begin
        sv_rdy[s]           = env.pipe.rdy_pct[s];
        env.pipe.rdy_pct[s] = 100;
      end
      sv_grp               = env.pipe.grp_rdy_pct;
      sv_rq                = env.pipe.rq_rdy_pct;
      sv_stall             = env.pipe.stall_len;
      sv_ar                = env.mem.ar_rdy_pct;
      sv_gap               = env.mem.r_gap_pct;
      env.pipe.grp_rdy_pct = 100;
      env.pipe.rq_rdy_pct  = 100;
      env.pipe.stall_len   = 0;
      env.mem.ar_rdy_pct   = 100;
      env.mem.r_gap_pct    = 0;
    end else begin
      foreach (sv_rdy[s]) env.pipe.rdy_pct[s] = sv_rdy[s];
      env.pipe.grp_rdy_pct = sv_grp;
      env.pipe.rq_rdy_pct  = sv_rq;
      env.pipe.stall_len   = sv_stall;
      env.mem.ar_rdy_pct   = sv_ar;
      env.mem.r_gap_pct    = sv_gap;
    end
    env.clocks(2);
  endtask

  // Rings a 2 x 2 MB IDR frame on real-time channel r and returns the cycles from the doorbell to
  // its first MB taken by src (-1 when it has not started within lim cycles)
  local task held_rt_ring(int r, int lim, output int lat, output int ri);
    longint t0;
    int     n0;
    n0 = env.sb.run_ch.size();
    env.push(r, ok(FV_FTYPE_I, 1'b1, 2, 2, FV_SLH_FRAME));
    held_fast(1'b1);
    t0 = env.cyc;
    env.ring(r);
    lat = -1;
    ri  = -1;
    for (int i = 0; i < lim && lat < 0; i++) begin
      for (int j = n0; j < env.sb.run_ch.size(); j++) begin
        if (env.sb.run_ch[j] == r) begin
          lat = int'(env.sb.run_start_cyc[j] - t0);
          ri  = j;
        end
      end
      if (lat < 0) env.clocks(1);
    end
    held_fast(1'b0);
  endtask

  // Channel ch's started frame has had its MBs before k taken on the three streams
  local function bit taken(int ch, int k);
    fv_sch_ut_frame fr;
    fr = env.chans[ch].cur;
    return fr != null && fr.next_k[0] >= k && fr.next_k[1] >= k && fr.next_k[2] >= k;
  endfunction

  // One case of phase held on best-effort channel b (CH_STG_SLOT_CNT stg, default slice one row,
  // quantum 255) and real-time channel r: frame db of b runs with its packing held (mot = 0: slot
  // frees and slices, a full bitstream ring) or its motion reports held (mot = 1: d16 not final);
  // its first run ends or waits at the last MB of group hg; the real-time frame rung then starts
  // within the bound, before b's frees or reports come; after the release b resumes and
  // completes its groups.
  local task held_case(string what, int b, int r, int stg, fv_sch_ut_desc db, bit mot, int hg);
    fv_sch_ut_frame fr;
    int             r0;
    int             cr;
    int             kl;
    int             lat;
    int             ri;
    int             lim;
    int             bound;
    bit             bad;
    string          why;
    int             ng;
    int             exp_ch[$];
    int             exp_g [$];
    int             got_ch[$];
    int             got_g [$];
    int             rest  [$];
    bound = rt_bound();
    r0    = env.sb.run_ch.size();
    cr    = env.chans[r].codes.size();
    if (mot) env.pipe.hold_mot(b);
    else env.pipe.hold_pack(b);
    env.push(b, db);
    env.ring(b);
    // Every MB of b before group hg's last taken on the three streams
    kl = 4 * db.wmb() * (hg + 1) - 1;
    for (int i = 0; i < 40000 && !taken(b, kl); i++) begin
      env.clocks(1);
    end
    fr = env.chans[b].cur;
    if (!taken(b, kl)) begin
      fv_ut_report::fail($sformatf(
                         "%s: channel %0d's MBs up to group %0d's last not taken", what, b, hg));
    end
    // A full ring: the packer reports the stall
    if (!mot) env.pipe.stall(b, env.cyc);
    if (stg < fv_sch_ut_geom::grp_rows(fr.h, hg + 1) + 1) begin
      // The next group needs every slot: the run ends at the group on its own
      for (int i = 0; i < 2000 && fr.next_k[0] <= kl; i++) env.clocks(1);
      env.clocks(200);
      if (fr.next_k[0] != kl + 1 || env.sb.in_run[0] || env.sb.run_ch.size() != r0 + 1 ||
          env.sb.run_groups[r0] != hg + 1 || env.sb.run_frm_end[r0]) begin
        fv_sch_ut_log::error($sformatf(
                             "%s: the run did not end at group %0d %s %0d slots)",
                             what,
                             hg,
                             "(the next group needs all",
                             stg
                             ));
      end
      if (env.vif.stat_preempted[b] !== 1'b1) begin
        fv_sch_ut_log::error($sformatf("%s: CH_STATUS.PREEMPTED not set", what));
      end
    end else begin
      // The run holds group hg's last MB while the next group cannot start: no MB of it and no
      // MB of the next group issued, no group-start event or row QP request of the next group
      bad = 1'b0;
      if (mot) why = "final belt offset";
      else why = "free slots";
      for (int i = 0; i < 1000; i++) begin
        env.clocks(1);
        ng = fr.ev_of_group(hg + 1);
        if (!bad && (fr.next_k[0] > kl || fr.next_k[1] > kl || fr.next_k[2] > kl ||
                     fr.next_ev > ng || fr.next_rq > 4 * (hg + 1))) begin
          bad = 1'b1;
          fv_sch_ut_log::error($sformatf(
                               "%s: group %0d's last MB issued while the next group has no %s %s",
                               what,
                               hg,
                               why,
                               $sformatf(
                                 "(streams at k %0d %0d %0d, last MB %0d, %0d %s %0d)",
                                 fr.next_k[0],
                                 fr.next_k[1],
                                 fr.next_k[2],
                                 kl,
                                 fr.next_ev,
                                 "events, row QP requests",
                                 fr.next_rq
                               )
                               ));
        end
      end
      if (env.vif.stat_preempted[b] !== 1'b0) begin
        fv_sch_ut_log::error($sformatf(
                             "%s: CH_STATUS.PREEMPTED set while the run holds its MB", what));
      end
    end
    if (!mot && env.vif.stat_ring_stall[b] !== 1'b1) begin
      fv_sch_ut_log::error($sformatf("%s: CH_STATUS.RING_STALL not set", what));
    end
    // The real-time frame starts within the bound while b's frees or reports are still held
    lim = 5000;
    held_rt_ring(r, lim, lat, ri);
    if (lat < 0) begin
      fv_sch_ut_log::error(
        $sformatf("%s: real-time frame not started %0d cycles after %s", what, lim, "its doorbell"
        ));
    end else begin
      if (lat > bound) begin
        fv_sch_ut_log::error(
          $sformatf(
          "%s: real-time frame started %0d cycles after its doorbell, bound %0d", what, lat, bound
          ));
      end
      if (ri != r0 + 1 || env.sb.run_ch[r0] != b || env.sb.run_groups[r0] != hg + 1 ||
          env.sb.run_frm_end[r0]) begin
        fv_sch_ut_log::error($sformatf(
                             "%s: runs %p groups %p from %0d, expected %0d (%0d groups), then %0d",
                             what,
                             env.sb.run_ch,
                             env.sb.run_groups,
                             r0,
                             b,
                             hg + 1,
                             r
                             ));
      end
      if (fr.next_k[0] != kl + 1) begin
        fv_sch_ut_log::error($sformatf(
                             "%s: channel %0d at k %0d when the real-time frame started, not %0d",
                             what,
                             b,
                             fr.next_k[0],
                             kl + 1
                             ));
      end
    end
    $display("[%0t] phase held, %s: real-time frame started %0d cycles after %s (bound %0d)",
             $time, what, lat, "its doorbell", bound);
    // It completes while b's frees or reports are still held, and b does not resume meanwhile
    // (not waited for when it has not started: the release comes at once)
    if (lat >= 0) begin
      for (int i = 0; i < 20000 && env.chans[r].codes.size() <= cr; i++) env.clocks(1);
      env.clocks(300);
      if (env.chans[r].codes.size() != cr + 1) begin
        fv_sch_ut_log::error($sformatf("%s: the real-time frame did not complete while held", what
                             ));
      end
      if (env.sb.run_ch.size() != r0 + 2) begin
        fv_sch_ut_log::error(
          $sformatf("%s: %0d runs before the release, expected 2", what, env.sb.run_ch.size() - r0
          ));
      end
      if (env.vif.stat_preempted[b] !== 1'b1) begin
        fv_sch_ut_log::error($sformatf("%s: CH_STATUS.PREEMPTED not set while preempted", what));
      end
      if (mot ? env.pipe.mots_held() == 0 : env.pipe.frees_held() == 0) begin
        fv_sch_ut_log::error($sformatf("%s: nothing held at the release", what));
      end
    end
    // Release: b resumes and completes every group
    if (mot) env.pipe.release_mot(env.cyc);
    else env.pipe.release_pack(env.cyc);
    env.wait_idle(what, 200000);
    be_runs(fr.h, stg, hg + 1, rest);
    exp_ch = '{b, r};
    exp_g  = '{hg + 1, 1};
    foreach (rest[i]) begin
      exp_ch.push_back(b);
      exp_g.push_back(rest[i]);
    end
    for (int i = r0; i < env.sb.run_ch.size(); i++) begin
      got_ch.push_back(env.sb.run_ch[i]);
      got_g.push_back(env.sb.run_groups[i]);
    end
    if (got_ch != exp_ch || got_g != exp_g) begin
      fv_sch_ut_log::error(
        $sformatf("%s: runs %p groups %p, expected %p groups %p", what, got_ch, got_g, exp_ch, exp_g
        ));
    end
    if (env.chans[b].codes.size() == 0 || env.chans[b].codes[$] != FV_ST_OK ||
        env.chans[b].done_seq[$] != db.seq || !fr.ended) begin
      fv_sch_ut_log::error($sformatf("%s: channel %0d's frame did not complete", what, b));
    end
    if (env.chans[r].codes.size() != cr + 1 || env.chans[r].codes[$] != FV_ST_OK) begin
      fv_sch_ut_log::error($sformatf("%s: the real-time frame did not complete OK", what));
    end
    if (env.vif.stat_preempted[b] !== 1'b0) begin
      fv_sch_ut_log::error($sformatf("%s: PREEMPTED still set", what));
    end
    if (env.vif.stat_ring_stall[b] !== 1'b0) begin
      fv_sch_ut_log::error($sformatf("%s: RING_STALL still set", what));
    end
    $display("[%0t] phase held, %s: runs %p groups %p", $time, what, got_ch, got_g);
  endtask

  task phase_held();
    int            b;
    int            r;
    int            w;
    int            stg2;
    int            hg2;
    int            lat;
    int            ri;
    int            bound;
    fv_sch_ut_desc d;
    b     = (CFG_NUM_CH >= 8) ? 6 : 1;
    r     = (CFG_NUM_CH >= 8) ? 7 : 0;
    w     = (CFG_NUM_CH >= 8) ? 10 : 6;  // a group has more MBs than FV_BELT_AVG_EXCL
    bound = rt_bound();
    env.setup(r, FV_CLS_RT, 8, 4, FV_SLH_GROUP, 4, 1'b0);
    // The same start with no best-effort frame at all
    held_rt_ring(r, 5000, lat, ri);
    if (lat < 0 || lat > bound) begin
      fv_sch_ut_log::error($sformatf(
                           "held idle: real-time frame started %0d cycles after %s, bound %0d",
                           lat,
                           "its doorbell",
                           bound
                           ));
    end
    $display("[%0t] phase held, idle: real-time frame started %0d cycles after %s (bound %0d)",
             $time, lat, "its doorbell", bound);
    env.wait_idle("held idle", 50000);
    // (i) Four slots, four-row groups: the run ends at group 0, as group 1 needs every slot
    env.setup(b, FV_CLS_BE, 8, 4, FV_SLH_ROW, 255, 1'b0);
    held_case("held four slots", b, r, 4, ok(FV_FTYPE_I, 1'b1, w, 14, FV_SLH_ROW), 1'b0, 0);
    // (ii) Five slots (multi-camera) or eight (sensor-node): the run holds the last MB of the
    // first group after which the next group's slots are not free
    stg2 = (CFG_NUM_CH >= 8) ? 5 : 8;
    hg2  = (stg2 >= 8) ? 1 : 0;
    env.setup(b, FV_CLS_BE, 8, stg2, FV_SLH_ROW, 255, 1'b0);
    held_case("held slots", b, r, stg2, ok(FV_FTYPE_I, 1'b1, w, 12, FV_SLH_GROUP), 1'b0, hg2);
    // (iii) P frame, eight slots, late motion reports: the run holds group 0's last MB for d16
    env.setup(b, FV_CLS_BE, 8, 8, FV_SLH_ROW, 255, 1'b0);
    env.push(b, ok(FV_FTYPE_I, 1'b1, w, 12, FV_SLH_ROW));
    env.ring(b);
    env.wait_idle("held I frame", 100000);
    held_case("held belt offset", b, r, 8, ok(FV_FTYPE_P, 1'b0, w, 12, FV_SLH_ROW), 1'b1, 0);
    done_phases++;
  endtask

  // Waits until src has taken no MB for q cycles in a row (at most lim cycles)
  local task wait_src_quiet(int q, int lim);
    int n;
    int calm;
    n    = env.sb.mbs[0];
    calm = 0;
    for (int i = 0; i < lim && calm < q; i++) begin
      env.clocks(1);
      if (env.sb.mbs[0] != n) calm = 0;
      else calm++;
      n = env.sb.mbs[0];
    end
  endtask

  // The runs from run index r0 on, as channel and groups
  local function string runs_from(int r0);
    int c[$];
    int g[$];
    for (int i = r0; i < env.sb.run_ch.size(); i++) begin
      c.push_back(env.sb.run_ch[i]);
      g.push_back(env.sb.run_groups[i]);
    end
    return $sformatf("runs %p groups %p", c, g);
  endfunction

  // Phase tags (doc/sched.rst, tag reserve, waiting frames): the nal model holds the RLAST slice
  // report of every best-effort run of the loaded channels (their rings full), so that each of
  // those runs keeps its tag; their slot frees go on, so that their frames stay ready to resume.
  //  (i)   multi-camera: channel 0's one-group frame holds one best-effort tag; channels 1 and 2
  //        (16 slots, quantum 1) then get a four-group frame each: as the run in progress and
  //        channel 0 hold both best-effort tags, the other frame does not wait for the quantum
  //        rule, so each frame is coded in one run (a tag free in no cycle of any of its group
  //        ends' windows);
  //  (ii)  more best-effort frames (multi-camera: channels 3 to 5, four slots, three groups;
  //        sensor-node: channel 1, four slots, four groups, resumed at every group) until no run
  //        starts: exactly FV_TAG_BE best-effort tags are then held, by as many runs;
  //  (iii) three real-time frames rung one after another on channel r, each once the one before
  //        has completed: each starts within rt_bound() of its doorbell (no best-effort group is
  //        in progress) and completes while the reports are held, and no best-effort run starts;
  //  (iv)  the reports released: every frame completes OK.
  // At most FV_TAG_BE best-effort tags are valid in any cycle (scoreboard).
  task phase_tags();
    int            r;
    int            be    [$];
    int            r0;
    int            r1;
    int            bound;
    int            lat;
    int            ri;
    int            lats  [$];
    int            cr;
    int            held0;
    fv_sch_ut_desc dl    [$];
    fv_sch_ut_desc d;
    string         runs;
    bound = rt_bound();
    r     = (CFG_NUM_CH >= 8) ? 7 : 0;
    env.setup(r, FV_CLS_RT, 8, 4, FV_SLH_GROUP, 4, 1'b0);
    if (CFG_NUM_CH >= 8) begin
      int     x;
      int     n0;
      int     n1;
      int     n2;
      longint t_rel;
      // (i) Channel 0's one-group frame keeps its tag
      env.setup(0, FV_CLS_BE, 8, 4, FV_SLH_ROW, 1, 1'b0);
      env.pipe.hold_rlast(0);
      d = ok(FV_FTYPE_I, 1'b1, 6, 4, FV_SLH_ROW);
      dl.push_back(d);
      env.push(0, d);
      env.ring(0);
      for (int i = 0; i < 20000 && env.pipe.rlast_held() == 0; i++) env.clocks(1);
      if (env.pipe.rlast_held() == 0) fv_ut_report::fail("tags: channel 0's run did not end");
      r0    = env.sb.run_ch.size();
      t_rel = env.cyc + 400;
      n0    = env.chans[0].codes.size();
      n1    = env.chans[1].codes.size();
      n2    = env.chans[2].codes.size();
      for (int ch = 1; ch <= 2; ch++) begin
        env.setup(ch, FV_CLS_BE, 8, 16, FV_SLH_ROW, 1, 1'b0);
        d = ok(FV_FTYPE_I, 1'b1, 6, 16, FV_SLH_ROW);
        dl.push_back(d);
        env.push(ch, d);
        env.mem.hold[d.addr] = t_rel;
      end
      env.ring(1);
      env.ring(2);
      for (int i = 0; i < 100000 && env.chans[1].codes.size() <= n1; i++) env.clocks(1);
      for (int i = 0; i < 100000 && env.chans[2].codes.size() <= n2; i++) env.clocks(1);
      env.clocks(200);
      x    = (env.sb.run_ch.size() > r0) ? env.sb.run_ch[r0] : 1;
      runs = runs_from(r0);
      if (env.sb.run_ch.size() != r0 + 2 || env.sb.run_groups[r0] != 4 ||
          env.sb.run_ch[r0+1] != 3 - x || env.sb.run_groups[r0+1] != 4) begin
        fv_sch_ut_log::error(
          $sformatf(
          "tags (i): %s, expected each of channels 1 and 2 in one run of %s", runs, "four groups"));
      end else begin
        for (int j = 1; j < 4; j++) begin
          if (env.sb.dec_any[r0*256+j]) begin
            fv_sch_ut_log::error(
              $sformatf("tags (i): a best-effort tag free at channel %0d's group end %0d", x, j));
          end
        end
      end
      if (env.chans[0].cur == null || env.chans[0].codes.size() != n0) begin
        fv_sch_ut_log::error(
          "tags (i): channel 0's frame completed while its RLAST report is held");
      end
      $display("[%0t] phase tags (i): %s, best-effort tags %0d", $time, runs_from(r0),
               env.sb.be_tags_now);
    end
    // (ii) Load until no best-effort run starts
    held0 = env.sb.be_tags_now;
    r1    = env.sb.run_ch.size();
    if (CFG_NUM_CH >= 8) be = '{3, 4, 5};
    else be = '{1};
    foreach (be[i]) begin
      env.setup(be[i], FV_CLS_BE, 8, 4, FV_SLH_ROW, 1, 1'b0);
      env.pipe.hold_rlast(be[i]);
      d = ok(FV_FTYPE_I, 1'b1, 6, (CFG_NUM_CH >= 8) ? 12 : 16, FV_SLH_ROW);
      dl.push_back(d);
      env.push(be[i], d);
    end
    foreach (be[i]) env.ring(be[i]);
    env.clocks(500);
    wait_src_quiet(3000, 100000);
    runs = runs_from(r1);
    if (env.sb.run_ch.size() - r1 != FV_TAG_BE - held0 || env.sb.be_tags_now != FV_TAG_BE ||
        env.sb.in_run[0]) begin
      fv_sch_ut_log::error($sformatf(
                           "tags (ii): %s after %0d held, %0d best-effort tags valid, %s %0d",
                           runs,
                           held0,
                           env.sb.be_tags_now,
                           "expected runs up to FV_TAG_BE =",
                           FV_TAG_BE
                           ));
    end
    $display("[%0t] phase tags (ii): %s, best-effort tags held %0d (at most %0d so far)", $time,
             runs_from(r1), env.sb.be_tags_now, env.sb.be_tags_max);
    // (iii) Real-time frames while the best-effort tags are held
    for (int k = 0; k < 3; k++) begin
      r0 = env.sb.run_ch.size();
      cr = env.chans[r].codes.size();
      held_rt_ring(r, 5000, lat, ri);
      lats.push_back(lat);
      if (lat < 0 || lat > bound) begin
        fv_sch_ut_log::error($sformatf(
                             "tags (iii): real-time frame %0d started %0d cycles after %s %0d",
                             k,
                             lat,
                             "its doorbell (-1: not within 5,000), bound",
                             bound
                             ));
      end
      for (int i = 0; i < 20000 && env.chans[r].codes.size() <= cr; i++) env.clocks(1);
      env.clocks(300);
      runs = runs_from(r0);
      if (env.chans[r].codes.size() != cr + 1 || env.chans[r].codes[$] != FV_ST_OK) begin
        fv_sch_ut_log::error($sformatf("tags (iii): real-time frame %0d did not complete OK", k));
      end
      if (env.sb.run_ch.size() != r0 + ((lat < 0) ? 0 : 1) || env.sb.be_tags_now != FV_TAG_BE) begin
        fv_sch_ut_log::error($sformatf(
                             "tags (iii): %s around real-time frame %0d, %0d best-effort tags",
                             runs,
                             k,
                             env.sb.be_tags_now
                             ));
      end
      $display(
        "[%0t] phase tags (iii): real-time frame %0d started %0d cycles after %s %0d), %s %0d",
        $time, k, lat, "its doorbell (bound", bound, "best-effort tags held", env.sb.be_tags_now);
      if (lat < 0) break;
    end
    // (iv) Release: every frame completes
    r0 = env.sb.run_ch.size();
    env.pipe.release_rlast(env.cyc);
    env.wait_idle("tags", 400000);
    foreach (dl[i]) begin
      fv_sch_ut_chan c;
      bit            found;
      c     = env.chans[dl[i].ch];
      found = 1'b0;
      foreach (c.done_seq[j])
      if (c.done_seq[j] == dl[i].seq && c.codes[j] == FV_ST_OK) found = 1'b1;
      if (!found) fv_sch_ut_log::error($sformatf("tags (iv): %s did not complete OK", dl[i].str()));
    end
    done_phases++;
    runs = "";
    foreach (lats[i]) runs = {runs, (i == 0) ? "" : ", ", $sformatf("%0d", lats[i])};
    $display("[%0t] phase tags: real-time starts %s cycles after the doorbells (bound %0d), %s %0d",
             $time, runs, bound, "best-effort tags valid at most", env.sb.be_tags_max);
    $display("[%0t] phase tags (iv): %s after the release", $time, runs_from(r0));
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
    if (want("held")) phase_held();
    if (want("tags")) phase_tags();
    check_ordering();
  endtask
endclass
