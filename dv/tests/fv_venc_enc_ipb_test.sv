// fv_venc_enc_ipb_test: non-reference B frames (doc/testplan.rst, top-level function:
// fv_venc_enc_ipb_<config> and fv_venc_enc_ipb_mix_<config>). Each channel codes five frames in
// the order I P B B P, each B after both its references: display positions 0, 3, 1, 2, 4 (POC
// twice the display position), so that the B frames take the IDR frame as L0 and the first P
// frame as L1 and the last P frame refers to the first. Content (content()): the project's
// moving texture with a rectangle of a second texture moving its own way, a fade and temporal
// noise inside it; NV12 with the stride equal to the width; fixed-QP rate control (QP_I 28, QP_P
// 30, QP_B 32). ipb: channel 0, best-effort, one-row slices, background panning 3 pixels left and
// 2 up per displayed frame (64x48 at multi-camera, 48x32 at sensor-node). ipb_mix: channel 0
// best-effort and the last channel real-time at once, the background moving right and down on
// the first and left and up on the second (multi-camera (+5, +6) and (-4, -7) pixels per frame,
// sensor-node (+3, +2) and (-3, -2)), 32x80 (two groups: the second group's belts follow the first
// group's average vertical motion), one-row and group slices on the best-effort channel,
// whole-frame, group and one-row slices on the real-time one, and the memory model's random
// latency (0 to 300 AXI cycles), cross-ID reordering, interleaving and READY back-pressure. The
// plan must hold, from the model's decisions, skipped or direct B MBs (spatial direct from the L1
// reference's colocated data), coded B MBs and bi-predicted partitions. Beside the base's checks
// (ring bytes, status areas, reconstructions, the ffmpeg decode in display order, against the
// model) the belt tops of sch's group-start events are compared with the model's (check_belt); at
// least one must be. The groups whose belt offset (d16) is not 0 are counted and printed: none in
// these frame sizes (the average leaves out the last 32 MBs of the previous group at multi-camera
// and 8 at sensor-node, and the belt tops of small frames are clamped to the frame).
class fv_venc_enc_ipb_test #(
  int DATA_W     = 128,
  int ADDR_W     = 40,
  int ID_W       = 4,
  int MAX_RD_OUT = 32,
  int MAX_WR_OUT = 16
) extends fv_venc_enc_test #(DATA_W, ADDR_W, ID_W, MAX_RD_OUT, MAX_WR_OUT);

  localparam int Frames = 5;

  // Display position and type of frame i in coding order
  static function int disp(int i);
    int d[Frames] = '{0, 3, 1, 2, 4};
    return d[i];
  endfunction

  static function int ftype(int i);
    if (i == 0) return fv_env_pkg::FV_DSC_TYPE_I;
    return (i == 1 || i == Frames - 1) ? fv_env_pkg::FV_DSC_TYPE_P : fv_env_pkg::FV_DSC_TYPE_B;
  endfunction

  bit mix;
  // Content (content()): object motion, fade and noise; plusargs +fv_ipb_ox=, +fv_ipb_oy=,
  // +fv_ipb_fade= and +fv_ipb_noise= override them
  int ox;
  int oy;
  int fade;
  int noise;

  function new(virtual tb_fv_venc_top_if vif,
               virtual fv_axi_if #(
                 .DATA_W(DATA_W),
                 .ADDR_W(ADDR_W),
                 .ID_W  (ID_W)
               ) axi_vif,
               virtual fv_apb_if apb_vif, fv_venc_top_cfg cfg, string test_name, bit two_chan);
    super.new(vif, axi_vif, apb_vif, cfg, test_name);
    mix        = two_chan;
    check_belt = 1'b1;
    // Latency up to 300 cycles in ipb_mix: a larger watchdog budget per MB
    if (mix) cycles_per_mb = 4000;
    ox    = cfg.num_ch > 2 ? -6 : -2;
    oy    = cfg.num_ch > 2 ? 4 : 1;
    fade  = 3;
    noise = 3;
    void'($value$plusargs("fv_ipb_ox=%d", ox));
    void'($value$plusargs("fv_ipb_oy=%d", oy));
    void'($value$plusargs("fv_ipb_fade=%d", fade));
    void'($value$plusargs("fv_ipb_noise=%d", noise));
  endfunction

  // Content of displayed frame t: the background texture (seed, moving (mx, my) pixels per
  // frame) with a rectangle of a second texture moving (ox, oy), from luma (8, 8) to
  // (w / 2 + 8, h / 2 + 8): its edges lie across the middle of MBs (where 16x8, 8x16 and 8x8
  // partitions fit the motion) and the MBs right of and below it show the background alone (B_Skip
  // and direct MBs). Inside the rectangle a luma fade of fade per frame and temporal noise of
  // +-noise make the average of both references predict better than either.
  function fv_env_pkg::fv_env_frame content(int seed, int mx, int my, int t, int w, int h);
    fv_env_pkg::fv_env_texture bg = new(unsigned'(seed), fv_env_pkg::FV_TEX_PAN, mx, my);
    fv_env_pkg::fv_env_texture ob = new(unsigned'(seed + 100), fv_env_pkg::FV_TEX_PAN, ox, oy);
    fv_env_pkg::fv_env_frame   f = bg.frame(t, w, h);
    fv_env_pkg::fv_env_frame   o = ob.frame(t, w, h);
    for (int p = 0; p < 3; p++) begin
      int s = p == 0 ? 1 : 2;
      for (int yy = 8 / s; yy < (h / 2 + 8) / s; yy++) begin
        for (int x = 8 / s; x < (w / 2 + 8) / s; x++) begin
          int v = int'(o.get(p, x, yy));
          int unsigned r = fv_env_pkg::fv_env_texture::hash32(
            unsigned'(seed) * 32'h9E3779B1 ^ unsigned'(t) * 32'h85EBCA77 ^ unsigned'(yy * w + x)
          );
          if (p == 0) v += fade * t + int'(r % unsigned'(2 * noise + 1)) - noise;
          f.set(p, x, yy, 8'(v < 0 ? 0 : (v > 255 ? 255 : v)));
        end
      end
    end
    return f;
  endfunction

  // The five frames of channel c: texture seed, motion (mx, my) pixels per displayed frame,
  // w x h pixels, descriptor SLICE_H per frame in coding order.
  function int add_ipbbp(chan_t c, int seed, int mx, int my, int w, int h, int slice_h[Frames]);
    c.model_setup();
    for (int i = 0; i < Frames; i++) begin
      fv_env_pkg::fv_env_frame  f = content(seed, mx, my, disp(i), w, h);
      fv_env_pkg::fv_env_layout lay = new(1'b1, w, h, w, w, 0, 0, w, h, c.src_base(i));
      if (c.add_frame(f, lay, ftype(i), i == 0, slice_h[i], 1'b0, 0, 0, 0, 0, 2 * disp(i)) != 0)
        return -1;
    end
    return 0;
  endfunction

  virtual function int plan();
    bit mc = env.cfg.num_ch > 2;
    int row                     [Frames] = '{default: fv_env_pkg::FV_DSC_SLICE_ROW};
    if (!mix) return add_ipbbp(add_chan(0, 1'b0), 3, 3, 2, mc ? 64 : 48, mc ? 48 : 32, row);
    env.mem_cfg.rd_lat_min     = 0;
    env.mem_cfg.rd_lat_max     = 300;
    env.mem_cfg.wr_lat_min     = 0;
    env.mem_cfg.wr_lat_max     = 300;
    env.mem_cfg.arready_pct    = 60;
    env.mem_cfg.awready_pct    = 60;
    env.mem_cfg.wready_pct     = 60;
    env.mem_cfg.rvalid_gap_pct = 30;
    env.mem_cfg.bvalid_gap_pct = 30;
    env.mem_cfg.reorder        = 1'b1;
    env.mem_cfg.interleave     = 1'b1;
    begin
      int w = 32;
      int h = 80;
      int s0[Frames] = '{
        fv_env_pkg::FV_DSC_SLICE_ROW,
        fv_env_pkg::FV_DSC_SLICE_GROUP,
        fv_env_pkg::FV_DSC_SLICE_ROW,
        fv_env_pkg::FV_DSC_SLICE_GROUP,
        fv_env_pkg::FV_DSC_SLICE_ROW
      };
      int s1[Frames] = '{
        fv_env_pkg::FV_DSC_SLICE_FRAME,
        fv_env_pkg::FV_DSC_SLICE_GROUP,
        fv_env_pkg::FV_DSC_SLICE_FRAME,
        fv_env_pkg::FV_DSC_SLICE_ROW,
        fv_env_pkg::FV_DSC_SLICE_FRAME
      };
      chan_t c0 = add_chan(0, 1'b0);
      chan_t c1 = add_chan(int'(env.cfg.num_ch) - 1, 1'b1);
      if (add_ipbbp(c0, 41, mc ? 5 : 3, mc ? 6 : 2, w, h, s0) != 0) return -1;
      return add_ipbbp(c1, 42, mc ? -4 : -3, mc ? -7 : -2, w, h, s1);
    end
  endfunction

  virtual function void check_plan();
    int d16 = 0;
    foreach (chans[k]) begin
      chan_t c = chans[k];
      if (c.n_b_skip + c.n_b_direct == 0)
        env.fail($sformatf("plan: channel %0d: the B frames hold no skipped or direct MB", c.ch));
      if (c.n_b_inter == 0)
        env.fail($sformatf("plan: channel %0d: the B frames hold no coded inter MB", c.ch));
      if (c.n_b_bi == 0)
        env.fail($sformatf("plan: channel %0d: the B frames hold no bi-predicted partition", c.ch));
      d16 += c.n_d16_nonzero;
    end
    $display("%s: %0d groups of P and B lists with a belt offset (d16) other than 0", name, d16);
  endfunction

  virtual function void check_end();
    foreach (chans[k]) begin
      $display("%s: channel %0d: %0d belt tops of group-start events compared with the model",
               name, chans[k].ch, chans[k].n_bt_checked);
      if (chans[k].n_bt_checked == 0)
        env.fail($sformatf("channel %0d: no belt top compared", chans[k].ch));
    end
  endfunction

endclass
