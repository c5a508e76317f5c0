// fv_venc_enc_regul_low_test: the regulator of one channel at low CH_REG_RATE, measured at the
// top level (doc/registers.rst, deadlines, timer and regulators; doc/mem.rst, regulators).
// Channel 0, best-effort, alone on the bus, with an always-ready AXI memory (AWREADY, WREADY and
// ARREADY never low, one-cycle latency), runs four phases one after another; each phase sets
// CH_REG_DEPTH then CH_REG_RATE while the channel is idle and hands over an IDR frame and P
// frames of ffmpeg's testsrc2 back to back with one doorbell, so that the channel nearly always
// has requests waiting: rate 32 (two frames), 64 (two frames), 64 with CH_REG_DEPTH 4,096 (two
// frames) and the rate from which doc/registers.rst says the channel is within 5% below its
// budget, 150 in multi-camera and 80 in sensor-node (three frames); CH_REG_DEPTH 64 elsewhere.
// Every frame is 32x32, so that the channel's stream has one size and ffmpeg decodes it whole;
// every byte, status area and reconstruction is checked against the model as in the other
// encoding tests. A watcher takes every AR and AW handshake, finds the channel from the address
// (one region per channel) and counts (AxLEN + 1) x the bus bytes at the core cycle of the
// handshake. The harness hands the test, every core cycle, which channels have a request
// waiting (the head of a memory-port client's request queue holding a request of the channel
// that goes to AXI: the skid head of every read client, the write request head of every write
// client) and which channels' regulator gate is open for a read or a write (fv_mem_core
// reg_ok_rd, reg_ok_wr). Per phase, over the span from the channel's first handshake to its
// last: the bytes before the last handshake as a share of CH_REG_RATE / 256 bytes per cycle over
// the span and over the cycles of the span with a request waiting, and the fullest window of
// 10,000 core cycles against the budget CH_REG_RATE / 256 x 10,000 bytes. The gain g is
// computed here from doc/mem.rst's formula, g = r - max(0, K - floor(3r / 64)) with
// K = ceil(256 L / (W - 1 + S)), L the largest burst (32 beats), W = 10,000 and S = 32 core
// cycles. Checks: the fullest window at most 105% of the budget; the share while a request
// waits at least g / r less 2 percentage points and at most 105%; the channel gated by its
// regulator (a request waiting, both gates closed) in more than half of the span; a span of at
// least one window; the last rate the first one whose g is at least 95% of it
// (doc/registers.rst). Printed per phase: g / r, both shares and the fullest window.
class fv_venc_enc_regul_low_test #(
  int DATA_W     = 128,
  int ADDR_W     = 40,
  int ID_W       = 4,
  int MAX_RD_OUT = 32,
  int MAX_WR_OUT = 16
) extends fv_venc_enc_test #(DATA_W, ADDR_W, ID_W, MAX_RD_OUT, MAX_WR_OUT);

  localparam int NumPhase = 4;
  localparam int RegCh = 0;  // the regulated channel
  localparam int BusBytes = DATA_W / 8;
  localparam int BurstBeats = 32;  // the largest burst (doc/mem.rst, regulators: L)
  localparam longint Window = 10000;  // W, core cycles
  localparam int Skew = 32;  // S, core cycles
  localparam longint LimitPct = 105;  // the documented upper bound: budget plus 5%
  localparam real FloorPts = 0.02;  // the sustained share may fall 2 points short of g / r
  localparam real WithinShare = 0.95;  // g / r from which doc/registers.rst counts 5% below met

  chan_t c;
  int rate[NumPhase];
  int depth[NumPhase];
  int n_frm[NumPhase];
  int frm_w[NumPhase];
  int frm_h[NumPhase];
  int frm_first[NumPhase];  // coding-order index of the phase's first frame
  int cur;  // phase whose requests are taken (-1: none)
  longint ev_cycle[NumPhase][$];  // AXI address handshakes of the channel: core cycle
  int ev_bytes[NumPhase][$];  // and (AxLEN + 1) x bus bytes
  longint cyc_first[NumPhase];  // first core cycle of the phase's probe record
  byte cyc_state[NumPhase][$];  // per core cycle: bit 0 request waiting, bit 1 gated
  int n_unmapped;
  int n_idle_burst;  // handshakes of the channel while no phase was active
  int n_probe_gap;  // probe records that were not one core cycle after the previous one

  function new(virtual tb_fv_venc_top_if vif,
               virtual fv_axi_if #(
                 .DATA_W(DATA_W),
                 .ADDR_W(ADDR_W),
                 .ID_W  (ID_W)
               ) axi_vif,
               virtual fv_apb_if apb_vif, fv_venc_top_cfg cfg, string test_name);
    super.new(vif, axi_vif, apb_vif, cfg, test_name);
    rate          = '{32, 64, 64, (cfg.name == "sensor") ? 80 : 150};
    depth         = '{64, 64, 4096, 64};
    n_frm         = '{2, 2, 2, 3};
    frm_w         = '{32, 32, 32, 32};
    frm_h         = '{32, 32, 32, 32};
    cur           = -1;
    n_unmapped    = 0;
    n_idle_burst  = 0;
    n_probe_gap   = 0;
    // At rate 32 a channel moves about 0.07 bytes per core cycle
    cycles_per_mb = 60000;
  endfunction

  // K = ceil(256 L / (W - 1 + S)) of doc/mem.rst (regulators), L in bytes.
  function int gain_k();
    int l = BurstBeats * BusBytes;
    return (256 * l + int'(Window) - 1 + Skew - 1) / (int'(Window) - 1 + Skew);
  endfunction

  // g = r - max(0, K - floor(3r / 64)), 1/256 byte per core cycle.
  function int gain(int r);
    int m = gain_k() - (3 * r) / 64;
    return (m > 0) ? r - m : r;
  endfunction

  virtual function int plan();
    env.mem_cfg.set_ideal();
    c               = add_chan(RegCh, 1'b0);
    c.desc_n        = 16;
    c.hold_doorbell = 1'b1;
    c.vary_idr_id   = 1'b1;
    // Phase 0's settings go in with the channel's set-up (CH_REG_DEPTH before CH_REG_RATE)
    c.reg_depth     = depth[0];
    c.reg_rate      = rate[0];
    c.model_setup();
    for (int p = 0; p < NumPhase; p++) begin
      frm_first[p] = c.descs.size();
      for (int i = 0; i < n_frm[p]; i++) begin
        int                       w = frm_w[p];
        int                       h = frm_h[p];
        fv_env_pkg::fv_env_addr_t src = c.src_base(c.descs.size());
        fv_env_pkg::fv_env_frame  f = lavfi_frame("testsrc2", w, h, n_frm[p], i);
        fv_env_pkg::fv_env_layout lay;
        if (f == null) return -1;
        lay = new(1'b1, w, h, w, w, 0, 0, w, h, src);
        // Each phase starts with an IDR frame, POC 0
        if (c.add_frame(
            f,
            lay,
            i == 0 ? fv_env_pkg::FV_DSC_TYPE_I : fv_env_pkg::FV_DSC_TYPE_P,
            i == 0,
            fv_env_pkg::FV_DSC_SLICE_ROW,
            1'b0,
            0,
            0,
            0,
            0,
            2 * i
          ) != 0)
          return -1;
      end
    end
    return 0;
  endfunction

  virtual function void check_plan();
    int r = rate[NumPhase-1];
    int g = gain(r);
    int g_below = gain(r - 1);
    $display("%s: %s, K %0d (largest burst %0d bytes, W %0d, S %0d core cycles)", name,
             env.cfg.name, gain_k(), BurstBeats * BusBytes, Window, Skew);
    if (real'(g) < WithinShare * real'(r) || real'(g_below) >= WithinShare * real'(r - 1))
      env.fail($sformatf(
               "plan: rate %0d is not the first with g at least 95%% of it (g %0d, at %0d g %0d)",
               r,
               g,
               r - 1,
               g_below
               ));
  endfunction

  // Every core cycle from the harness: bit n of wait_mask, channel n has a request waiting at
  // the memory port; bit n of ok_mask, its regulator gate is open for a read or a write.
  function void port_cycle(longint unsigned wait_mask, longint unsigned ok_mask, longint cycle);
    byte st;
    if (cur < 0) return;
    if (cyc_state[cur].size() == 0) cyc_first[cur] = cycle;
    else if (cycle != cyc_first[cur] + longint'(cyc_state[cur].size())) begin
      n_probe_gap++;
      if (n_probe_gap <= 5)
        env.fail($sformatf("probe record at core cycle %0d: not the next cycle", cycle));
    end
    st = 8'(wait_mask[RegCh]);
    if (wait_mask[RegCh] && !ok_mask[RegCh]) st |= 8'd2;
    cyc_state[cur].push_back(st);
  endfunction

  function int chan_of(longint unsigned a);
    longint unsigned base = chan_t::RegionBase;
    if (a < base) return -1;
    return int'((a - base) / chan_t::RegionSpan);
  endfunction

  function void take(longint unsigned a, int len, string what);
    int ch = chan_of(a);
    if (ch != RegCh) begin
      n_unmapped++;
      if (n_unmapped <= 5)
        env.fail($sformatf("%s at 0x%010h outside the regulated channel's region", what, a));
      return;
    end
    if (cur < 0) begin
      n_idle_burst++;
      if (n_idle_burst <= 5)
        env.fail($sformatf("%s at 0x%010h while no phase was running", what, a));
      return;
    end
    ev_cycle[cur].push_back(env.vif.core_cycle);
    ev_bytes[cur].push_back((len + 1) * BusBytes);
  endfunction

  task automatic axi_watch();
    while (!done) begin
      @(posedge env.axi_vif.aclk);
      if (env.axi_vif.aresetn !== 1'b1) continue;
      if (env.axi_vif.arvalid === 1'b1 && env.axi_vif.arready === 1'b1)
        take(longint'(env.axi_vif.araddr), int'(env.axi_vif.arlen), "read");
      if (env.axi_vif.awvalid === 1'b1 && env.axi_vif.awready === 1'b1)
        take(longint'(env.axi_vif.awaddr), int'(env.axi_vif.awlen), "write");
    end
  endtask

  // The phases one after another: settings while the channel is idle, one doorbell for the
  // phase's frames, then wait until every one of them has completed.
  virtual task automatic background();
    fork
      axi_watch();
    join_none
    for (int p = 0; p < NumPhase; p++) begin
      int last = frm_first[p] + n_frm[p] - 1;
      if (p > 0) begin
        env.wr_ok(c.ca("CH_REG_DEPTH"), unsigned'(depth[p]), "phase: bucket depth");
        env.wr_ok(c.ca("CH_REG_RATE"), unsigned'(rate[p]), "phase: regulator rate");
      end
      cur = p;
      env.note($sformatf(
               "phase %0d: CH_REG_RATE %0d, CH_REG_DEPTH %0d, %0d frames of %0dx%0d",
               p,
               rate[p],
               depth[p],
               n_frm[p],
               frm_w[p],
               frm_h[p]
               ));
      env.wr_ok(c.ca("CH_DESC_HEAD"), unsigned'((c.desc_idx[last] + 1) % c.desc_n),
                "doorbell, the phase's frames");
      c.n_sub = last + 1;
      while (c.n_done <= last && !done && !expired) env.wait_core(64);
      cur = -1;
      if (done || expired) return;
    end
  endtask

  // Fullest window [t, t + Window) of phase p: the bytes of a window change only where it
  // begins or ends at a handshake, and the fullest one can always be moved to begin at one.
  function void fullest(int p, output longint hi, output longint at);
    int     j = 0;
    longint s = 0;
    int     n = ev_cycle[p].size();
    hi = 0;
    at = -1;
    for (int i = 0; i < n; i++) begin
      while (j < n && ev_cycle[p][j] < ev_cycle[p][i] + Window) begin
        s += longint'(ev_bytes[p][j]);
        j++;
      end
      if (s > hi) begin
        hi = s;
        at = ev_cycle[p][i];
      end
      s -= longint'(ev_bytes[p][i]);
    end
  endfunction

  function void check_phase(int p);
    int n = ev_cycle[p].size();
    int r = rate[p];
    int g = gain(r);
    longint t0;
    longint t1;
    longint span;
    longint bytes = 0;
    longint n_wait = 0;
    longint n_gated = 0;
    longint hi;
    longint at;
    real share_span;
    real share_wait;
    real gr = real'(g) / real'(r);
    string tag = $sformatf(
      "%s phase %0d (CH_REG_RATE %0d, CH_REG_DEPTH %0d)", env.cfg.name, p, r, depth[p]
    );
    if (n < 2 || cyc_state[p].size() == 0) begin
      env.fail(
        $sformatf(
        "%s: %0d handshakes and %0d probe cycles: nothing to measure", tag, n, cyc_state[p].size()
        ));
      return;
    end
    t0   = ev_cycle[p][0];
    t1   = ev_cycle[p][n-1];
    span = t1 - t0;
    for (int i = 0; i < n - 1; i++) bytes += longint'(ev_bytes[p][i]);
    for (longint t = t0; t < t1; t++) begin
      longint k = t - cyc_first[p];
      if (k < 0 || k >= longint'(cyc_state[p].size())) continue;
      if (cyc_state[p][k][0]) n_wait++;
      if (cyc_state[p][k][1]) n_gated++;
    end
    fullest(p, hi, at);
    share_span = real'(bytes) * 256.0 / (real'(r) * real'(span));
    share_wait = n_wait > 0 ? real'(bytes) * 256.0 / (real'(r) * real'(n_wait)) : 0.0;
    $display("%s: %s: g %0d, g / r %0.2f%%; span %0d core cycles, %0d bursts, %0d bytes before %s",
             name, tag, g, 100.0 * gr, span, n, bytes, "the last handshake");
    $display(
      "%s: %s: share over the span %0.2f%%, over the %0d cycles with a request waiting %s %0.2f%%",
      name, tag, 100.0 * share_span, n_wait,
      $sformatf("(%0.2f%% of the span)", 100.0 * real'(n_wait) / real'(span)), 100.0 * share_wait);
    $display("%s: %s: fullest window %0d bytes of %0.2f (%0.2f%%) from core cycle %0d; %s %0.2f%%",
             name, tag, hi, real'(r) * real'(Window) / 256.0,
             100.0 * real'(hi) * 256.0 / (real'(r) * real'(Window)), at, "gated by the regulator",
             100.0 * real'(n_gated) / real'(span));
    if (span < Window)
      env.fail($sformatf("%s: span of %0d core cycles, shorter than one window", tag, span));
    if (hi * 256 * 100 > longint'(r) * Window * LimitPct)
      env.fail($sformatf(
               "%s: %0d bytes in the 10,000 core cycles from %0d, over 105%% of %0.2f",
               tag,
               hi,
               at,
               real'(r) * real'(Window) / 256.0
               ));
    if (n_wait == 0) env.fail($sformatf("%s: no cycle with a request waiting", tag));
    else if (share_wait < gr - FloorPts)
      env.fail($sformatf(
               "%s: %0.2f%% of the rate while requests wait, below g / r %0.2f%% less 2 points",
               tag,
               100.0 * share_wait,
               100.0 * gr
               ));
    else if (share_wait * 100.0 > real'(LimitPct))
      env.fail($sformatf(
               "%s: %0.2f%% of the rate while requests wait, over 105%%", tag, 100.0 * share_wait));
    if (n_gated * 2 <= span)
      env.fail($sformatf(
               "%s: gated by the regulator in %0d of %0d core cycles, not most of the span",
               tag,
               n_gated,
               span
               ));
  endfunction

  virtual function void check_end();
    if (n_unmapped != 0 || n_idle_burst != 0)
      env.fail(
        $sformatf(
        "%0d bursts outside the channel's region, %0d while no phase ran", n_unmapped, n_idle_burst
        ));
    if (n_probe_gap != 0) env.fail($sformatf("%0d gaps in the probe record", n_probe_gap));
    if (c.n_done != c.descs.size())
      env.fail($sformatf("%0d of %0d frames completed", c.n_done, c.descs.size()));
    for (int p = 0; p < NumPhase; p++) check_phase(p);
  endfunction

endclass
