// fv_venc_enc_axi_test: encoding under random AXI latency, cross-ID reordering and backpressure
// (doc/testplan.rst, top-level function: fv_venc_enc_axi_random_multicam, _sensor). The memory
// model answers after 0 to 400 AXI cycles, reorders responses across IDs, interleaves read data,
// leaves gaps in the R and B beats and holds each READY high in half of the cycles; beside that, a
// stall process holds one of AWREADY, WREADY and ARREADY low for 1 to 50 cycles at random
// intervals. Two channels code at once (channel 0 best-effort, the last channel real-time), three
// frames each (IDR, P, P) of ffmpeg's testsrc2 and smptebars with noise, 64x48 at multi-camera and
// 48x32 at sensor-node, one-row and one-group slices.
class fv_venc_enc_axi_test #(
  int DATA_W     = 128,
  int ADDR_W     = 40,
  int ID_W       = 4,
  int MAX_RD_OUT = 32,
  int MAX_WR_OUT = 16
) extends fv_venc_enc_test #(DATA_W, ADDR_W, ID_W, MAX_RD_OUT, MAX_WR_OUT);

  localparam int Frames = 3;
  localparam int unsigned StallMax = 50;  // AXI cycles of one READY stall
  localparam int unsigned GapMax = 200;  // AXI cycles between stalls

  int unsigned n_stalls;

  function new(virtual tb_fv_venc_top_if vif,
               virtual fv_axi_if #(
                 .DATA_W(DATA_W),
                 .ADDR_W(ADDR_W),
                 .ID_W  (ID_W)
               ) axi_vif,
               virtual fv_apb_if apb_vif, fv_venc_top_cfg cfg, string test_name);
    super.new(vif, axi_vif, apb_vif, cfg, test_name);
    n_stalls      = 0;
    // Latency up to 400 cycles: a larger watchdog budget per MB
    cycles_per_mb = 4000;
  endfunction

  virtual function int plan();
    bit    mc = env.cfg.num_ch > 2;
    int    w = mc ? 64 : 48;
    int    h = mc ? 48 : 32;
    chan_t c0 = add_chan(0, 1'b0);
    chan_t c1 = add_chan(int'(env.cfg.num_ch) - 1, 1'b1);
    int    cp;
    env.mem_cfg.rd_lat_min     = 0;
    env.mem_cfg.rd_lat_max     = 400;
    env.mem_cfg.wr_lat_min     = 0;
    env.mem_cfg.wr_lat_max     = 400;
    env.mem_cfg.arready_pct    = 50;
    env.mem_cfg.awready_pct    = 50;
    env.mem_cfg.wready_pct     = 50;
    env.mem_cfg.rvalid_gap_pct = 30;
    env.mem_cfg.bvalid_gap_pct = 30;
    env.mem_cfg.reorder        = 1'b1;
    env.mem_cfg.interleave     = 1'b1;
    c0.model_setup();
    c1.model_setup();
    if (add_ipp(
        c0, "testsrc2", Frames, 1'b1, w, h, w, w, 0, 0, w, h, fv_env_pkg::FV_DSC_SLICE_ROW
      ) != 0)
      return -1;
    // I420 on the real-time channel, chroma pitch the half width rounded up to 16
    cp = (w / 2 + 15) / 16 * 16;
    return add_ipp(
      c1,
      "smptebars",
      Frames,
      1'b0,
      w,
      h,
      w,
      cp,
      0,
      0,
      w,
      h,
      fv_env_pkg::FV_DSC_SLICE_GROUP,
      "noise=alls=20:allf=t"
    );
  endfunction

  // READY stalls: one of the three READYs at 0 for 1 to StallMax AXI cycles, then the random
  // 50 percent again.
  virtual task automatic background();
    while (!done) begin
      int unsigned which = $urandom_range(2);
      int unsigned len = $urandom_range(StallMax, 1);
      repeat ($urandom_range(GapMax)) @(posedge env.axi_vif.aclk);
      if (done) break;
      case (which)
        0:       env.mem_cfg.arready_pct = 0;
        1:       env.mem_cfg.awready_pct = 0;
        default: env.mem_cfg.wready_pct = 0;
      endcase
      repeat (len) @(posedge env.axi_vif.aclk);
      env.mem_cfg.arready_pct = 50;
      env.mem_cfg.awready_pct = 50;
      env.mem_cfg.wready_pct  = 50;
      n_stalls++;
    end
  endtask

  virtual function void check_end();
    $display("%s: %0d READY stalls of up to %0d AXI cycles", name, n_stalls, StallMax);
    if (n_stalls == 0) env.fail("no READY stall was applied");
  endfunction

endclass
