// fv_venc_enc_rt_start_test: real-time start latency with four loaded best-effort channels
// (doc/testplan.rst, throughput and latency; doc/sched.rst, frame start). Channels 0 to 3 are
// best-effort (quantum 1) and code IDR frames of ffmpeg's testsrc2, smptebars, mandelbrot and
// rgbtestsrc in one-row slices, every frame one group (four MB rows), all queued at once;
// channel 5 is real-time with 32x32 frames of testsrc (an IDR frame, then P frames), each handed
// over by its own doorbell (CH_DESC_HEAD) at a chosen point of a best-effort group, after the
// previous real-time frame has completed. TIMER_PRESCALE.DIV 0; every read is answered 100 AXI
// cycles after its AR handshake (the memory model's latency runs from the AR handshake to the
// first cycle that may carry the burst's first R beat), READY always high, no response gaps.
// Observed (probe of the harness, tb_fv_venc_top): every MB command taken by src (the dispatch of
// doc/architecture.rst, scheduling and context), with its channel and flags. Definitions:
//  - the doorbell is the core cycle at which the CH_DESC_HEAD write completes on APB;
//  - T_START of a frame is the dispatch of its first MB (FRM_FIRST); the status area's T_START
//    tick must equal it up to one constant offset for every frame of every channel;
//  - a best-effort group is in progress from the dispatch of its first MB (GRP_FIRST) to the
//    dispatch of its last MB (GRP_LAST), both included; its end is the dispatch of its last MB;
//  - bound: T_START <= (end of the best-effort group in progress at the doorbell, or the
//    doorbell when none is) + 1,500 core cycles.
// Points (make test): the doorbell of real-time frame j is rung when MB k_j (in coding order,
// from 0) of best-effort group j has been dispatched, d_j core cycles later: the middle of a
// group, up to 700 cycles before and around a best-effort run's choice (the last MBs of the
// group and its end) and just after a group's end. With +rt_perf (make perf): frames of 512x64
// (the largest the channel helper's memory plan holds, one group of 128 MBs), +rt_be_frames=N
// per best-effort channel, and one doorbell per group at seeded random points spread over the
// whole group, half of them in its last 1,500 cycles or just after its end. With +rt_quantum=2
// (make test): quantum 2 and 256x128 frames (two groups), so that a best-effort run continues
// past its frame's first group unless a real-time frame waits; a doorbell in the last MBs of
// every group but the last (except a group that follows a doorbell rung after the previous
// group's end), which preempts the frame at its first group. Every stream,
// status area and reconstruction is checked as in the other encoding tests (model, ffmpeg).
// Figures: per real-time frame the doorbell, the group in progress, T_START, doorbell to
// T_START and T_START minus the bound's reference point; the worst against 1,500.
class fv_venc_enc_rt_start_test #(
  int DATA_W     = 128,
  int ADDR_W     = 40,
  int ID_W       = 4,
  int MAX_RD_OUT = 32,
  int MAX_WR_OUT = 16
) extends fv_venc_enc_test #(DATA_W, ADDR_W, ID_W, MAX_RD_OUT, MAX_WR_OUT);

  localparam int Bound = 1500;  // core cycles (the requirements' real-time start target)
  localparam int ReadLatency = 100;  // AXI cycles

  int n_be;  // best-effort channels 0 .. n_be - 1
  int rt_ch;  // the real-time channel
  bit perf;
  int quantum;  // CH_WRR_WEIGHT.QUANTUM of the best-effort channels
  int be_w;
  int be_h;
  int be_frames;
  int grp_mbs;  // MBs of one best-effort group (one frame)
  chan_t rt;
  // Doorbell points: best-effort group ordinal, MB index in the group, delay after it
  int pt_grp[$];
  int pt_mb[$];
  int pt_delay[$];
  int n_skipped;
  // Observed dispatches
  int cur_grp;  // ordinal of the latest best-effort group whose first MB went out
  int cur_n;  // MBs of it dispatched
  int grp_ch[$];
  longint grp_first[$];
  longint grp_last[$];  // -1 while in progress
  longint first_disp[int][$];  // per channel: dispatch of each frame's first MB
  // Per real-time frame
  longint db_cycle[$];
  int db_point[$];  // point index, -1 for a frame rung after the plan

  function new(virtual tb_fv_venc_top_if vif,
               virtual fv_axi_if #(
                 .DATA_W(DATA_W),
                 .ADDR_W(ADDR_W),
                 .ID_W  (ID_W)
               ) axi_vif,
               virtual fv_apb_if apb_vif, fv_venc_top_cfg cfg, string test_name);
    super.new(vif, axi_vif, apb_vif, cfg, test_name);
    n_be  = 4;
    rt_ch = 5;
    perf  = $test$plusargs("rt_perf");
    if (!$value$plusargs("rt_be_frames=%d", be_frames)) be_frames = perf ? 3 : 2;
    if (!$value$plusargs("rt_quantum=%d", quantum)) quantum = 1;
    be_w          = perf ? 512 : 256;
    be_h          = (quantum > 1) ? 128 : 64;
    grp_mbs       = (be_w / 16) * 4;
    n_skipped     = 0;
    cur_grp       = -1;
    cur_n         = 0;
    // 100-cycle reads take the pipeline well past the 240-cycle target per MB
    cycles_per_mb = 6000;
  endfunction

  // MB command taken by src (harness probe).
  virtual function void mb_dispatch(int ch, bit f_frm_first, bit f_grp_first, bit f_grp_last,
                                    longint cyc);
    if (f_frm_first) first_disp[ch].push_back(cyc);
    if (ch == rt_ch) return;
    if (f_grp_first) begin
      cur_grp++;
      cur_n = 0;
      grp_ch.push_back(ch);
      grp_first.push_back(cyc);
      grp_last.push_back(-1);
    end
    if (cur_grp < 0 || grp_ch[cur_grp] != ch) begin
      env.fail($sformatf("best-effort MB of channel %0d dispatched outside its group", ch));
      return;
    end
    cur_n++;
    if (f_grp_last) begin
      grp_last[cur_grp] = cyc;
      if (cur_n != grp_mbs)
        env.fail($sformatf("best-effort group %0d: %0d MBs, %0d planned", cur_grp, cur_n, grp_mbs));
    end
  endfunction

  function void add_point(int g, int k, int d);
    pt_grp.push_back(g);
    pt_mb.push_back(k);
    pt_delay.push_back(d);
  endfunction

  virtual function int plan();
    string srcs  [4] = '{"testsrc2", "smptebars", "mandelbrot", "rgbtestsrc"};
    int    n_grp;
    if (env.cfg.num_ch < rt_ch + 1) begin
      env.fail("the real-time start test is planned for the multi-camera configuration");
      return -1;
    end
    if (be_frames < 2 || be_frames > 6 || quantum < 1 || quantum > 2 || (perf && quantum > 1)) begin
      env.fail($sformatf(
               "+rt_be_frames=%0d outside 2 to 6, or +rt_quantum=%0d outside 1 to 2 %s",
               be_frames,
               quantum,
               "(1 with +rt_perf)"
               ));
      return -1;
    end
    env.mem_cfg.set_ideal();
    env.mem_cfg.rd_lat_min = ReadLatency;
    env.mem_cfg.rd_lat_max = ReadLatency;
    n_grp                  = n_be * be_frames * (be_h / 64);
    if (quantum > 1) begin
      // Two groups per frame: the first group of a frame ends its run only when a real-time
      // frame waits, so doorbells in its last MBs test a run that would continue. A doorbell
      // rung after a group's last MB (63 + d) reaches the command processor once a continuing
      // run's next group is in progress, so that frame waits for the next group and no point is
      // planned in that group.
      int ks[8] = '{57, 61, 59, 63, 62, 54, 60, 32};
      for (int g = 0; g < n_grp - 1; g++) begin
        if (g > 0 && ks[(g-1)%8] == 63) continue;
        add_point(g, ks[g%8], (ks[g%8] == 63) ? 20 * (g % 3) : 0);
      end
    end else if (!perf) begin
      // The last MBs of a group are dispatched about 200 to 250 cycles apart: MB 54 is about
      // 2,000 cycles before the group's end, MB 57 to 62 in its last 1,500 cycles, where the
      // next run is chosen; 63 + d is the end of the group and just after it.
      add_point(0, 32, 0);
      add_point(1, 54, 0);
      add_point(2, 57, 0);
      add_point(3, 59, 0);
      add_point(4, 61, 0);
      add_point(5, 62, 100);
      add_point(6, 63, 0);
      add_point(7, 63, 30);
    end else begin
      for (int g = 0; g < n_grp; g++) begin
        int k;
        int d = 0;
        if (g % 2 == 0) k = $urandom_range(grp_mbs - 1);
        else begin
          k = $urandom_range(grp_mbs - 1, grp_mbs - 8);
          if (k == grp_mbs - 1) d = $urandom_range(200);
        end
        add_point(g, k, d);
      end
    end
    for (int c = 0; c < n_be; c++) begin
      chan_t b = add_chan(c, 1'b0);
      b.desc_n      = 8;
      b.quantum     = quantum;
      b.vary_idr_id = 1'b1;
      b.model_setup();
      for (int i = 0; i < be_frames; i++) begin
        fv_env_pkg::fv_env_frame  f = lavfi_frame(srcs[c], be_w, be_h, be_frames, i);
        fv_env_pkg::fv_env_layout lay;
        if (f == null) return -1;
        lay = new(1'b1, be_w, be_h, be_w, be_w, 0, 0, be_w, be_h, b.src_base(i));
        if (b.add_frame(f, lay, fv_env_pkg::FV_DSC_TYPE_I, 1'b1, fv_env_pkg::FV_DSC_SLICE_ROW) != 0)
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

  // Doorbells at the points; a point reached while the previous real-time frame is still in
  // flight, or already passed, is skipped and its frame goes to the next point.
  virtual task automatic background();
    int p = 0;
    while (!done && rt.n_sub < rt.descs.size()) begin
      if (p < pt_grp.size()) begin
        int g = pt_grp[p];
        int k = pt_mb[p];
        while (!done && cur_grp < g) @(posedge env.vif.core_clk);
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
        rt.ring_next();
        db_cycle.push_back(rt.ring_cycle[$]);
        db_point.push_back(p);
        p++;
      end else begin
        // Frames left after the points: one at a time once the previous one has completed
        while (!done && rt.n_done < rt.n_sub) @(posedge env.vif.core_clk);
        if (done) break;
        rt.ring_next();
        db_cycle.push_back(rt.ring_cycle[$]);
        db_point.push_back(-1);
      end
    end
  endtask

  // Group in progress at cycle t: index, or -1.
  function int grp_at(longint t);
    foreach (grp_first[i]) if (grp_first[i] <= t && (grp_last[i] < 0 || grp_last[i] >= t)) return i;
    return -1;
  endfunction

  // Reference point of the bound for real-time frame j: the end of the best-effort group in
  // progress at its doorbell, or the doorbell when none is; where_s describes it.
  virtual function longint bound_ref(int j, output string where_s);
    longint d = db_cycle[j];
    int     g = grp_at(d);
    if (g < 0) begin
      where_s = "no best-effort group in progress";
      return d;
    end
    where_s = $sformatf(
      "group %0d (channel %0d, cycles %0d to %0d, doorbell %0d before its end)",
      g,
      grp_ch[g],
      grp_first[g],
      grp_last[g],
      grp_last[g] - d
    );
    return grp_last[g];
  endfunction

  virtual function void check_end();
    longint worst = -(64'sd1 << 40);
    longint worst_db = 0;
    int     n_checked = 0;
    longint off;
    bit     off_set = 1'b0;
    // Status-area T_START against the observed dispatch of every frame's first MB
    foreach (chans[k]) begin
      chan_t c = chans[k];
      if (!first_disp.exists(c.ch) || first_disp[c.ch].size() != c.n_done) begin
        env.fail($sformatf(
                 "channel %0d: %0d first-MB dispatches seen for %0d frames",
                 c.ch,
                 first_disp.exists(
                   c.ch
                 ) ? first_disp[c.ch].size() : 0,
                 c.n_done
                 ));
        continue;
      end
      for (int i = 0; i < c.n_done; i++) begin
        longint o = first_disp[c.ch][i] - longint'(c.t_start[i]);
        if (!off_set) begin
          off     = o;
          off_set = 1'b1;
        end else if (o != off)
          env.fail($sformatf(
                   "channel %0d frame %0d: status T_START %0d, first MB dispatched at cycle %0d %s",
                   c.ch,
                   i,
                   c.t_start[i],
                   first_disp[c.ch][i],
                   "(offset differs)"
                   ));
      end
    end
    foreach (grp_last[i]) begin
      if (grp_last[i] < 0) env.fail($sformatf("best-effort group %0d never ended", i));
      $display("%s: best-effort group %0d: channel %0d, dispatched from %0d to %0d%s", name, i,
               grp_ch[i], grp_first[i], grp_last[i], (i == 0) ? "" : $sformatf
               (", %0d cycles after the previous group's end", grp_first[i] - grp_last[i-1]));
    end
    if (db_cycle.size() != rt.descs.size())
      env.fail($sformatf("%0d real-time doorbells for %0d frames", db_cycle.size(), rt.descs.size()
               ));
    for (int j = 0; j < db_cycle.size() && j < first_disp[rt_ch].size(); j++) begin
      longint d = db_cycle[j];
      longint s = first_disp[rt_ch][j];
      string  where_s;
      longint r = bound_ref(j, where_s);
      $display("%s: real-time frame %0d (point %0d): doorbell at %0d, %s; T_START at %0d: %s",
               name, j, db_point[j], d, where_s, s,
               $sformatf("%0d after the doorbell, %0d after the reference point (bound %0d)",
                         s - d, s - r, Bound));
      n_checked++;
      if (s - r > worst) begin
        worst    = s - r;
        worst_db = s - d;
      end
      if (s < d) env.fail($sformatf("real-time frame %0d dispatched before its doorbell", j));
      if (s - r > longint'(Bound))
        env.fail($sformatf(
                 "real-time frame %0d: T_START %0d cycles after the reference point, bound %0d",
                 j,
                 s - r,
                 Bound
                 ));
    end
    if (n_checked > 0)
      $display(
        "%s: measured real-time start: worst %0d core cycles after the reference point %s",
        name,
        worst,
        $sformatf(
          "(bound %0d; that frame %0d after its doorbell) over %0d frames, %0d %s",
          Bound,
          worst_db,
          n_checked,
          n_skipped,
          "points skipped"
        )
      );
    if (n_checked == 0) env.fail("no real-time frame measured");
    if (!perf && n_skipped != 0) env.fail($sformatf("%0d doorbell points not reached", n_skipped));
  endfunction

endclass
