// fv_venc_enc_regul_test: the memory port's per-channel regulators, AxQOS and outstanding limits
// at the top level (doc/testplan.rst, memory port at the top level). Four best-effort channels
// (0 to 3) code frames of ffmpeg's testsrc2, smptebars, mandelbrot and rgbtestsrc at 64x48 (one
// group, so that no frame is preempted), an IDR frame then P frames, one-row slices; every byte,
// status area and reconstruction is checked as in the other encoding tests. A bus watcher takes
// every AR and AW handshake (the channel from the address: one 16 MB region per channel, the
// bytes from the burst length times the beat bytes, doc/registers.rst, regulators), R with
// RLAST and B, each at the core cycle of its AXI edge; it checks that every burst carries the
// CH_QOS.AXQOS of its channel (doc/mem.rst, AR and AW records) and counts the bursts outstanding.
// Modes:
//  - regul (fv_venc_enc_regul_multicam; longer: fv_venc_enc_regul_perf_multicam with
//    +fv_regul_frames=N): CH_REG_RATE 176, 224, 288 and 352 (0.69 to 1.38 bytes per core cycle),
//    CH_REG_DEPTH 64, ideal memory; over every window of 10,000 core cycles the bytes of each
//    channel must stay at or below 105% of its budget (RATE / 256 x 10,000), and the fullest
//    window of each channel must reach 95% of it (the requirements' 5% over 10,000 cycles: the
//    channel's frames need several times their budget, so while one of them is coded its
//    channel is held by its regulator); the worst deviation of each channel is printed;
//  - limits (fv_venc_enc_axi_limits_multicam): no regulator, read latency 300 to 400 and write
//    latency 200 to 300 AXI cycles, so that the read slots stay taken: 32 reads and 16 writes
//    outstanding (multi-camera) must be reached and never exceeded, and while every read slot is
//    taken reconstruction (RECW) and bitstream (BSW) writes must still be issued: the bytes of
//    those writes per core cycle in that state and the longest gap between two of them are
//    printed.
class fv_venc_enc_regul_test #(
  int DATA_W     = 128,
  int ADDR_W     = 40,
  int ID_W       = 4,
  int MAX_RD_OUT = 32,
  int MAX_WR_OUT = 16
) extends fv_venc_enc_test #(DATA_W, ADDR_W, ID_W, MAX_RD_OUT, MAX_WR_OUT);

  typedef fv_env_pkg::fv_env_addr_t addr_t;

  localparam int NumRegCh = 4;
  localparam int BusBytes = DATA_W / 8;
  localparam longint Window = 10000;
  localparam int Depth = 64;
  localparam real Tol = 0.05;

  bit     limits;
  int     frames;
  int     rate          [NumRegCh];
  // Bus watcher
  longint ev_cycle      [NumRegCh] [$];
  int     ev_bytes      [NumRegCh] [$];
  int     n_qos_bad;
  int     n_unmapped;
  int     rd_out;
  int     wr_out;
  int     max_rd_out;
  int     max_wr_out;
  // Reads full (every read slot taken): cycles, reconstruction and bitstream write bytes
  longint full_cycles;
  longint full_wr_bytes;
  longint full_gap;
  longint full_gap_max;
  int     n_full_wr;

  function new(virtual tb_fv_venc_top_if vif,
               virtual fv_axi_if #(
                 .DATA_W(DATA_W),
                 .ADDR_W(ADDR_W),
                 .ID_W  (ID_W)
               ) axi_vif,
               virtual fv_apb_if apb_vif, fv_venc_top_cfg cfg, string test_name, bit limits_mode);
    super.new(vif, axi_vif, apb_vif, cfg, test_name);
    limits = limits_mode;
    if (!$value$plusargs("fv_regul_frames=%d", frames)) frames = 2;
    rate          = '{176, 224, 288, 352};
    n_qos_bad     = 0;
    n_unmapped    = 0;
    rd_out        = 0;
    wr_out        = 0;
    max_rd_out    = 0;
    max_wr_out    = 0;
    full_cycles   = 0;
    full_wr_bytes = 0;
    full_gap      = 0;
    full_gap_max  = 0;
    n_full_wr     = 0;
    // Regulated channels take several times longer per MB than the pipeline
    cycles_per_mb = limits ? 6000 : 12000;
  endfunction

  virtual function int plan();
    string srcs[NumRegCh] = '{"testsrc2", "smptebars", "mandelbrot", "rgbtestsrc"};
    if (env.cfg.num_ch < NumRegCh) begin
      env.fail("the regulator test is planned for the multi-camera configuration");
      return -1;
    end
    if (frames < 2 || frames > 15) begin
      env.fail($sformatf("+fv_regul_frames=%0d outside 2 to 15", frames));
      return -1;
    end
    if (limits) begin
      env.mem_cfg.rd_lat_min = 300;
      env.mem_cfg.rd_lat_max = 400;
      env.mem_cfg.wr_lat_min = 200;
      env.mem_cfg.wr_lat_max = 300;
    end else env.mem_cfg.set_ideal();
    for (int k = 0; k < NumRegCh; k++) begin
      chan_t c = add_chan(k, 1'b0);
      c.desc_n = 16;
      if (!limits) begin
        // CH_REG_DEPTH is written first: its write refills the bucket
        c.reg_depth = Depth;
        c.reg_rate  = rate[k];
      end
      c.model_setup();
      if (add_ipp(
          c, srcs[k], frames, 1'b1, 64, 48, 64, 64, 0, 0, 64, 48, fv_env_pkg::FV_DSC_SLICE_ROW
        ) != 0)
        return -1;
    end
    return 0;
  endfunction

  function int chan_of(longint unsigned a);
    longint unsigned base = chan_t::RegionBase;
    if (a < base) return -1;
    return int'((a - base) / chan_t::RegionSpan);
  endfunction

  function void check_qos(int ch, bit [3:0] q, string what);
    if (ch < 0 || ch >= chans.size()) begin
      n_unmapped++;
      if (n_unmapped <= 5) env.fail($sformatf("%s outside every channel's region", what));
      return;
    end
    if (q != chans[ch].qos) begin
      n_qos_bad++;
      if (n_qos_bad <= 5)
        env.fail($sformatf(
                 "%s of channel %0d: AxQOS %0d, CH_QOS.AXQOS %0d", what, ch, q, chans[ch].qos));
    end
  endfunction

  virtual task automatic background();
    bit     full;
    longint last_full_wr;
    last_full_wr = -1;
    while (!done) begin
      @(posedge env.axi_vif.aclk);
      if (env.axi_vif.aresetn !== 1'b1) continue;
      if (env.axi_vif.bvalid === 1'b1 && env.axi_vif.bready === 1'b1) wr_out--;
      if (env.axi_vif.rvalid === 1'b1 && env.axi_vif.rready === 1'b1 && env.axi_vif.rlast === 1'b1)
        rd_out--;
      full = rd_out >= MAX_RD_OUT;
      if (full) begin
        full_cycles++;
        full_gap++;
      end
      if (env.axi_vif.arvalid === 1'b1 && env.axi_vif.arready === 1'b1) begin
        int ch = chan_of(longint'(env.axi_vif.araddr));
        check_qos(ch, env.axi_vif.arqos, $sformatf("read at 0x%010h", env.axi_vif.araddr));
        if (ch >= 0 && ch < NumRegCh) begin
          ev_cycle[ch].push_back(env.vif.core_cycle);
          ev_bytes[ch].push_back((int'(env.axi_vif.arlen) + 1) * BusBytes);
        end
        rd_out++;
      end
      if (env.axi_vif.awvalid === 1'b1 && env.axi_vif.awready === 1'b1) begin
        int ch = chan_of(longint'(env.axi_vif.awaddr));
        int id = int'(env.axi_vif.awid);
        int n = (int'(env.axi_vif.awlen) + 1) * BusBytes;
        check_qos(ch, env.axi_vif.awqos, $sformatf("write at 0x%010h", env.axi_vif.awaddr));
        if (ch >= 0 && ch < NumRegCh) begin
          ev_cycle[ch].push_back(env.vif.core_cycle);
          ev_bytes[ch].push_back(n);
        end
        wr_out++;
        if (full && (id == int'(fv_env_pkg::FV_CLI_RECW) || id == int'(fv_env_pkg::FV_CLI_BSW)))
        begin
          full_wr_bytes += longint'(n);
          n_full_wr++;
          if (full_gap > full_gap_max) full_gap_max = full_gap;
          full_gap = 0;
        end
      end
      if (rd_out > max_rd_out) max_rd_out = rd_out;
      if (wr_out > max_wr_out) max_wr_out = wr_out;
    end
  endtask

  // Fullest and emptiest 10,000-cycle windows of channel ch over its requests (windows from
  // each request on, and ending at each request); the emptiest only among windows inside the
  // span of its requests.
  function void windows(int ch, output longint hi, output longint lo);
    int     j = 0;
    longint s = 0;
    int     n = ev_cycle[ch].size();
    hi = 0;
    lo = -1;
    // [t_i, t_i + Window)
    for (int i = 0; i < n; i++) begin
      while (j < n && ev_cycle[ch][j] < ev_cycle[ch][i] + Window) begin
        s += longint'(ev_bytes[ch][j]);
        j++;
      end
      if (s > hi) hi = s;
      s -= longint'(ev_bytes[ch][i]);
    end
    // (t_i - Window, t_i], inside the span
    s = 0;
    j = 0;
    for (int i = 0; i < n; i++) begin
      s += longint'(ev_bytes[ch][i]);
      while (ev_cycle[ch][j] <= ev_cycle[ch][i] - Window) begin
        s -= longint'(ev_bytes[ch][j]);
        j++;
      end
      if (n > 0 && ev_cycle[ch][i] - Window >= ev_cycle[ch][0] && (lo < 0 || s < lo)) lo = s;
    end
  endfunction

  virtual function void check_end();
    $display("%s: bursts outstanding at most %0d reads (limit %0d) and %0d writes (limit %0d)",
             name, max_rd_out, MAX_RD_OUT, max_wr_out, MAX_WR_OUT);
    if (max_rd_out > MAX_RD_OUT || max_wr_out > MAX_WR_OUT)
      env.fail("more bursts outstanding than the configuration allows");
    if (n_qos_bad != 0 || n_unmapped != 0)
      env.fail($sformatf(
               "%0d bursts with a wrong AxQOS, %0d outside the regions", n_qos_bad, n_unmapped));
    if (limits) begin
      $display(
        "%s: every read slot taken for %0d AXI cycles; meanwhile %0d RECW and BSW %s %0.3f %s %0d",
        name, full_cycles, n_full_wr, "write bursts,",
        full_cycles > 0 ? real'(full_wr_bytes) / real'(full_cycles) : 0.0,
        "bytes per AXI cycle, longest gap between two of them", full_gap_max);
      if (max_rd_out != MAX_RD_OUT || max_wr_out != MAX_WR_OUT)
        env.fail(
          $sformatf(
          "the outstanding limits were not reached: %0d reads, %0d writes", max_rd_out, max_wr_out
          ));
      if (full_cycles == 0) env.fail("the read slots were never all taken");
      else if (n_full_wr == 0)
        env.fail("no reconstruction or bitstream write while every read slot was taken");
      return;
    end
    for (int k = 0; k < NumRegCh; k++) begin
      longint hi;
      longint lo;
      real    budget = real'(rate[k]) / 256.0 * real'(Window);
      real    dev_hi;
      windows(k, hi, lo);
      dev_hi = (real'(hi) - budget) / budget;
      $display("%s: channel %0d: CH_REG_RATE %0d, budget %0.0f bytes per %0d core cycles; %s",
               name, k, rate[k], budget, Window,
               $sformatf(
                 "fullest window %0d (%0.2f%%), emptiest inside its span %0d (%0.2f%%); %0d bursts",
                 hi, 100.0 * dev_hi, lo, lo < 0 ? 0.0 : 100.0 * (real'(lo) - budget) / budget,
                 ev_cycle[k].size()));
      if (real'(hi) > budget * (1.0 + Tol))
        env.fail($sformatf(
                 "channel %0d: %0d bytes in 10,000 core cycles, over 105%% of its budget %0.0f",
                 k,
                 hi,
                 budget
                 ));
      if (real'(hi) < budget * (1.0 - Tol))
        env.fail(
          $sformatf(
          "channel %0d: at most %0d bytes in 10,000 core cycles, under 95%% of %0.0f", k, hi, budget
          ));
    end
  endfunction

endclass
