// fv_venc_enc_lat_test: cycles per MB at a 100-cycle read latency (doc/testplan.rst, throughput
// and latency: fv_venc_enc_lat100_multicam). The memory model answers every read 100 AXI cycles
// after its AR transfer (first R beat; rd_lat_min = rd_lat_max = 100) with no back-pressure,
// gaps or reordering on any channel. Channel 0 (best-effort, one-row slices) codes a 512x64 frame
// (32 x 4 MBs) of the project's moving texture panning (+5, +2) pixels per texture step: an IDR
// frame (step 0), a P frame (step 2, L0 the IDR frame), then the B frame between them (step 1,
// L0 the IDR frame, L1 the P frame). Beside the base's checks (ring bytes, status areas,
// reconstructions, the ffmpeg decode, against the model), each frame's steady-state cycles per
// MB: the core cycle of the first AXI write address of every MB's reconstructed luma tile, the
// frame's 128 stamps sorted, (stamp[96] - stamp[32]) / 64 (the middle half of the MBs). Each
// frame type above the requirements' 240 core cycles per MB fails.
class fv_venc_enc_lat_test #(
  int DATA_W     = 128,
  int ADDR_W     = 40,
  int ID_W       = 4,
  int MAX_RD_OUT = 32,
  int MAX_WR_OUT = 16
) extends fv_venc_enc_test #(DATA_W, ADDR_W, ID_W, MAX_RD_OUT, MAX_WR_OUT);

  typedef fv_env_pkg::fv_env_addr_t addr_t;

  localparam int Frames = 3;
  localparam int ReadLatency = 100;  // AXI cycles from the AR transfer to the first R beat
  localparam int TargetCyclesPerMb = 240;
  localparam int Width = 512;
  localparam int Height = 64;

  // Core cycle of the first write address of each MB's luma tile, per frame (coding order)
  longint unsigned tile_cycle[Frames][int];

  function new(virtual tb_fv_venc_top_if vif,
               virtual fv_axi_if #(
                 .DATA_W(DATA_W),
                 .ADDR_W(ADDR_W),
                 .ID_W  (ID_W)
               ) axi_vif,
               virtual fv_apb_if apb_vif, fv_venc_top_cfg cfg, string test_name);
    super.new(vif, axi_vif, apb_vif, cfg, test_name);
  endfunction

  virtual function int plan();
    chan_t c = add_chan(0, 1'b0);
    fv_env_pkg::fv_env_texture t = new(81, fv_env_pkg::FV_TEX_PAN, 5, 2);
    int step[Frames] = '{0, 2, 1};
    int ftype[Frames] = '{
      fv_env_pkg::FV_DSC_TYPE_I,
      fv_env_pkg::FV_DSC_TYPE_P,
      fv_env_pkg::FV_DSC_TYPE_B
    };
    env.mem_cfg.set_ideal();
    env.mem_cfg.rd_lat_min = ReadLatency;
    env.mem_cfg.rd_lat_max = ReadLatency;
    $display("%s: memory model: every read answered %0d AXI cycles after its AR transfer, %s",
             name, ReadLatency, "READY 100%, no R or B gaps, no reordering");
    c.model_setup();
    for (int i = 0; i < Frames; i++) begin
      fv_env_pkg::fv_env_frame f = t.frame(step[i], Width, Height);
      fv_env_pkg::fv_env_layout lay = new(
        1'b1, Width, Height, Width, Width, 0, 0, Width, Height, c.src_base(i)
      );
      if (c.add_frame(
          f, lay, ftype[i], i == 0, fv_env_pkg::FV_DSC_SLICE_ROW, 1'b0, 0, 0, 0, 0, 2 * step[i]
        ) != 0)
        return -1;
    end
    return 0;
  endfunction

  virtual function void check_plan();
    if (chans[0].n_p_inter == 0) env.fail("plan: the P frame holds no coded inter MB");
    if (chans[0].n_b_skip + chans[0].n_b_direct == 0)
      env.fail("plan: the B frame holds no skipped or direct MB");
  endfunction

  // Stamps the first AW transfer into each frame's reconstructed luma (one 256-byte tile per MB).
  virtual task automatic background();
    chan_t c = chans[0];
    while (!done && !expired) begin
      @(posedge env.axi_vif.aclk);
      if (env.axi_vif.awvalid !== 1'b1 || env.axi_vif.awready !== 1'b1) continue;
      for (int i = 0; i < Frames; i++) begin
        addr_t lo = c.descs[i].rec_y;
        addr_t a = addr_t'(env.axi_vif.awaddr);
        int    mbs = c.frame_mbs[i];
        if (a >= lo && a < lo + addr_t'(256 * mbs)) begin
          int m = int'((a - lo) / 256);
          if (!tile_cycle[i].exists(m)) tile_cycle[i][m] = env.vif.core_cycle;
        end
      end
    end
  endtask

  virtual function void check_end();
    chan_t c = chans[0];
    string tn           [Frames] = '{"I", "P", "B"};
    for (int i = 0; i < Frames; i++) begin
      longint unsigned s                  [$];
      longint unsigned tc                 [int] = tile_cycle[i];
      int              n = c.frame_mbs[i];
      real             v;
      string           verdict;
      foreach (tc[m]) s.push_back(tc[m]);
      if (s.size() != n) begin
        env.fail($sformatf("frame %0d (%s): %0d of %0d luma tile writes seen", i, tn[i], s.size(), n
                 ));
        continue;
      end
      s.sort();
      v       = real'(s[3*n/4] - s[n/4]) / real'(n / 2);
      verdict = v <= real'(TargetCyclesPerMb) ? "met" : "MISSED";
      $display(
        "%s: FIGURE frame %0d (%s): %0.1f core cycles per MB (%s, read latency %0d AXI cycles), %s %s",
        name, i, tn[i], v, "middle half of the MBs' luma tile writes", ReadLatency,
        "target at most 240:", verdict);
      if (v > real'(TargetCyclesPerMb))
        env.fail($sformatf(
                 "frame %0d (%s): %0.1f core cycles per MB at a %0d-cycle read latency, %s",
                 i,
                 tn[i],
                 v,
                 ReadLatency,
                 "above the target of 240"
                 ));
    end
  endfunction

endclass
