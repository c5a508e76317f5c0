// fv_mem_ut_test: unit test of the memory port (fv_mem_port) against doc/interfaces.rst
// (memory-port client interface; abort, status and frame done; channel configuration),
// doc/mem.rst and doc/registers.rst (CH_QOS, CH_REG_RATE, CH_REG_DEPTH). Phases, each ending
// with the port idle, every AXI burst matched to a request and the error reports reconciled:
// - random: every client, random bursts (1 to 32 beats, at and near 4 KB boundaries), channels
//   and tags, random gaps and r_ready, the memory model's random latency, cross-ID reordering,
//   read interleaving and READY backpressure; one read client holds r_ready low for 3,000
//   cycles while the others must keep completing reads.
// - limits: long memory latency and short bursts: the AXI outstanding counts must reach
//   MAX_RD_OUT and MAX_WR_OUT, and the other write clients exactly their shared slots.
// - reserve: the other write clients saturate the shared write slots; RECW, then STGW and BSW
//   writes must each be accepted within 150 cycles while the others wait.
// - error: SLVERR and DECERR pages (whole bursts, and reads with errors from a beat inside the
//   burst) in two frames' windows and in one channel's untagged window, with the report stream
//   rarely ready, so that errors of several clients and both frames arrive while a report is
//   pending: reports name client, channel, tag, direction, error code and address of an error
//   burst; each error frame has exactly one report and the merged count covers the rest
//   (doc/mem.rst, error routing); the scheduler model aborts on the report, and exactly the
//   two error frames end aborted; their later requests complete with DROP and never reach
//   AXI; the other frames' traffic continues and is checked. Then, with the frame still aborted and its channel's
//   token bucket in debt (a read of another frame of the channel held at the gate), one
//   isolated read per read client: each completes locally without waiting for the bucket and
//   offers its first beat 2 core edges after the AR transfer (doc/mem.rst, latency).
// - errall: SLVERR and DECERR pages in every window, no frame aborted, one port's requests
//   meeting them per round (tags released between rounds): every read client and every write
//   client must see error responses and have them reported with its client number.
// - regul: two channels (one in sensor-node) with token-bucket rates, loaded by several
//   clients: bytes requested on AXI over 10,000 core cycles within 5% of RATE / 256 per cycle.
// - rate: a memory without backpressure or gaps and every client saturating with 32-beat
//   bursts: R and W beats per AXI cycle over 5,000 AXI cycles against doc/mem.rst's one beat
//   per AXI cycle (at the 500 / 400 MHz clocks only: at other clocks the phase fails).
// - drain: sch_drain (soft reset) raised while a write burst is in its data phase: no AR, AW
//   or strobed W beat on AXI after a settle time, the burst ends with WSTRB-zero beats, every
//   request accepted during the drain completes with DROP, the port goes idle; then both
//   resets and traffic again.
// - reset: both resets asserted together in the middle of random traffic, then traffic again.
// AxQOS of every request is checked against its channel's CH_QOS (random per phase); with the
// core clock at least 5/4 of the AXI clock every R beat must be accepted at once. A core cycle
// watchdog ends a hung test. Plusargs: +test_name=<name>, +phases=<p>,<p>... (default all),
// +err_page_pct=<n> (share of the error frame's requests on error pages, default 40),
// +core_period_ps, +axi_period_ps (harness), +fv_break=<checker> with +fv_break_at=<n>
// (default 300): one checker deliberately broken (BreakCheckers); the run passes only when
// that checker caught the fault, and for rdata and wdata exactly the one corrupted beat or
// write. Last line: TEST PASSED <name> or TEST FAILED <name>.
class fv_mem_ut_test;

  localparam longint unsigned WatchdogCycles = 1500000;
  localparam int unsigned DrainCycles = 20000;
  localparam longint unsigned RegWindow = 10000;  // regulator measurement, core cycles
  localparam longint unsigned RegWarmup = 3000;
  // Checkers that +fv_break can break, and the fault: rdata, wdata: one expected read byte or
  // write byte wrong; axi_match: FILL reads looked up under CFETCH's AXI ID; err_resp: each
  // beat's own AXI code expected after a read burst's first error beat; drop: the frame's
  // abort kept from mem;
  // err_report: expected report addresses one beat off; rd_out, wr_out, wr_rsv: the limit or
  // shared-slot count taken one lower; axi_burst: 2 KB blocks; qos: AxQOS expected one higher;
  // rbuf: return buffers taken one beat smaller; rate: a memory with W backpressure and R gaps;
  // regul: the budget taken 10% higher; hang: one client holds r_ready low for good until the
  // drain's no-progress check fires; idle: mem_idle read inverted; drop_lat: the local
  // completion latency expected one edge longer.
  localparam string BreakCheckers[17] = '{
    "rdata",
    "wdata",
    "axi_match",
    "err_resp",
    "drop",
    "err_report",
    "rd_out",
    "wr_out",
    "wr_rsv",
    "axi_burst",
    "qos",
    "rbuf",
    "rate",
    "regul",
    "hang",
    "idle",
    "drop_lat"
  };

  fv_mem_ut_env env;
  fv_mem_ut_ctx ctx;
  string        name;
  string        phases                                                                         [$];
  int unsigned  merged_at_start;
  int unsigned  last_merged;  // merged-event count's increase in the last reconciled phase
  int unsigned  err_page_pct;
  int unsigned  n_err_phases;
  int unsigned  n_rd_err_mid_total;
  int unsigned  n_merged_total;  // error events merged, over the error phases
  int unsigned  n_multi_cli_frames;  // error phases with a frame erring on two or more clients

  function new(fv_mem_ut_env env, string name);
    this.env  = env;
    this.ctx  = env.ctx;
    this.name = name;
  endfunction

  task automatic wait_core(int unsigned n);
    repeat (n) @(posedge env.sch_vif.clk);
  endtask

  task automatic watchdog();
    while (ctx.core_cycle < WatchdogCycles) wait_core(1000);
    $display("TEST FAILED %s: watchdog expired after %0d core cycles", name, WatchdogCycles);
    $finish;
  endtask

  function void fatal(string msg);
    ctx.fail(msg);
    $display("TEST FAILED %s: %0d errors", name, ctx.errors);
    $finish;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Phase frame
  function void default_mem_cfg();
    fv_axi_pkg::fv_axi_mem_cfg c = ctx.mem_cfg;
    c.rd_lat_min      = 1;
    c.rd_lat_max      = 24;
    c.wr_lat_min      = 1;
    c.wr_lat_max      = 24;
    c.awready_pct     = 70;
    c.wready_pct      = 70;
    c.arready_pct     = 70;
    c.rvalid_gap_pct  = 20;
    c.bvalid_gap_pct  = 20;
    c.reorder         = 1'b1;
    c.interleave      = 1'b1;
    c.rd_err_permille = 0;
    c.wr_err_permille = 0;
    c.err_windows.delete();
  endfunction

  // Channel of each tag (distinct channels where the configuration has enough) and a random
  // CH_QOS per channel; set only while the port is idle.
  function void setup_channels();
    int unsigned perm[$];
    for (int c = 0; c < CFG_NUM_CH; c++) perm.push_back(c);
    perm.shuffle();
    for (int t = 0; t < FV_TAG_N; t++) ctx.frame_ch[t] = perm[t%CFG_NUM_CH];
    for (int c = 0; c < CFG_NUM_CH; c++) begin
      ctx.qos[c]  = 4'($urandom);
      ctx.rate[c] = '0;
    end
  endfunction

  task automatic begin_phase(string phase);
    $display("%t %s: phase %s (core cycle %0d)", $time, name, phase, ctx.core_cycle);
    ctx.set_default_knobs();
    default_mem_cfg();
    setup_channels();
    env.sb.clear_stats();
    env.obs.clear_max();
    release_tags();
    merged_at_start = int'(env.sch_vif.err_merged);
    wait_core(4);  // registers reach mem before the first request
  endtask

  // A new tag lifetime: sch_tag_vld low for every tag for a few cycles, as when the frames of
  // the previous lifetime have retired (the port is idle), so mem releases the tags' error
  // states (doc/mem.rst, error routing).
  task automatic release_tags();
    foreach (ctx.tag_vld[t]) ctx.tag_vld[t] = 1'b0;
    wait_core(4);
    foreach (ctx.tag_vld[t]) ctx.tag_vld[t] = 1'b1;
    wait_core(2);
  endtask

  // Wait until every client is done and the AXI side is idle, then check the idle state. A
  // port that completes no request for DrainCycles core cycles while requests are pending is
  // hung (the whole test has the watchdog besides).
  task automatic drain(string phase);
    int unsigned n = 0;
    int unsigned done_last = env.sb.n_rd + env.sb.n_wr;
    while (env.clients_busy() || !env.agent.slave.idle() || env.obs.rd_out != 0 ||
           env.obs.wr_out != 0) begin
      wait_core(1);
      if (env.sb.n_rd + env.sb.n_wr != done_last) begin
        done_last = env.sb.n_rd + env.sb.n_wr;
        n         = 0;
      end
      if (++n > DrainCycles) begin
        string msg = $sformatf(
          "%s: no request completed in %0d core cycles (%0d reads, %0d writes on AXI)",
          phase,
          DrainCycles,
          env.obs.rd_out,
          env.obs.wr_out
        );
        if (!ctx.is_brk("hang")) fatal({"[hang] ", msg});
        // The deliberate hang was detected: release the client and drain normally.
        ctx.flag("hang", msg);
        ctx.stall_to = ctx.core_cycle;
        n            = 0;
      end
    end
    // Reports still pending leave (the stream always ready now), the scheduler model's aborts
    // that follow them are applied, and the idle flag settles.
    ctx.err_ready_pct = 100;
    wait_core(40);
    n = 0;
    while (n++ < 1000 && env.sch.abort_pending()) wait_core(1);
    wait_core(4);
  endtask

  task automatic end_phase(string phase);
    int unsigned merged;
    drain(phase);
    merged      = int'(env.sch_vif.err_merged);
    last_merged = merged - merged_at_start;
    env.sb.check_idle(env.sch, last_merged, phase);
    if (!env.mem_idle()) ctx.flag("idle", {phase, ": mem_idle low with the port idle"});
    if (env.ref_img.locks_held() != 0) ctx.fail({phase, ": page locks left"});
    $display(
      "%s", $sformatf(
              {"%t %s: phase %s done: %0d reads (%0d DROP, %0d error), %0d writes (%0d DROP, %0d ",
               "error), %0d beats checked; AXI max %0d reads / %0d writes outstanding"}, $time,
                name, phase, env.sb.n_rd, env.sb.n_rd_drop, env.sb.n_rd_err, env.sb.n_wr,
                env.sb.n_wr_drop, env.sb.n_wr_err, env.sb.n_rd_beats_checked, env.obs.max_rd,
                env.obs.max_wr));
    if (env.sb.n_rd_drop + env.sb.n_wr_drop != 0 && phase != "error" && phase != "drain")
      ctx.fail({phase, ": DROP completions without an error phase"});
  endtask

  // ---------------------------------------------------------------------------------------------
  task automatic phase_random(string phase, int unsigned rd_n, int unsigned wr_n, bit stall);
    int unsigned done_at    [UtNumRd];
    int unsigned others;
    int unsigned n_4k_start;
    begin_phase(phase);
    n_4k_start = env.gen.n_at_4k_end;
    foreach (ctx.rd_quota[p]) ctx.rd_quota[p] = rd_n;
    foreach (ctx.wr_quota[p]) ctx.wr_quota[p] = wr_n;
    if (stall) begin
      ctx.stall_rd_port = UtNumRd - 1;  // stgr
      ctx.stall_from    = ctx.core_cycle + 1500;
      ctx.stall_to      = ctx.stall_from + 3000;
      wait_core(2000);
      foreach (done_at[p]) done_at[p] = env.sb.n_done_port_rd[p];
      wait_core(2400);
      others = 0;
      for (int p = 0; p < UtNumRd - 1; p++) others += env.sb.n_done_port_rd[p] - done_at[p];
      if (env.sb.n_done_port_rd[UtNumRd-1] != done_at[UtNumRd-1])
        ctx.fail("stall: the stalled client completed a read with r_ready low");
      if (env.rd_drv[UtNumRd-1].acc_q.size() == 0)
        ctx.fail("stall: the stalled client had no read outstanding (case not exercised)");
      if (others < 20)
        ctx.fail($sformatf(
                 {
                   "stall: other read clients completed %0d reads in 2,400 cycles while one ",
                   "client held r_ready low"
                 },
                 others
                 ));
      $display("%t %s: stall: %0d reads of other clients completed while stgr held r_ready low",
               $time, name, others);
      // Deliberate hang: stgr never takes its data again (the drain's check must notice)
      if (ctx.is_brk("hang")) ctx.stall_to = 64'hFFFF_FFFF_FFFF;
    end
    end_phase(phase);
    if (env.gen.n_at_4k_end == n_4k_start)
      ctx.fail({phase, ": no burst ended at a 4 KB boundary (case not exercised)"});
    if (env.sb.n_rd_dut_written == 0) ctx.fail({phase, ": no read of data written through mem"});
    if (env.agent.slave.n_rd_reordered == 0 || env.agent.slave.n_ar_stalled == 0 ||
        env.agent.slave.n_w_stalled == 0)
      ctx.fail({phase, ": memory model did not reorder or apply backpressure"});
  endtask

  task automatic phase_limits();
    fv_axi_pkg::fv_axi_mem_cfg c = ctx.mem_cfg;
    begin_phase("limits");
    c.rd_lat_min     = 150;
    c.rd_lat_max     = 200;
    c.wr_lat_min     = 150;
    c.wr_lat_max     = 200;
    c.arready_pct    = 100;
    c.awready_pct    = 100;
    c.wready_pct     = 100;
    c.rvalid_gap_pct = 0;
    c.bvalid_gap_pct = 0;
    ctx.ar_gap_pct   = 0;
    ctx.aw_gap_pct   = 0;
    ctx.w_gap_pct    = 0;
    ctx.r_ready_pct  = 100;
    ctx.len_min      = 1;
    ctx.len_max      = 2;
    foreach (ctx.rd_quota[p]) ctx.rd_quota[p] = 80;
    foreach (ctx.wr_quota[p]) ctx.wr_quota[p] = 50;
    end_phase("limits");
    if (env.obs.max_rd != CFG_MAX_RD_OUT)
      ctx.fail($sformatf(
               "limits: at most %0d reads outstanding on AXI under load, limit %0d",
               env.obs.max_rd,
               CFG_MAX_RD_OUT
               ));
    if (env.obs.max_wr != CFG_MAX_WR_OUT)
      ctx.fail($sformatf(
               "limits: at most %0d writes outstanding on AXI under load, limit %0d",
               env.obs.max_wr,
               CFG_MAX_WR_OUT
               ));
    if (env.obs.max_wr_other != UtWrShared)
      ctx.fail($sformatf(
               "limits: other write clients reached %0d outstanding, shared slots %0d",
               env.obs.max_wr_other,
               UtWrShared
               ));
  endtask

  // One round of the reserved-credit case: n_rec RECW writes and n_bs writes on port bs_port.
  task automatic reserve_round(int unsigned round, int unsigned bs_port, int unsigned n_bs);
    int unsigned  rec_port = 2;
    int unsigned  n = 0;
    fv_mem_ut_req got          [$];
    env.wr_drv[rec_port].accepted_log.delete();
    env.wr_drv[bs_port].accepted_log.delete();
    env.wr_drv[rec_port].log_accepts = 1'b1;
    env.wr_drv[bs_port].log_accepts  = 1'b1;
    ctx.wr_quota[rec_port]           = FV_WR_RSV_REC;
    ctx.wr_quota[bs_port]            = n_bs;
    while (env.wr_drv[rec_port].accepted_log.size() < FV_WR_RSV_REC ||
           env.wr_drv[bs_port].accepted_log.size() < n_bs) begin
      wait_core(1);
      if (++n > 400) begin
        ctx.fail($sformatf(
                 {
                   "reserve round %0d: RECW %0d of %0d and %s %0d of %0d writes accepted in ",
                   "400 cycles while the other clients saturate"
                 },
                 round,
                 env.wr_drv[rec_port].accepted_log.size(),
                 FV_WR_RSV_REC,
                 UtCliName[UtWrCli[bs_port]],
                 env.wr_drv[bs_port].accepted_log.size(),
                 n_bs
                 ));
        break;
      end
    end
    got = {env.wr_drv[rec_port].accepted_log, env.wr_drv[bs_port].accepted_log};
    foreach (got[i]) begin
      if (got[i].t_accept - got[i].t_present > 150)
        ctx.fail($sformatf(
                 "reserve round %0d: %s accepted after %0d cycles",
                 round,
                 got[i].to_string(),
                 got[i].t_accept - got[i].t_present
                 ));
      if (!got[i].others_blocked)
        ctx.fail($sformatf(
                 {
                   "reserve round %0d: %s accepted while no other write client waited (case ",
                   "not exercised)"
                 },
                 round,
                 got[i].to_string()
                 ));
    end
    env.wr_drv[rec_port].log_accepts = 1'b0;
    env.wr_drv[bs_port].log_accepts  = 1'b0;
    // Their responses come after the long write latency.
    n                                = 0;
    while (env.wr_drv[rec_port].busy() || env.wr_drv[bs_port].busy()) begin
      wait_core(1);
      if (++n > 5000) fatal($sformatf("reserve round %0d: reserved writes never completed", round));
    end
  endtask

  task automatic phase_reserve();
    fv_axi_pkg::fv_axi_mem_cfg c = ctx.mem_cfg;
    int unsigned               n = 0;
    begin_phase("reserve");
    c.wr_lat_min        = 400;
    c.wr_lat_max        = 450;
    c.awready_pct       = 100;
    c.wready_pct        = 100;
    c.bvalid_gap_pct    = 0;
    ctx.aw_gap_pct      = 0;
    ctx.w_gap_pct       = 0;
    ctx.len_min         = 1;
    ctx.len_max         = 4;
    // Ports desc (0), colw (1), dbsv (3) write without a break until gen_stop_cycle.
    ctx.wr_unlimited[0] = 1'b1;
    ctx.wr_unlimited[1] = 1'b1;
    ctx.wr_unlimited[3] = 1'b1;
    ctx.gen_stop_cycle  = ctx.core_cycle + 200000;
    while (env.obs.wr_other < UtWrShared) begin
      wait_core(1);
      if (++n > 4000) begin
        ctx.fail($sformatf(
                 "reserve: other write clients reached only %0d of %0d shared slots",
                 env.obs.wr_other,
                 UtWrShared
                 ));
        break;
      end
    end
    wait_core(100);
    reserve_round(1, 5, FV_WR_RSV_BS);  // RECW and BSW
    reserve_round(2, 4, FV_WR_RSV_BS);  // RECW and STGW
    ctx.gen_stop_cycle = ctx.core_cycle;
    end_phase("reserve");
    if (env.obs.max_wr != CFG_MAX_WR_OUT)
      ctx.fail($sformatf(
               "reserve: at most %0d writes outstanding, expected all %0d slots used",
               env.obs.max_wr,
               CFG_MAX_WR_OUT
               ));
  endtask

  task automatic phase_error();
    int              t = $urandom_range(FV_TAG_N - 1);
    int              t2 = (t + 2) % FV_TAG_N;  // second frame with errors; t + 1 stays clean
    int              x = $urandom_range(CFG_NUM_CH - 1);
    longint unsigned lo;
    begin_phase("error");
    env.sch.clear_counts();
    ctx.err_tag         = t;
    ctx.err_tag2        = t2;
    ctx.err_untagged_ch = x;
    ctx.err_page_pct    = err_page_pct;
    // Untagged descriptor traffic (no frame to abort) keeps meeting error pages all phase.
    ctx.untagged_pct    = 50;
    ctx.untagged_ch     = '{x};
    ctx.auto_abort      = 1'b1;
    // Reports wait, and the aborts follow them late: errors of several clients and both frames
    // arrive while a report is pending and after it, before the frame is aborted.
    ctx.err_ready_pct   = 3;
    ctx.abort_delay_max = 400;
    foreach (ctx.rd_quota[p]) ctx.rd_quota[p] = 100;
    foreach (ctx.wr_quota[p]) ctx.wr_quota[p] = 60;
    // Error pages ErrPage0 + 0..2 SLVERR and + 3..4 DECERR for whole bursts (reads and
    // writes); + 5..6 SLVERR and + 7 DECERR from a beat inside read bursts (writes OKAY).
    env.slave.beat_err_windows.delete();
    for (int k = 0; k < 3; k++) begin
      int unsigned w = (k == 0) ? t : (k == 1) ? t2 : FV_TAG_N + x;
      lo = ctx.page_addr(w, ctx.ErrPage0);
      ctx.mem_cfg.add_err_window(lo, lo + 3 * 4096 - 1, fv_axi_pkg::FV_AXI_RESP_SLVERR);
      ctx.mem_cfg.add_err_window(lo + 3 * 4096, lo + 5 * 4096 - 1, fv_axi_pkg::FV_AXI_RESP_DECERR);
      env.slave.add_beat_err_window(lo + 5 * 4096, lo + 7 * 4096 - 1,
                                    fv_axi_pkg::FV_AXI_RESP_SLVERR);
      env.slave.add_beat_err_window(lo + 7 * 4096, lo + 8 * 4096 - 1,
                                    fv_axi_pkg::FV_AXI_RESP_DECERR);
    end
    $display("%s",
             $sformatf(
               {"%t %s: error pages in the windows of tags %0d and %0d (channels %0d, %0d) and ",
                "channel %0d's untagged window"}, $time, name, t, t2, ctx.frame_ch[t],
                 ctx.frame_ch[t2], x));
    end_phase("error");
    // The bench's model of the rule: exactly the frames with error bursts are aborted, each by
    // one report (check_idle), whatever the number of their errors and clients.
    foreach (ctx.abort[u])
      if (ctx.abort[u] != env.sb.tag_err_seen[u])
        ctx.flag("err_report", $sformatf(
                 "error: tag %0d %s, its frame had %s tagged error bursts",
                 u,
                 ctx.abort[u] ? "aborted" : "not aborted",
                 env.sb.tag_err_seen[u] ? "" : "no"
                 ));
    if (!env.sb.tag_err_seen[t] || !env.sb.tag_err_seen[t2])
      ctx.fail("error: a frame with error pages met no error (case not exercised)");
    n_merged_total += last_merged;
    if ($countones(env.sb.tag_err_cli[t]) >= 2 || $countones(env.sb.tag_err_cli[t2]) >= 2)
      n_multi_cli_frames++;
    if (env.sb.n_rd_drop == 0 || env.sb.n_wr_drop == 0)
      ctx.flag("drop", $sformatf(
               "error: %0d reads and %0d writes completed with DROP, expected some of each",
               env.sb.n_rd_drop,
               env.sb.n_wr_drop
               ));
    if (env.sb.n_rd_err == 0 || env.sb.n_wr_err == 0)
      ctx.fail("error: no read or no write error response seen");
    if (env.sch.n_untagged == 0) ctx.fail("error: no report of an untagged request");
    if (env.sb.n_other_after_abort < 50)
      ctx.fail($sformatf(
               "error: only %0d requests of other frames completed after the abort",
               env.sb.n_other_after_abort
               ));
    $display(
      "%s",
      $sformatf(
        {"%t %s: error: abort at cycle %0d; %0d tagged and %0d untagged reports; %0d requests ",
         "of other frames after it; %0d reads with the first error inside the burst"}, $time, name,
          ctx.abort_cycle[t], env.sch.n_tagged, env.sch.n_untagged, env.sb.n_other_after_abort,
          env.sb.n_rd_err_mid));
    $display(
      "%t %s: error: %0d error events merged; clients with errors 0x%0h (tag %0d), 0x%0h (tag %0d)",
      $time, name, last_merged, env.sb.tag_err_cli[t], t, env.sb.tag_err_cli[t2], t2);
    drop_latency_probe(t);
    n_err_phases++;
    n_rd_err_mid_total += env.sb.n_rd_err_mid;
    env.slave.beat_err_windows.delete();
    env.sch.retire_all();
    ctx.auto_abort = 1'b0;
    ctx.err_tag    = -1;
    ctx.err_tag2   = -1;
    default_mem_cfg();
    wait_core(4);
  endtask

  // One read of the given tag on read port p; false when it is not done within limit cycles.
  task automatic probe_read(int unsigned p, int unsigned tag, int unsigned limit, output bit ok);
    int unsigned n = 0;
    ctx.rd_tags[p]  = '{tag};
    ctx.rd_quota[p] = 1;
    ok              = 1'b1;
    while (ctx.rd_quota[p] != 0 || env.rd_drv[p].busy()) begin
      wait_core(1);
      if (++n > limit) begin
        ok = 1'b0;
        break;
      end
    end
  endtask

  // With tag t aborted and the port idle, its channel is regulated with a near-zero rate and a
  // zero depth, and tag u (not aborted) is moved to the same channel. A maximum read of tag u
  // on desc puts the bucket in debt; the next read of tag u must then wait at the gate (no AR
  // for GateWait cycles). Meanwhile one read of tag t on each other read port, in turn, so that
  // no earlier burst of the client is pending: each completes locally without waiting for the
  // bucket (doc/mem.rst, regulators: local completions are neither gated nor charged) and
  // offers its first beat 2 core edges after its AR transfer (doc/mem.rst, latency). As the
  // table counts them, the transfer edge is the first (the request skid is written at it) and
  // the output register the second, so r_valid is first sampled high DropLatency = 2 edges after
  // the transfer edge. Then the regulator is switched off, the waiting read goes out, and desc
  // reads tag t too.
  task automatic drop_latency_probe(int t);
    localparam longint unsigned DropLatency = 2;
    localparam int unsigned GateWait = 300;
    int unsigned     ch = ctx.frame_ch[t];
    int unsigned     u = (t + 1) % FV_TAG_N;
    int unsigned     n_ar0;
    int unsigned     n;
    bit              ok;
    // Deliberate break: one edge more expected
    longint unsigned exp_lat = DropLatency + longint'(ctx.is_brk("drop_lat"));
    ctx.untagged_pct     = 0;
    ctx.r_ready_pct      = 100;
    ctx.len_min          = UtMaxBeats;
    ctx.len_max          = UtMaxBeats;
    env.sb.n_drop_lat    = 0;
    env.sb.drop_lat_min  = 0;
    env.sb.drop_lat_max  = 0;
    ctx.frame_ch[u]      = ch;
    ctx.rate[ch]         = 16'd1;
    ctx.depth[ch]        = 24'd0;
    ctx.depth_wr_req[ch] = 1'b1;
    wait_core(4);
    probe_read(0, u, 2000, ok);
    if (!ok) ctx.fail($sformatf("drop latency: read of tag %0d on desc not done", u));
    ctx.rd_tags[0]  = '{u};
    ctx.rd_quota[0] = 1;
    n_ar0           = env.obs.n_ar;
    wait_core(GateWait);
    if (env.obs.n_ar != n_ar0 || !env.rd_drv[0].busy())
      ctx.fail($sformatf("drop latency: a read of channel %0d in debt was not held at its gate", ch
               ));
    for (int unsigned p = 1; p < UtNumRd; p++) begin
      probe_read(p, t, 200, ok);
      if (!ok)
        ctx.flag("drop", $sformatf(
                 "drop latency: %s read of aborted tag %0d not done in 200 cycles",
                 UtCliName[UtRdCli[p]],
                 t
                 ));
    end
    if (env.obs.n_ar != n_ar0) ctx.flag("drop", "drop latency: a probe read reached AXI");
    ctx.rate[ch] = '0;
    n            = 0;
    foreach (env.rd_drv[p]) begin
      while (env.rd_drv[p].busy()) begin
        wait_core(1);
        if (++n > 4000) break;
      end
    end
    if (n > 4000) ctx.fail("drop latency: reads still pending with the regulator off");
    probe_read(0, t, 200, ok);
    if (!ok) ctx.flag("drop", $sformatf("drop latency: desc read of aborted tag %0d not done", t));
    wait_core(4);
    $display("%s",
             $sformatf(
               {"%t %s: error: local completion, AR transfer to first r_valid: %0d to %0d edges ",
                "over %0d reads (doc/mem.rst: %0d), %0d of them with the channel's bucket in debt"
                 }, $time, name, env.sb.drop_lat_min, env.sb.drop_lat_max, env.sb.n_drop_lat,
                 DropLatency, UtNumRd - 1));
    if (env.sb.n_drop_lat != UtNumRd)
      ctx.flag("drop", $sformatf(
               "drop latency: %0d of %0d probe reads completed locally", env.sb.n_drop_lat, UtNumRd
               ));
    else if (env.sb.drop_lat_min != exp_lat || env.sb.drop_lat_max != exp_lat)
      ctx.flag("drop_lat", $sformatf(
               "drop latency: %0d to %0d edges, expected %0d",
               env.sb.drop_lat_min,
               env.sb.drop_lat_max,
               exp_lat
               ));
  endtask

  // Error pages in every window (whole-burst SLVERR and DECERR, per-beat read errors) and no
  // abort, one port at a time: each round gives one client's requests in one direction error
  // pages, runs every client, reconciles the reports and releases the tags, so that each error
  // frame's one report names that client: every client's error responses are routed to it and
  // reported with its client number.
  task automatic phase_errall();
    longint unsigned lo;
    int unsigned     n_rd_err = 0;
    int unsigned     n_wr_err = 0;
    int unsigned     n_rep = 0;
    env.sch.clear_counts();
    for (int round = 0; round < UtNumRd + UtNumWr; round++) begin
      begin_phase("errall");
      ctx.err_all       = 1'b1;
      ctx.err_port_wr   = (round >= UtNumRd);
      ctx.err_port      = ctx.err_port_wr ? round - UtNumRd : round;
      ctx.err_page_pct  = 50;
      ctx.err_ready_pct = 100;
      foreach (ctx.rd_quota[p]) ctx.rd_quota[p] = 12;
      foreach (ctx.wr_quota[p]) ctx.wr_quota[p] = 8;
      if (ctx.err_port_wr) ctx.wr_quota[ctx.err_port] = 40;
      else ctx.rd_quota[ctx.err_port] = 40;
      env.slave.beat_err_windows.delete();
      for (int w = 0; w < ctx.NumWin; w++) begin
        lo = ctx.page_addr(w, ctx.ErrPage0);
        ctx.mem_cfg.add_err_window(lo, lo + 3 * 4096 - 1, fv_axi_pkg::FV_AXI_RESP_SLVERR);
        ctx.mem_cfg.add_err_window(lo + 3 * 4096, lo + 5 * 4096 - 1,
                                   fv_axi_pkg::FV_AXI_RESP_DECERR);
        env.slave.add_beat_err_window(lo + 5 * 4096, lo + 7 * 4096 - 1,
                                      fv_axi_pkg::FV_AXI_RESP_SLVERR);
        env.slave.add_beat_err_window(lo + 7 * 4096, lo + 8 * 4096 - 1,
                                      fv_axi_pkg::FV_AXI_RESP_DECERR);
      end
      end_phase("errall");
      n_rd_err += env.sb.n_rd_err;
      n_wr_err += env.sb.n_wr_err;
      env.slave.beat_err_windows.delete();
      ctx.err_all  = 1'b0;
      ctx.err_port = -1;
      default_mem_cfg();
    end
    n_rep = env.sch.n_tagged + env.sch.n_untagged;
    foreach (UtRdCli[p])
      if (env.sch.n_rep_rd[UtRdCli[p]] == 0)
        ctx.fail($sformatf("errall: no read error reported for client %s", UtCliName[UtRdCli[p]]));
    foreach (UtWrCli[p])
      if (env.sch.n_rep_wr[UtWrCli[p]] == 0)
        ctx.fail($sformatf("errall: no write error reported for client %s", UtCliName[UtWrCli[p]]));
    $display("%t %s: errall: %0d reads and %0d writes with errors, %0d reports", $time, name,
             n_rd_err, n_wr_err, n_rep);
    wait_core(4);
  endtask

  // Soft-reset drain (doc/mem.rst; doc/registers.rst, soft reset): random traffic of every
  // client with long bursts and slow client W data, so that write bursts are in their data
  // phase; sch_drain rises while one is. From DrainSettle cycles after the rise no AR or AW
  // and no W beat with a WSTRB bit set may appear on AXI; the bursts in their data phase end
  // with WSTRB-zero beats (the scoreboard checks the beats before them and applies only
  // those); every request accepted while sch_drain is set completes with DROP; the issued
  // reads complete with their data; the port goes idle. Then both resets, as the soft reset
  // applies them, sch_drain falls, and traffic runs again.
  task automatic phase_drain();
    fv_axi_pkg::fv_axi_mem_cfg c = ctx.mem_cfg;
    // AR, AW and W already past the core's W register drain at one transfer per AXI cycle:
    // crossing FIFO, synchronizers and AXI register, 24 AXI cycles with margin.
    int unsigned DrainSettle = (24 * ut_period_ps(
      1'b1
    ) + ut_period_ps(
      1'b0
    ) - 1) / ut_period_ps(
      1'b0
    ) + 8;
    int unsigned n_ar0;
    int unsigned n_aw0;
    int unsigned n_strb0;
    int unsigned n_zero0;
    int unsigned n = 0;
    bit in_data;
    begin_phase("drain");
    c.arready_pct = 100;
    c.awready_pct = 100;
    c.wready_pct  = 100;
    ctx.len_min   = 8;
    ctx.len_max   = UtMaxBeats;
    ctx.w_gap_pct = 60;
    foreach (ctx.rd_quota[p]) ctx.rd_quota[p] = 1000;
    foreach (ctx.wr_quota[p]) ctx.wr_quota[p] = 1000;
    wait_core($urandom_range(3000, 1500));
    // Wait for a write burst in its data phase: some beats of it taken, not all.
    do begin
      wait_core(1);
      in_data = 1'b0;
      foreach (env.wr_drv[p])
      if (env.wr_drv[p].w_q.size() != 0 && env.wr_drv[p].w_q[0].w_sent > 0 &&
            env.wr_drv[p].w_q[0].w_sent + 2 < env.wr_drv[p].w_q[0].beats())
        in_data = 1'b1;
    end while (!in_data &&
    ++n
    < 5000);
    if (!in_data) ctx.fail("drain: no write burst in its data phase (case not exercised)");
    ctx.drain       = 1'b1;
    ctx.drain_cycle = ctx.core_cycle + 1;
    $display("%t %s: drain: sch_drain set at core cycle %0d, %0d reads and %0d writes on AXI",
             $time, name, ctx.drain_cycle, env.obs.rd_out, env.obs.wr_out);
    wait_core(DrainSettle);
    n_ar0   = env.obs.n_ar;
    n_aw0   = env.obs.n_aw;
    n_strb0 = env.obs.n_w_strb;
    n_zero0 = env.obs.n_w_zero;
    wait_core(1500);  // the clients keep presenting requests
    foreach (ctx.rd_quota[p]) ctx.rd_quota[p] = 0;
    foreach (ctx.wr_quota[p]) ctx.wr_quota[p] = 0;
    end_phase("drain");
    if (env.obs.n_ar != n_ar0 || env.obs.n_aw != n_aw0)
      ctx.flag("drain", $sformatf(
               "drain: %0d AR and %0d AW on AXI later than %0d cycles after sch_drain rose",
               env.obs.n_ar - n_ar0,
               env.obs.n_aw - n_aw0,
               DrainSettle
               ));
    if (env.obs.n_w_strb != n_strb0)
      ctx.flag("drain", $sformatf(
               "drain: %0d W beats with WSTRB set later than %0d cycles after sch_drain rose",
               env.obs.n_w_strb - n_strb0,
               DrainSettle
               ));
    if (env.obs.n_w_zero == 0 || env.sb.n_wr_drained == 0)
      ctx.fail($sformatf(
               {
                 "drain: %0d WSTRB-zero beats on AXI, %0d writes ended with them (case not ",
                 "exercised)"
               },
               env.obs.n_w_zero,
               env.sb.n_wr_drained
               ));
    if (env.sb.n_rd_drop == 0 || env.sb.n_wr_drop == 0)
      ctx.fail($sformatf(
               "drain: %0d reads and %0d writes completed locally, expected some of each",
               env.sb.n_rd_drop,
               env.sb.n_wr_drop
               ));
    $display("%s",
             $sformatf(
               {"%t %s: drain: %0d writes ended with WSTRB-zero beats (%0d such beats, %0d after ",
                "the settle time), %0d reads and %0d writes completed locally"}, $time, name,
                 env.sb.n_wr_drained, env.obs.n_w_zero, env.obs.n_w_zero - n_zero0,
                 env.sb.n_rd_drop, env.sb.n_wr_drop));
    // The soft reset's reset of both domains, then sch_drain falls.
    env.rst_vif.core_rst_n = 1'b0;
    env.rst_vif.axi_rst_n  = 1'b0;
    wait_core(30);
    env.ref_img.reset_locks();
    @(posedge env.rst_vif.core_clk);
    #0.3ns env.rst_vif.core_rst_n = 1'b1;
    @(posedge env.rst_vif.axi_clk);
    #0.3ns env.rst_vif.axi_rst_n = 1'b1;
    wait_core(20);
    ctx.drain = 1'b0;
    wait_core(2);
    ctx.drain_cycle = 0;
    begin_phase("after drain");
    foreach (ctx.rd_quota[p]) ctx.rd_quota[p] = 40;
    foreach (ctx.wr_quota[p]) ctx.wr_quota[p] = 30;
    end_phase("after drain");
    if (env.sb.n_rd < 40 * UtNumRd || env.sb.n_wr < 30 * UtNumWr)
      ctx.fail("after drain: not every request completed");
  endtask

  // Bytes of channel ch requested on AXI in core cycles [from, to)
  function longint unsigned log_bytes_in(int unsigned ch, longint unsigned from,
                                         longint unsigned to);
    longint unsigned n = 0;
    foreach (ctx.log_cycle[i]) begin
      if (ctx.log_ch[i] == ch && ctx.log_cycle[i] >= from && ctx.log_cycle[i] < to)
        n += longint'(ctx.log_bytes_n[i]);
    end
    return n;
  endfunction

  // First core cycle at or after from with a request of channel ch on AXI
  function longint unsigned log_first(int unsigned ch, longint unsigned from);
    foreach (ctx.log_cycle[i]) begin
      if (ctx.log_ch[i] == ch && ctx.log_cycle[i] >= from) return ctx.log_cycle[i];
    end
    return 0;
  endfunction

  // Regulators (doc/registers.rst, deadlines, timer and regulators; doc/mem.rst, regulators):
  // channel A (and B in multi-camera) regulated, channel C unregulated. A's clients stay idle
  // for RegIdle cycles after the bucket refill, so an uncapped bucket would hold DEPTH +
  // RegIdle * RATE / 256 bytes; when they start, the first RegBurstWin cycles may carry the
  // bucket's capacity, min(DEPTH, max(two beats, 7 RATE / 4 - the largest burst)), plus the
  // rate (the gain equals the rate at these rates) plus one burst of debt (a regulated channel
  // issues in one direction per cycle), and no less than that minus two bursts (the other
  // channels are quiet from RegQuiet cycles before A starts until RegBurstWin cycles after).
  // Channel B's DEPTH is below its smallest burst. After RegWarmup cycles the rate alone holds:
  // RegWindow cycles within 5% of RATE / 256 bytes per cycle (the requirements' figure).
  task automatic phase_regul();
    localparam longint unsigned RegIdle = 3000;
    localparam longint unsigned RegBurstWin = 1000;
    localparam longint unsigned RegQuiet = 500;
    localparam longint unsigned Depth = 2048;
    localparam longint unsigned SmallDepth = 64;
    localparam longint unsigned MaxBurst = UtMaxBeats * UtBeatB;
    int unsigned     reg_ch  [$];
    int unsigned     reg_rate[$];
    int unsigned     ch_a;
    int unsigned     ch_b;
    int unsigned     ch_c;
    longint unsigned t0;
    longint unsigned t1;
    longint unsigned n;
    longint          lo;
    longint          hi;
    longint          cap;
    begin_phase("regul");
    ch_a            = ctx.frame_ch[0];
    ctx.frame_ch[1] = ch_a;
    if (CFG_NUM_CH > 2) begin
      ch_b = ctx.frame_ch[2];
      ch_c = ctx.frame_ch[3];
    end else begin
      ch_b            = (ch_a + 1) % CFG_NUM_CH;
      ch_c            = ch_b;
      ctx.frame_ch[2] = ch_b;
      ctx.frame_ch[3] = ch_b;
    end
    reg_ch.push_back(ch_a);
    reg_rate.push_back((UtBeatB == 16) ? 512 : 384);  // 2.0 / 1.5 bytes per core cycle
    if (CFG_NUM_CH > 2) begin
      reg_ch.push_back(ch_b);
      reg_rate.push_back(896);  // 3.5 bytes per core cycle
    end
    // Channel B's bucket (multi-camera) is smaller than every burst of the phase: a request
    // larger than the bucket still goes out and its debt is paid back before the next.
    foreach (reg_ch[i]) begin
      ctx.rate[reg_ch[i]]         = 16'(reg_rate[i]);
      ctx.depth[reg_ch[i]]        = (i == 0) ? 24'(Depth) : 24'(SmallDepth);
      ctx.depth_wr_req[reg_ch[i]] = 1'b1;
    end
    // Ports: src, fill, cfetch, colw, recw carry channel A (tags 0, 1); dbsv, stgr, stgw, bsw
    // channel B (tag 2); desc and colr channel C (tag 3 and untagged).
    foreach (ctx.rd_tags[p]) ctx.rd_tags[p].delete();
    foreach (ctx.wr_tags[p]) ctx.wr_tags[p].delete();
    ctx.rd_tags[0]  = '{3};
    ctx.rd_tags[1]  = '{0, 1};
    ctx.rd_tags[2]  = '{0, 1};
    ctx.rd_tags[3]  = '{0, 1};
    ctx.rd_tags[4]  = '{3};
    ctx.rd_tags[5]  = '{2};
    ctx.rd_tags[6]  = '{2};
    ctx.wr_tags[0]  = '{3};
    ctx.wr_tags[1]  = '{0, 1};
    ctx.wr_tags[2]  = '{0, 1};
    ctx.wr_tags[3]  = '{2};
    ctx.wr_tags[4]  = '{2};
    ctx.wr_tags[5]  = '{2};
    ctx.untagged_ch = '{ch_c};
    ctx.len_min     = 8;
    ctx.len_max     = UtMaxBeats;
    ctx.ar_gap_pct  = 5;
    ctx.aw_gap_pct  = 5;
    ctx.w_gap_pct   = 5;
    ctx.r_ready_pct = 95;
    ctx.log_cycle.delete();
    ctx.log_ch.delete();
    ctx.log_bytes_n.delete();
    ctx.log_bytes      = 1'b1;
    // Everyone but channel A's ports from now on
    t0                 = ctx.core_cycle;
    ctx.gen_stop_cycle = t0 + RegIdle + RegWarmup + RegWindow + 1000;
    foreach (ctx.rd_unlimited[p]) ctx.rd_unlimited[p] = !(p inside {1, 2, 3});
    foreach (ctx.wr_unlimited[p]) ctx.wr_unlimited[p] = !(p inside {1, 2});
    wait_core(32'(RegIdle - RegQuiet));
    // The other channels go quiet so that channel A's first RegBurstWin cycles are limited by
    // its bucket alone (with four read slots in sensor-node, unregulated traffic alone can hold
    // a channel below its bucket, which is no regulator property).
    foreach (ctx.rd_unlimited[p]) ctx.rd_unlimited[p] = 1'b0;
    foreach (ctx.wr_unlimited[p]) ctx.wr_unlimited[p] = 1'b0;
    wait_core(32'(RegQuiet));
    foreach (ctx.rd_unlimited[p]) ctx.rd_unlimited[p] = (p inside {1, 2, 3});
    foreach (ctx.wr_unlimited[p]) ctx.wr_unlimited[p] = (p inside {1, 2});
    n = 0;
    while (log_first(
      ch_a, t0 + RegIdle
    ) == 0) begin
      wait_core(1);
      if (++n > 500) begin
        ctx.fail("regul: channel A made no request after its idle period");
        break;
      end
    end
    t1 = log_first(ch_a, t0 + RegIdle);
    while (ctx.core_cycle < t1 + RegBurstWin) wait_core(1);
    foreach (ctx.rd_unlimited[p]) ctx.rd_unlimited[p] = 1'b1;
    foreach (ctx.wr_unlimited[p]) ctx.wr_unlimited[p] = 1'b1;
    end_phase("regul");
    ctx.log_bytes = 1'b0;
    if (log_bytes_in(ch_a, t0, t0 + RegIdle) != 0)
      ctx.fail("regul: channel A requested bytes while its clients were idle");
    // Capped bucket at the restart
    cap = longint'(reg_rate[0]) * 7 / 4 - longint'(MaxBurst);
    if (cap < 2 * longint'(UtBeatB)) cap = 2 * longint'(UtBeatB);
    if (cap > longint'(Depth)) cap = longint'(Depth);
    n = log_bytes_in(ch_a, t1, t1 + RegBurstWin);
    lo = cap + longint'(reg_rate[0]) * RegBurstWin / 256 - 2 * longint'(MaxBurst);
    hi = cap + longint'(reg_rate[0]) * (RegBurstWin + 50) / 256 + longint'(MaxBurst);
    $display(
      "%s",
      $sformatf(
        {"%t %s: regul: channel %0d after %0d idle cycles: %0d bytes in the first %0d cycles ",
         "(DEPTH %0d, capacity %0d, bounds %0d to %0d)"}, $time, name, ch_a, RegIdle, n,
          RegBurstWin, Depth, cap, lo, hi));
    if (longint'(n) < lo || longint'(n) > hi)
      ctx.flag("regul", $sformatf(
               {
                 "regul: channel %0d requested %0d bytes in the %0d cycles after an idle ",
                 "period, expected %0d to %0d (bucket capped at %0d)"
               },
               ch_a,
               n,
               RegBurstWin,
               lo,
               hi,
               cap
               ));
    // Rate over the requirements' window
    foreach (reg_ch[i]) begin
      longint budget = longint'(reg_rate[i]) * RegWindow / 256;
      longint diff;
      if (ctx.is_brk("regul")) budget = budget * 11 / 10;  // deliberately wrong budget
      n    = log_bytes_in(reg_ch[i], t1 + RegWarmup, t1 + RegWarmup + RegWindow);
      diff = longint'(n) - budget;
      $display(
        "%t %s: regul: channel %0d RATE %0d: %0d bytes in %0d core cycles, budget %0d (%0.2f%%)",
        $time, name, reg_ch[i], reg_rate[i], n, RegWindow, budget,
        100.0 * real'(diff) / real'(budget));
      if (diff < 0) diff = -diff;
      if (diff * 20 > budget)
        ctx.flag("regul", $sformatf(
                 {
                   "regul: channel %0d requested %0d bytes in %0d cycles, budget %0d: more ",
                   "than 5%% off"
                 },
                 reg_ch[i],
                 n,
                 RegWindow,
                 budget
                 ));
    end
    n = log_bytes_in(ch_c, t1 + RegWarmup, t1 + RegWarmup + RegWindow);
    $display("%t %s: regul: unregulated channel %0d: %0d bytes in %0d core cycles", $time, name,
             ch_c, n, RegWindow);
    if (n <= longint'(reg_rate[0]) * RegWindow / 256)
      ctx.fail("regul: the unregulated channel was held to the regulated channel's rate");
    foreach (reg_ch[i]) ctx.rate[reg_ch[i]] = '0;
    wait_core(4);
  endtask

  // Throughput (doc/mem.rst, latency: R and W one beat per AXI cycle): a memory that never
  // holds a READY low and offers every response as soon as its latency has passed (40 to 60
  // AXI cycles for reads, within what the return buffers and read slots cover), bursts of
  // different IDs reordered but each burst's beats sent together (interleaving delays the end
  // of every burst, and with sensor-node's four read slots that alone idles R), every client
  // requesting 32-beat bursts without gaps and taking read data at once. After RateWarmup core
  // cycles the R and W beats are counted over RateWindow AXI cycles. The figure holds with the
  // core clock at least 5/4 of the AXI clock (the write path idles one core cycle per burst).
  task automatic phase_rate();
    localparam int unsigned RateWarmup = 2000;
    localparam int unsigned RateWindow = 5000;
    fv_axi_pkg::fv_axi_mem_cfg c = ctx.mem_cfg;
    real                       r_rate;
    real                       w_rate;
    int unsigned               n = 0;
    begin_phase("rate");
    c.set_ideal();
    c.rd_lat_min = 40;
    c.rd_lat_max = 60;
    c.wr_lat_min = 10;
    c.wr_lat_max = 30;
    c.reorder    = 1'b1;
    c.interleave = 1'b0;
    if (ctx.is_brk("rate")) begin
      // Deliberate break: backpressure on W and gaps on R, which the figure must reveal
      c.wready_pct     = 90;
      c.rvalid_gap_pct = 10;
    end
    ctx.ar_gap_pct     = 0;
    ctx.aw_gap_pct     = 0;
    ctx.w_gap_pct      = 0;
    ctx.r_ready_pct    = 100;
    ctx.len_min        = UtMaxBeats;
    ctx.len_max        = UtMaxBeats;
    ctx.gen_stop_cycle = ctx.core_cycle + 100000;
    foreach (ctx.rd_unlimited[p]) ctx.rd_unlimited[p] = 1'b1;
    foreach (ctx.wr_unlimited[p]) ctx.wr_unlimited[p] = 1'b1;
    wait_core(RateWarmup);
    env.obs.clear_meas();
    env.obs.meas_on = 1'b1;
    while (env.obs.meas_cycles < RateWindow) begin
      wait_core(1);
      if (++n > 4 * RateWindow) fatal("rate: measurement window never closed");
    end
    env.obs.meas_on    = 1'b0;
    ctx.gen_stop_cycle = ctx.core_cycle;
    end_phase("rate");
    r_rate = real'(env.obs.meas_r) / real'(env.obs.meas_cycles);
    w_rate = real'(env.obs.meas_w) / real'(env.obs.meas_cycles);
    $display(
      "%s",
      $sformatf(
        {"%t %s: rate: %0d AXI cycles: %0d R beats (%0.4f per cycle, RVALID in %0d cycles), %0d ",
         "W beats (%0.4f per cycle, WVALID in %0d cycles)"}, $time, name, env.obs.meas_cycles,
          env.obs.meas_r, r_rate, env.obs.meas_r_offer, env.obs.meas_w, w_rate,
          env.obs.meas_w_offer));
    // The figure is specified at the 500 / 400 MHz clocks; at other clocks it cannot be judged,
    // and a run that asks for it fails.
    if (!ut_nominal_ratio())
      ctx.fail($sformatf(
               "rate: clocks %0d / %0d ps are not the specification's: figure not judged",
               ut_period_ps(
                 1'b0
               ),
               ut_period_ps(
                 1'b1
               )
               ));
    else begin
      if (env.obs.meas_r < env.obs.meas_cycles)
        ctx.flag("rate", $sformatf(
                 {
                   "rate: %0d R beats in %0d AXI cycles (%0.4f per cycle), doc/mem.rst: one ",
                   "per AXI cycle"
                 },
                 env.obs.meas_r,
                 env.obs.meas_cycles,
                 r_rate
                 ));
      if (env.obs.meas_w < env.obs.meas_cycles)
        ctx.flag("rate", $sformatf(
                 {
                   "rate: %0d W beats in %0d AXI cycles (%0.4f per cycle), doc/mem.rst: one ",
                   "per AXI cycle"
                 },
                 env.obs.meas_w,
                 env.obs.meas_cycles,
                 w_rate
                 ));
    end
  endtask

  task automatic do_reset();
    $display("%t %s: reset asserted in both domains (%0d reads, %0d writes outstanding on AXI)",
             $time, name, env.obs.rd_out, env.obs.wr_out);
    if (env.obs.rd_out + env.obs.wr_out == 0) ctx.fail("reset: no traffic in flight at the reset");
    env.rst_vif.core_rst_n = 1'b0;
    env.rst_vif.axi_rst_n  = 1'b0;
    wait_core(30);
    // Everything in flight is lost: quotas, locks (pages with writes in flight get new
    // content), expected reports and the monitor's bursts.
    foreach (ctx.rd_quota[p]) ctx.rd_quota[p] = 0;
    foreach (ctx.wr_quota[p]) ctx.wr_quota[p] = 0;
    env.ref_img.reset_locks();
    env.sb.clear_expected();
    env.sch.clear_reports();
    env.agent.monitor.clear_counts();
    if ($urandom_range(1) != 0) begin
      @(posedge env.rst_vif.core_clk);
      #0.3ns env.rst_vif.core_rst_n = 1'b1;
      repeat ($urandom_range(4)) @(posedge env.rst_vif.axi_clk);
      @(posedge env.rst_vif.axi_clk);
      #0.3ns env.rst_vif.axi_rst_n = 1'b1;
    end else begin
      @(posedge env.rst_vif.axi_clk);
      #0.3ns env.rst_vif.axi_rst_n = 1'b1;
      repeat ($urandom_range(4)) @(posedge env.rst_vif.core_clk);
      @(posedge env.rst_vif.core_clk);
      #0.3ns env.rst_vif.core_rst_n = 1'b1;
    end
    wait_core(20);
    merged_at_start = int'(env.sch_vif.err_merged);
    if (!env.mem_idle()) ctx.flag("idle", "reset: mem_idle low after the reset");
  endtask

  task automatic phase_reset();
    begin_phase("reset");
    foreach (ctx.rd_quota[p]) ctx.rd_quota[p] = 1000;
    foreach (ctx.wr_quota[p]) ctx.wr_quota[p] = 1000;
    wait_core($urandom_range(6000, 3000));
    do_reset();
    env.sb.clear_stats();
    foreach (ctx.rd_quota[p]) ctx.rd_quota[p] = 60;
    foreach (ctx.wr_quota[p]) ctx.wr_quota[p] = 40;
    end_phase("after reset");
    if (env.sb.n_rd < 60 * UtNumRd || env.sb.n_wr < 40 * UtNumWr)
      ctx.fail("after reset: not every request completed");
  endtask

  // ---------------------------------------------------------------------------------------------
  function void parse_args();
    string list;
    int    start;
    if (!$value$plusargs("phases=%s", list))
      list = "random,limits,reserve,error,errall,regul,rate,drain,reset";
    start = 0;
    for (int i = 0; i <= list.len(); i++) begin
      if (i == list.len() || list[i] == ",") begin
        if (i > start) phases.push_back(list.substr(start, i - 1));
        start = i + 1;
      end
    end
    if (!$value$plusargs("err_page_pct=%d", err_page_pct)) err_page_pct = 40;
    if (!$value$plusargs("fv_break=%s", ctx.brk)) ctx.brk = "";
    if (!$value$plusargs("fv_break_at=%d", ctx.brk_at)) ctx.brk_at = 300;
    if (ctx.brk != "" && !(ctx.brk inside {BreakCheckers}))
      ctx.fail({"+fv_break names no breakable checker: ", ctx.brk});
  endfunction

  task automatic run();
    parse_args();
    $display(
      "%s",
      $sformatf(
        {"%s: starting, %0d-bit AXI, %0d channels, %0d reads / %0d writes outstanding, write ",
         "slots reserved %0d RECW / %0d STGW+BSW, core clock %0d ps, AXI clock %0d ps"}, name,
          FV_MEM_DATA_W, CFG_NUM_CH, CFG_MAX_RD_OUT, CFG_MAX_WR_OUT, FV_WR_RSV_REC, FV_WR_RSV_BS,
          ut_period_ps(1'b0), ut_period_ps(1'b1)));
    n_err_phases           = 0;
    n_rd_err_mid_total     = 0;
    n_merged_total         = 0;
    n_multi_cli_frames     = 0;
    env.obs.check_rready   = ut_nominal_ratio();
    env.rst_vif.core_rst_n = 1'b0;
    env.rst_vif.axi_rst_n  = 1'b0;
    env.start();
    fork
      watchdog();
    join_none
    wait_core(10);
    @(posedge env.rst_vif.core_clk);
    #0.3ns env.rst_vif.core_rst_n = 1'b1;
    @(posedge env.rst_vif.axi_clk);
    #0.3ns env.rst_vif.axi_rst_n = 1'b1;
    wait_core(20);
    foreach (phases[i]) begin
      case (phases[i])
        "random":  phase_random("random", 150, 100, 1'b1);
        "limits":  phase_limits();
        "reserve": phase_reserve();
        "error":   phase_error();
        "errall":  phase_errall();
        "regul":   phase_regul();
        "rate":    phase_rate();
        "drain":   phase_drain();
        "reset":   phase_reset();
        default:   ctx.fail({"unknown phase ", phases[i]});
      endcase
    end
    if (n_err_phases != 0 && (n_rd_err_mid_total == 0 || env.slave.n_okay_after_err == 0))
      ctx.fail($sformatf(
               {
                 "error: %0d reads with the first error inside the burst, %0d with an OKAY ",
                 "beat after it: per-beat case not exercised"
               },
               n_rd_err_mid_total,
               env.slave.n_okay_after_err
               ));
    if (n_err_phases != 0 && (n_merged_total == 0 || n_multi_cli_frames == 0))
      ctx.fail($sformatf(
               {
                 "error: %0d error events merged, %0d phases with a frame erring on several ",
                 "clients: errors while a report is pending not exercised"
               },
               n_merged_total,
               n_multi_cli_frames
               ));
    $display("%s: return-buffer occupancy (beats on AR not yet taken), largest per read client:",
             name);
    foreach (ctx.rbuf_max[p])
      $display(
        "  %s %0d of %0d", UtCliName[UtRdCli[p]], ctx.rbuf_max[p], ut_rbuf_beats(UtRdCli[p])
      );
    $display("%s: %0d AXI cycles with an R beat waiting for RREADY", name, env.obs.n_r_wait);
    if (fv_chk_log_pkg::fv_chk_log::unexpected_total() != 0)
      ctx.fail("protocol rules fired that were not expected");
    if (ctx.brk != "") begin
      $display("%s: checker %s deliberately broken: %0d findings caught", name, ctx.brk,
               ctx.caught);
      if (ctx.caught == 0)
        ctx.fail({"the deliberately broken checker ", ctx.brk, " caught nothing"});
      if ((ctx.is_brk("rdata") || ctx.is_brk("wdata")) && ctx.caught != 1)
        ctx.fail($sformatf(
                 "%s: %0d findings, expected exactly the one corrupted item", ctx.brk, ctx.caught));
    end
    if (ctx.errors == 0) $display("TEST PASSED %s", name);
    else $display("TEST FAILED %s: %0d errors", name, ctx.errors);
    $finish;
  endtask

endclass
