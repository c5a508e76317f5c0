// fv_venc_enc_regwin_test: the requirements' regulator figure at the top level, every channel
// within 5% of its byte budget over every 10,000 core cycles, with an always-ready AXI memory
// (AWREADY, WREADY and ARREADY never low, one-cycle latency). Up to four best-effort channels
// (four in multi-camera, two in sensor-node) code an IDR frame then P frames (+fv_regwin_frames=N,
// default 3) of the project's moving noise texture at 48x48 with per-pixel temporal noise of
// +-noise (+fv_regwin_noise=N, default 96: about 2 KB of stream per frame, several times what
// the texture alone gives, so that staging and bitstream writes add to the reads), one-row
// slices, CH_REG_RATE 176, 224, 288 and 352 in channel order, CH_REG_DEPTH 64; every byte,
// status area and reconstruction is checked against the model as in the other encoding tests.
// The count is written from the requirement, not from the design: a watcher takes every AR and
// AW handshake on AXI, finds the channel from the address (one region per channel) and counts
// (AxLEN + 1) x the bus bytes at the core cycle of the handshake. Over every window of 10,000
// core cycles (sliding: each window that begins at a handshake, which covers every window) a
// channel may hold at most 105% of its budget, CH_REG_RATE / 256 x 10,000 bytes. Channel 0's
// frames (the lowest rate) need several times its budget, so its fullest window must also
// reach 90% of it: otherwise the traffic, not the regulator, held it and the test would show
// nothing (the faster channels share the pipeline with it and need not reach their budgets).
// The fullest window of each channel is printed with its percentage of the budget.
class fv_venc_enc_regwin_test #(
  int DATA_W     = 128,
  int ADDR_W     = 40,
  int ID_W       = 4,
  int MAX_RD_OUT = 32,
  int MAX_WR_OUT = 16
) extends fv_venc_enc_test #(DATA_W, ADDR_W, ID_W, MAX_RD_OUT, MAX_WR_OUT);

  localparam int MaxRegCh = 4;
  localparam int BusBytes = DATA_W / 8;
  localparam longint Window = 10000;  // core cycles
  localparam int Depth = 64;  // CH_REG_DEPTH, bytes
  localparam int W = 48;
  localparam int H = 48;
  localparam longint LimitPct = 105;  // the requirements' 5% over the budget
  localparam longint FloorPct = 90;  // the regulator held the channel at least once

  int     frames;
  int     noise;
  int     n_reg;
  int     rate       [MaxRegCh];
  longint ev_cycle   [MaxRegCh] [$];  // AXI address handshakes of each channel: core cycle
  int     ev_bytes   [MaxRegCh] [$];  // and (AxLEN + 1) x bus bytes
  int     n_unmapped;

  function new(virtual tb_fv_venc_top_if vif,
               virtual fv_axi_if #(
                 .DATA_W(DATA_W),
                 .ADDR_W(ADDR_W),
                 .ID_W  (ID_W)
               ) axi_vif,
               virtual fv_apb_if apb_vif, fv_venc_top_cfg cfg, string test_name);
    super.new(vif, axi_vif, apb_vif, cfg, test_name);
    if (!$value$plusargs("fv_regwin_frames=%d", frames)) frames = 3;
    if (!$value$plusargs("fv_regwin_noise=%d", noise)) noise = 96;
    rate          = '{176, 224, 288, 352};
    n_reg         = 0;
    n_unmapped    = 0;
    // Regulated channels take several times longer per MB than the pipeline
    cycles_per_mb = 12000;
  endfunction

  virtual function int plan();
    n_reg = (env.cfg.num_ch < MaxRegCh) ? int'(env.cfg.num_ch) : MaxRegCh;
    if (frames < 2 || frames > 15 || noise < 0 || noise > 127) begin
      env.fail($sformatf(
               "+fv_regwin_frames=%0d outside 2 to 15 or +fv_regwin_noise=%0d %s",
               frames,
               noise,
               "outside 0 to 127"
               ));
      return -1;
    end
    env.mem_cfg.set_ideal();
    for (int k = 0; k < n_reg; k++) begin
      chan_t                     c = add_chan(k, 1'b0);
      fv_env_pkg::fv_env_texture t = new(unsigned'(41 + 7 * k), fv_env_pkg::FV_TEX_PAN, 2 - k, 1);
      c.desc_n    = 16;
      // CH_REG_DEPTH is written first, then CH_REG_RATE
      c.reg_depth = Depth;
      c.reg_rate  = rate[k];
      c.model_setup();
      for (int i = 0; i < frames; i++) begin
        fv_env_pkg::fv_env_frame  f = noisy(t.frame(i, W, H), unsigned'(100 * k + i));
        fv_env_pkg::fv_env_layout lay = new(1'b1, W, H, W, W, 0, 0, W, H, c.src_base(i));
        if (c.add_frame(
            f,
            lay,
            i == 0 ? fv_env_pkg::FV_DSC_TYPE_I : fv_env_pkg::FV_DSC_TYPE_P,
            i == 0,
            fv_env_pkg::FV_DSC_SLICE_ROW
          ) != 0)
          return -1;
      end
    end
    return 0;
  endfunction

  // Frame f with per-pixel noise of +-noise on every plane (a hash of the position, the plane
  // and salt), clamped to 0..255.
  function fv_env_pkg::fv_env_frame noisy(fv_env_pkg::fv_env_frame f, int unsigned salt);
    for (int p = 0; p < 3; p++) begin
      for (int y = 0; y < f.plane_h(p); y++) begin
        for (int x = 0; x < f.plane_w(p); x++) begin
          int unsigned hv = fv_env_pkg::fv_env_texture::hash32(
            (salt * 32'h9E3779B1) ^ (unsigned'(p) << 28) ^ (unsigned'(y) << 14) ^ unsigned'(x)
          );
          int v = int'(f.get(p, x, y)) + int'(hv % unsigned'(2 * noise + 1)) - noise;
          f.set(p, x, y, (v < 0) ? 8'd0 : ((v > 255) ? 8'd255 : 8'(v)));
        end
      end
    end
    return f;
  endfunction

  function int chan_of(longint unsigned a);
    longint unsigned base = chan_t::RegionBase;
    if (a < base) return -1;
    return int'((a - base) / chan_t::RegionSpan);
  endfunction

  function void take(longint unsigned a, int len, string what);
    int ch = chan_of(a);
    if (ch < 0 || ch >= n_reg) begin
      n_unmapped++;
      if (n_unmapped <= 5)
        env.fail($sformatf("%s at 0x%010h outside every channel's region", what, a));
      return;
    end
    ev_cycle[ch].push_back(env.vif.core_cycle);
    ev_bytes[ch].push_back((len + 1) * BusBytes);
  endfunction

  virtual task automatic background();
    while (!done) begin
      @(posedge env.axi_vif.aclk);
      if (env.axi_vif.aresetn !== 1'b1) continue;
      if (env.axi_vif.arvalid === 1'b1 && env.axi_vif.arready === 1'b1)
        take(longint'(env.axi_vif.araddr), int'(env.axi_vif.arlen), "read");
      if (env.axi_vif.awvalid === 1'b1 && env.axi_vif.awready === 1'b1)
        take(longint'(env.axi_vif.awaddr), int'(env.axi_vif.awlen), "write");
    end
  endtask

  // Fullest window [t, t + Window) of channel ch: the bytes of a window change only where it
  // begins or ends at a handshake, and the fullest one can always be moved to begin at one.
  function void fullest(int ch, output longint hi, output longint at);
    int     j = 0;
    longint s = 0;
    int     n = ev_cycle[ch].size();
    hi = 0;
    at = -1;
    for (int i = 0; i < n; i++) begin
      while (j < n && ev_cycle[ch][j] < ev_cycle[ch][i] + Window) begin
        s += longint'(ev_bytes[ch][j]);
        j++;
      end
      if (s > hi) begin
        hi = s;
        at = ev_cycle[ch][i];
      end
      s -= longint'(ev_bytes[ch][i]);
    end
  endfunction

  virtual function void check_end();
    if (n_unmapped != 0)
      env.fail($sformatf("%0d bursts outside the channels' regions", n_unmapped));
    for (int k = 0; k < n_reg; k++) begin
      longint hi;
      longint at;
      longint total = 0;
      // Budget over the window: RATE / 256 x Window bytes; compared as RATE x Window x pct
      // against hi x 256 x 100, in integers.
      longint budget_x256 = longint'(rate[k]) * Window;
      foreach (ev_bytes[k][i]) total += longint'(ev_bytes[k][i]);
      fullest(k, hi, at);
      $display("%s: channel %0d: CH_REG_RATE %0d, CH_REG_DEPTH %0d, budget %0.2f bytes %s", name,
               k, rate[k], Depth, real'(budget_x256) / 256.0,
               $sformatf(
                 "per %0d core cycles; fullest window %0d bytes (%0.2f%%) from core cycle %0d; %s",
                 Window, hi, 100.0 * real'(hi) * 256.0 / real'(budget_x256), at,
                 $sformatf("%0d bursts, %0d bytes", ev_cycle[k].size(), total)));
      if (hi * 256 * 100 > budget_x256 * LimitPct)
        env.fail($sformatf(
                 "channel %0d: %0d bytes in the 10,000 core cycles from %0d: %0.2f%% %s",
                 k,
                 hi,
                 at,
                 100.0 * real'(hi) * 256.0 / real'(budget_x256),
                 "of its budget, over 105%"
                 ));
      if (k == 0 && hi * 256 * 100 < budget_x256 * FloorPct)
        env.fail($sformatf(
                 "channel %0d: at most %0d bytes in 10,000 core cycles, under %0d%% of its budget",
                 k,
                 hi,
                 FloorPct
                 ));
    end
  endfunction

endclass
