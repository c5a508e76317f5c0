// fv_venc_enc_rt_start_p_test: real-time start latency with best-effort IDR, P and B frames
// (doc/testplan.rst, throughput and latency; doc/sched.rst, run end, group readiness, real-time
// start latency, belt offsets). Multi-camera: channels 0 to 3 are best-effort (CH_WRR_WEIGHT
// quantum 1, 2, 1, 2), each coding five 256x128 frames (two groups of 64 MBs) in the order
// I P B B P (display positions 0, 3, 1, 2, 4, POC twice the display position: the B frames refer
// to the IDR frame and the first P frame, the last P frame to the first) of the project's panning
// texture, a different motion per channel (+rt_p_mvx0= and +rt_p_mvy0= override channel 0's,
// pixels per displayed frame), one-row slices, all queued at once; channel 5 is
// real-time with 32x32 frames of testsrc (IDR, then P). Sensor-node: channel 0 best-effort with
// five 96x256 frames (four groups of 24 MBs), channel 1 real-time. Every read is answered 100 AXI
// cycles after its AR handshake, READY always high, no response gaps.
// Doorbells (CH_DESC_HEAD, one frame each, after the previous real-time frame has completed) at
// seeded points of the best-effort groups in coding order (one in every group at sensor-node,
// every second group at multi-camera): after MB k of a group with k in the group's last MBs;
// after its last MB plus a delay (just after the group's end; no point in the next group, and
// none in the middle of the group after); in its middle; and aimed (after the first fifth of the
// groups): at the first cycle the sequencer probe shows a best-effort P or B run waiting for its
// belt offset d16 (its group's last MB held, or the group wait) before the next group's first MB
// (else given up).
// Probes (tb_fv_venc_top): every MB command taken by src (the base class); in the command
// processor the table write of each start (a best-effort one is the commit), the sequencer's run
// starts, the issue of each group's last MB with its RUN_LAST flag (a continuing run's decision
// when RUN_LAST is 0), the CH_DESC_HEAD copies (the doorbell reaching the command processor),
// st_wait_rt and, per cycle, a best-effort group's last MB held with d16_ok of its channel 0, and
// a best-effort P or B run in the group wait of a later group with d16_ok 0. Checks, from
// doc/sched.rst:
//  - bound: T_START (src takes the frame's first MB) <= reference + 1,500 core cycles, the
//    reference being the dispatch of the last MB of the latest best-effort group in progress
//    when the doorbell reaches the command processor (in progress from its run's commit or the
//    continuing decision at the previous group's last MB to the dispatch of its own last MB), else
//    that doorbell; the measure of fv_venc_enc_rt_start_test (doorbell at the end of the APB
//    write, groups from their first MB's dispatch) is printed beside it;
//  - the frame starts before any further best-effort group: no group's first MB is dispatched
//    between that reference point and T_START;
//  - a best-effort group's last MB issued while a real-time frame waits (st_wait_rt), and one
//    held while a real-time frame waited, ends the run: it carries RUN_LAST (run end);
//  - no best-effort run waits in the group wait for its belt offset (group readiness);
//  - every stream, status area and reconstruction against the model and ffmpeg, and the belt
//    tops of every group-start event against the model's (the base).
// The plan must hold P inter MBs on every best-effort channel and a nonzero d16 (model). Figures:
// per real-time frame both measures; per best-effort run of a P or B frame the cycles its last
// MBs were held for d16, the holds, the group-wait cycles without d16 and the doorbells that
// reached the command processor in a hold; totals, and whether any doorbell landed in a hold.
class fv_venc_enc_rt_start_p_test #(
  int DATA_W     = 128,
  int ADDR_W     = 40,
  int ID_W       = 4,
  int MAX_RD_OUT = 32,
  int MAX_WR_OUT = 16
) extends fv_venc_enc_rt_start_test #(DATA_W, ADDR_W, ID_W, MAX_RD_OUT, MAX_WR_OUT);

  localparam int Frames = 5;  // per best-effort channel, in coding order I, P, B, B, P
  localparam int KindLast = 0;  // doorbell point kinds
  localparam int KindEnd = 1;
  localparam int KindMid = 2;
  localparam int KindAim = 3;
  // Real-time frames at most: the channel helper's memory plan places the sources of frame i at
  // OfsSrc + i * SrcSpan, below its reconstructions for i < 24
  localparam int MaxRtFrames = 24;

  bit mc;
  int pt_kind[$];
  int n_aim;
  int n_aim_missed;
  // Probe state: commit or continuing decision of each channel's next group, and the start of
  // every best-effort group's interval in progress (index as grp_first)
  longint be_pend[int];
  longint grp_start[$];
  longint db_core[$];  // the real-time CH_DESC_HEAD copy changes
  bit db_in_hold[$];
  bit db_in_gwait[$];
  // Runs of the sequencer
  int run_ch[$];
  bit run_be[$];
  int run_ft[$];
  bit run_res[$];
  int run_hold_cyc[$];
  int run_holds[$];
  int run_gwait_cyc[$];
  int run_db_hold[$];
  bit hold_on;
  bit hold_rt;
  bit gwait_on;
  bit hold_chk;  // a hold during which a real-time frame waited ended; its MB not yet issued
  int n_hold_rt;  // held MBs issued after a real-time frame waited during the hold
  int n_glast_rt;  // best-effort group-last MBs issued while a real-time frame waits
  longint base_worst;
  longint spec_ref[int];  // per real-time frame: the reference point of the bound

  function new(virtual tb_fv_venc_top_if vif,
               virtual fv_axi_if #(
                 .DATA_W(DATA_W),
                 .ADDR_W(ADDR_W),
                 .ID_W  (ID_W)
               ) axi_vif,
               virtual fv_apb_if apb_vif, fv_venc_top_cfg cfg, string test_name);
    super.new(vif, axi_vif, apb_vif, cfg, test_name);
    mc           = cfg.num_ch > 2;
    n_be         = mc ? 4 : 1;
    rt_ch        = mc ? 5 : 1;
    be_w         = mc ? 256 : 96;
    be_h         = mc ? 128 : 256;
    be_frames    = Frames;
    grp_mbs      = (be_w / 16) * 4;
    n_aim        = 0;
    n_aim_missed = 0;
    hold_on      = 1'b0;
    hold_rt      = 1'b0;
    gwait_on     = 1'b0;
    hold_chk     = 1'b0;
    n_hold_rt    = 0;
    n_glast_rt   = 0;
    base_worst   = -(64'sd1 << 40);
    check_belt   = 1'b1;
  endfunction

  // ---- Probes (tb_fv_venc_top) --------------------------------------------------------------
  virtual function void mb_dispatch(int ch, bit f_frm_first, bit f_grp_first, bit f_grp_last,
                                    longint cyc);
    super.mb_dispatch(ch, f_frm_first, f_grp_first, f_grp_last, cyc);
    if (ch == rt_ch || !f_grp_first) return;
    if (be_pend.exists(ch)) begin
      grp_start.push_back(be_pend[ch]);
      be_pend.delete(ch);
    end else begin
      env.fail($sformatf("best-effort group of channel %0d without a commit or decision seen", ch));
      grp_start.push_back(cyc);
    end
  endfunction

  // Table write of a start (be: a best-effort entry).
  function void seq_commit(int ch, bit be, longint cyc);
    if (be) be_pend[ch] = cyc;
  endfunction

  // Run start of the sequencer.
  function void seq_run(int ch, int ft, bit be, bit resume);
    run_ch.push_back(ch);
    run_be.push_back(be);
    run_ft.push_back(ft);
    run_res.push_back(resume);
    run_hold_cyc.push_back(0);
    run_holds.push_back(0);
    run_gwait_cyc.push_back(0);
    run_db_hold.push_back(0);
  endfunction

  // CH_DESC_HEAD copies that changed this cycle (bit per copy bit).
  // head: the copies now. A change of the real-time copy counts when it takes the value of the
  // next doorbell (the copy is reset with the core; the values before reset are random).
  function void head_change(bit [255:0] changed, bit [255:0] head, longint cyc);
    if (changed[rt_ch*16+:16] == 16'd0 || rt == null) return;
    if (int'(head[rt_ch*16+:16]) != (db_core.size() + 1) % rt.desc_n) return;
    db_core.push_back(cyc);
    db_in_hold.push_back(hold_on);
    db_in_gwait.push_back(gwait_on);
    if (hold_on && run_ch.size() > 0) run_db_hold[run_ch.size()-1]++;
  endfunction

  // Every core cycle: hold, a group's last MB held with d16_ok 0; gwait, a best-effort P or B run
  // in the group wait of a later group with d16_ok 0; wait_rt, st_wait_rt; glast, a group's last
  // MB issued, with its RUN_LAST flag.
  function void seq_cycle(bit hold, bit gwait, bit wait_rt, bit glast, bit run_last, longint cyc);
    int r = run_ch.size() - 1;
    if (r < 0) return;
    if (hold) begin
      if (!hold_on) begin
        hold_on = 1'b1;
        hold_rt = 1'b0;
        run_holds[r]++;
      end
      run_hold_cyc[r]++;
      if (wait_rt) hold_rt = 1'b1;
    end else if (hold_on) begin
      hold_on = 1'b0;
      if (hold_rt) hold_chk = 1'b1;
    end
    gwait_on = gwait;
    if (gwait) run_gwait_cyc[r]++;
    if (glast) begin
      if (hold_chk) begin
        hold_chk = 1'b0;
        n_hold_rt++;
        if (!run_last)
          env.fail($sformatf(
                   "cycle %0d: channel %0d: %s",
                   cyc,
                   run_ch[r],
                   "a group's last MB held while a real-time frame waited went on without RUN_LAST"
                   ));
      end
      // The run-end decision is taken at the issue: a waiting real-time frame ends the run
      if (run_be[r] && wait_rt) begin
        n_glast_rt++;
        if (!run_last)
          env.fail($sformatf(
                   "cycle %0d: channel %0d: %s",
                   cyc,
                   run_ch[r],
                   "a group's last MB issued while a real-time frame waited lacks RUN_LAST"
                   ));
      end
      if (!run_last && run_be[r]) be_pend[run_ch[r]] = cyc;
    end
  endfunction

  // ---- Plan -----------------------------------------------------------------------------------
  function void add_kind_point(int g, int kind);
    int k = grp_mbs - 1;
    int d = 0;
    case (kind)
      KindLast: k = $urandom_range(grp_mbs - 2, grp_mbs - 6);
      KindEnd:  d = $urandom_range(0, 120);
      KindMid:  k = $urandom_range(grp_mbs / 4, grp_mbs / 2);
      default:  k = 0;
    endcase
    if (kind == KindAim) n_aim++;
    add_point(g, k, d);
    pt_kind.push_back(kind);
  endfunction

  virtual function int plan();
    int quanta[4] = '{1, 2, 1, 2};
    int mvx[4] = '{3, -5, 2, -4};  // texture motion, pixels per displayed frame
    int mvy[4] = '{6, -10, 12, 5};
    int kinds[8] = '{KindLast, KindAim, KindEnd, KindMid, KindAim, KindLast, KindEnd, KindAim};
    int disp[Frames] = '{0, 3, 1, 2, 4};
    int ftype[Frames] = '{
      fv_env_pkg::FV_DSC_TYPE_I,
      fv_env_pkg::FV_DSC_TYPE_P,
      fv_env_pkg::FV_DSC_TYPE_B,
      fv_env_pkg::FV_DSC_TYPE_B,
      fv_env_pkg::FV_DSC_TYPE_P
    };
    int n_grp = n_be * Frames * (be_h / 64);
    int last_kind = -1;
    // A point every stride groups: at most MaxRtFrames real-time frames at multi-camera
    int stride = mc ? 2 : 1;
    int n_pt = 0;
    if (!mc) begin
      mvx[0] = 2;
      mvy[0] = 8;
    end
    void'($value$plusargs("rt_p_mvx0=%d", mvx[0]));
    void'($value$plusargs("rt_p_mvy0=%d", mvy[0]));
    env.mem_cfg.set_ideal();
    env.mem_cfg.rd_lat_min = ReadLatency;
    env.mem_cfg.rd_lat_max = ReadLatency;
    for (int g = 0; g < n_grp - 1; g += stride) begin
      int kind = kinds[n_pt%8];
      // The first fifth of the groups are mostly IDR frames' groups, which have no d16 wait
      if (kind == KindAim && g < n_grp / Frames) kind = KindMid;
      // A frame rung after a group's end may wait for the next group: no point there, and the
      // point after it late in its group (the frame is still in flight early in it)
      if (last_kind == KindEnd) begin
        if (stride == 1) begin
          last_kind = -2;
          continue;
        end
        if (kind == KindMid) kind = KindLast;
      end
      if (last_kind == -2 && kind == KindMid) kind = KindLast;
      add_kind_point(g, kind);
      last_kind = kind;
      n_pt++;
    end
    if (pt_grp.size() > MaxRtFrames) begin
      env.fail($sformatf(
               "%0d doorbell points, more than %0d real-time frames", pt_grp.size(), MaxRtFrames));
      return -1;
    end
    for (int c = 0; c < n_be; c++) begin
      chan_t b = add_chan(c, 1'b0);
      fv_env_pkg::fv_env_texture t = new(unsigned'(61 + c), fv_env_pkg::FV_TEX_PAN, mvx[c], mvy[c]);
      b.desc_n      = 8;
      b.quantum     = mc ? quanta[c] : 1;
      b.vary_idr_id = 1'b1;
      b.model_setup();
      for (int i = 0; i < Frames; i++) begin
        fv_env_pkg::fv_env_frame f = t.frame(disp[i], be_w, be_h);
        fv_env_pkg::fv_env_layout lay = new(
          1'b1, be_w, be_h, be_w, be_w, 0, 0, be_w, be_h, b.src_base(i)
        );
        if (b.add_frame(
            f, lay, ftype[i], i == 0, fv_env_pkg::FV_DSC_SLICE_ROW, 1'b0, 0, 0, 0, 0, 2 * disp[i]
          ) != 0)
          return -1;
      end
    end
    rt               = add_chan(rt_ch, 1'b1);
    rt.desc_n        = 32;
    rt.hold_doorbell = 1'b1;
    rt.model_setup();
    if (add_ipp(
        rt,
        "testsrc",
        pt_grp.size(),
        1'b1,
        32,
        32,
        32,
        32,
        0,
        0,
        32,
        32,
        fv_env_pkg::FV_DSC_SLICE_ROW
      ) != 0)
      return -1;
    return 0;
  endfunction

  virtual function void check_plan();
    int d16 = 0;
    foreach (chans[k]) begin
      chan_t c = chans[k];
      if (c.ch == rt_ch) continue;
      if (c.n_p_inter == 0)
        env.fail($sformatf("plan: channel %0d: the P frame holds no inter MB", c.ch));
      d16 += c.n_d16_nonzero;
    end
    $display("%s: plan: %0d groups of P and B lists with a belt offset (d16) other than 0", name,
             d16);
    if (d16 == 0) env.fail("plan: no group of the best-effort frames has a nonzero d16");
  endfunction

  // ---- Doorbells ------------------------------------------------------------------------------
  task automatic ring_rt(int p);
    rt.ring_next();
    db_cycle.push_back(rt.ring_cycle[$]);
    db_point.push_back(p);
  endtask

  virtual task automatic background();
    int p = 0;
    while (!done && rt.n_sub < rt.descs.size()) begin
      if (p < pt_grp.size()) begin
        int g = pt_grp[p];
        int k = pt_mb[p];
        while (!done && cur_grp < g) @(posedge env.vif.core_clk);
        if (pt_kind[p] == KindAim) begin
          while (!done && !(hold_on || gwait_on) && cur_grp == g) @(posedge env.vif.core_clk);
          if (done || !(hold_on || gwait_on) || rt.n_done < rt.n_sub) begin
            n_aim_missed++;
            env.note($sformatf(
                     "aimed point %0d (from group %0d): no belt-offset wait %s",
                     p,
                     g,
                     "of a best-effort run reached with the real-time channel idle"
                     ));
            p++;
            continue;
          end
          ring_rt(p);
          p++;
          continue;
        end
        if (cur_grp == g)
          while (!done && cur_grp == g && cur_n < k + 1) @(posedge env.vif.core_clk);
        if (cur_grp > g || done) begin
          n_skipped++;
          env.note($sformatf("point %0d (group %0d, MB %0d) passed before it was reached", p, g, k
                   ));
          p++;
          continue;
        end
        repeat (pt_delay[p]) @(posedge env.vif.core_clk);
        if (rt.n_done < rt.n_sub) begin
          n_skipped++;
          env.note($sformatf("point %0d: real-time frame %0d still in flight", p, rt.n_done));
          p++;
          continue;
        end
        ring_rt(p);
        p++;
      end else begin
        // Frames left after the points: one at a time once the previous one has completed
        while (!done && rt.n_done < rt.n_sub) @(posedge env.vif.core_clk);
        if (done) break;
        ring_rt(-1);
      end
    end
  endtask

  // ---- Checks ---------------------------------------------------------------------------------
  // Reference point of doc/sched.rst (real-time start latency) for real-time frame j.
  virtual function longint bound_ref(int j, output string where_s);
    string  base_s;
    longint base_r = super.bound_ref(j, base_s);
    longint d;
    longint r;
    int     g = -1;
    if (j < first_disp[rt_ch].size() && first_disp[rt_ch][j] - base_r > base_worst)
      base_worst = first_disp[rt_ch][j] - base_r;
    if (j >= db_core.size()) begin
      env.fail($sformatf("real-time doorbell %0d not seen at the command processor", j));
      where_s = base_s;
      return base_r;
    end
    d = db_core[j];
    foreach (grp_first[i])
    if (i < grp_start.size() && grp_start[i] <= d && (grp_last[i] < 0 || grp_last[i] >= d)) g = i;
    r = (g >= 0) ? grp_last[g] : d;
    spec_ref[j] = r;
    where_s = $sformatf(
      "at the command processor %0d%s, %s; reference %0d (rt_start measure: %s, reference %0d)",
      d,
      db_in_hold[j] ? " (during a d16 hold)" : (db_in_gwait[j] ? " (during a d16 group wait)" : ""),
      (g >= 0) ? $sformatf(
        "group %0d of channel %0d in progress from %0d, dispatched %0d to %0d",
        g,
        grp_ch[g],
        grp_start[g],
        grp_first[g],
        grp_last[g]
      ) : "no best-effort group in progress",
      r,
      base_s,
      base_r
    );
    return r;
  endfunction

  virtual function void check_end();
    int n_hold = 0;
    int n_hold_cyc = 0;
    int n_gwait_cyc = 0;
    int n_db_hold = 0;
    int n_db_gwait = 0;
    int n_pb_runs = 0;
    super.check_end();
    // Rule of doc/sched.rst (real-time start latency): the frame starts before any further
    // best-effort group, that is no group's first MB is dispatched between the reference point
    // and T_START.
    foreach (spec_ref[j]) begin
      int n_further = 0;
      foreach (grp_first[i])
      if (grp_first[i] > spec_ref[j] && grp_first[i] < first_disp[rt_ch][j]) n_further++;
      if (n_further != 0)
        env.fail($sformatf(
                 "real-time frame %0d started after %0d further best-effort groups", j, n_further));
    end
    if (db_core.size() != db_cycle.size())
      env.fail($sformatf(
               "%0d real-time doorbells written, %0d seen at the command processor",
               db_cycle.size(),
               db_core.size()
               ));
    foreach (chans[k]) begin
      $display("%s: channel %0d: %0d belt tops of group-start events compared with the model",
               name, chans[k].ch, chans[k].n_bt_checked);
      if (chans[k].n_bt_checked == 0)
        env.fail($sformatf("channel %0d: no belt top compared", chans[k].ch));
    end
    $display("%s: rt_start measure (doorbell at the APB write, groups from their first MB): %s",
             name, $sformatf("worst %0d core cycles after its reference point (bound %0d)",
                             base_worst, Bound));
    foreach (run_ch[r]) begin
      string t = (run_ft[r] == 1) ? "P" : "B";
      if (!run_be[r] || run_ft[r] == 0) continue;
      n_pb_runs++;
      n_hold += run_holds[r];
      n_hold_cyc += run_hold_cyc[r];
      n_gwait_cyc += run_gwait_cyc[r];
      n_db_hold += run_db_hold[r];
      $display("%s: run %0d: channel %0d, %s frame%s: last MB held for d16 %0d cycles in %0d %s",
               name, r, run_ch[r], t, run_res[r] ? " (resumed)" : "", run_hold_cyc[r], run_holds[r],
               $sformatf("holds, %0d doorbells in a hold; group wait without d16 %0d cycles",
                         run_db_hold[r], run_gwait_cyc[r]));
    end
    foreach (db_in_gwait[j]) if (db_in_gwait[j]) n_db_gwait++;
    $display(
      "%s: measured d16 holds: %0d holds, %0d cycles over %0d best-effort P and B runs; %s", name,
      n_hold, n_hold_cyc, n_pb_runs,
      $sformatf(
        "%0d doorbells reached the command processor in a hold, %0d in a d16 group wait; %s",
        n_db_hold, n_db_gwait,
        $sformatf("%0d held MBs issued after a real-time frame waited in the hold, %0d %s; %s",
                  n_hold_rt, n_glast_rt, "group-last MBs issued while one waited",
                  $sformatf("%0d of %0d aimed points rung", n_aim - n_aim_missed, n_aim))));
    if (n_db_hold == 0)
      $display(
        "%s: no doorbell reached the command processor while a group's last MB was %s",
        name,
        "held for the belt offset"
      );
    if (n_gwait_cyc != 0)
      env.fail($sformatf(
               "best-effort runs waited %0d cycles in the group wait for d16 %s",
               n_gwait_cyc,
               "(doc/sched.rst, group readiness)"
               ));
  endfunction

endclass
