// fv_venc_enc_dbf_pic_test: boundary strength of B frames whose two lists name one picture
// (doc/testplan.rst, top-level function: fv_venc_enc_dbf_pic_<config>; doc/algorithms-coding.rst,
// deblocking). Channel 0 (best-effort, one-row slices, fixed QP) codes 64x48 frames: an IDR frame
// with POC 0, then B frames with POC 2, 4 and 6, each after the IDR frame only, so that every B
// descriptor names the IDR frame's buffers as L0 (L0_Y, L0_C, L0_COL) and as L1 (L1_Y, L1_C,
// L1_COL), the only B frame a decoder can build with one picture in its buffer. Content: the
// moving texture of fv_venc_enc_ipb_test (texture seed 2, background moving (2, -1) pixels per
// displayed frame, a rectangle of a second texture moving its own way, no fade and no noise),
// on which the B MBs choose L0 and L1 of the same picture side by side with MVs a
// quarter sample or so apart (as the model codes it). From the model's MB data of each B
// frame the test counts the luma edge segments that the standard filters with bS 0 and that a
// comparison by list would filter with bS 1: a block predicted from L0 only beside a block
// predicted from L1 only, neither intra nor with coefficients, MVs less than 4 quarter samples
// apart in both components; the count is printed and the test fails when it is 0. It also
// counts, and prints, the segments between two bi-predicted blocks (all four MVs on the one
// picture). The base's checks compare every ring byte, status area and reconstruction with the
// model and ffmpeg's decode with the reconstructions. Plusargs +fv_dbfpic_seed=, +fv_dbfpic_mx=,
// +fv_dbfpic_my=, +fv_ipb_fade= and +fv_ipb_noise= override the texture seed, the background
// motion, the fade and the noise.
class fv_venc_enc_dbf_pic_test #(
  int DATA_W     = 128,
  int ADDR_W     = 40,
  int ID_W       = 4,
  int MAX_RD_OUT = 32,
  int MAX_WR_OUT = 16
) extends fv_venc_enc_ipb_test #(DATA_W, ADDR_W, ID_W, MAX_RD_OUT, MAX_WR_OUT);

  localparam int NumFrames = 4;
  localparam int FrameW = 64;
  localparam int FrameH = 48;
  localparam int MaxNotes = 8;  // segments printed one by one

  int seed;
  int mx;
  int my;
  int n_l0_l1;  // L0-only beside L1-only, MV difference under 4, no coefficients, not intra
  int n_bi_bi;  // two bi-predicted blocks, no coefficients, not intra
  int n_same_desc;  // B descriptors with L0 and L1 on the IDR frame's buffers

  function new(virtual tb_fv_venc_top_if vif,
               virtual fv_axi_if #(
                 .DATA_W(DATA_W),
                 .ADDR_W(ADDR_W),
                 .ID_W  (ID_W)
               ) axi_vif,
               virtual fv_apb_if apb_vif, fv_venc_top_cfg cfg, string test_name);
    super.new(vif, axi_vif, apb_vif, cfg, test_name, 1'b0);
    seed        = 2;
    mx          = 2;
    my          = -1;
    fade        = 0;
    noise       = 0;
    n_l0_l1     = 0;
    n_bi_bi     = 0;
    n_same_desc = 0;
    void'($value$plusargs("fv_dbfpic_seed=%d", seed));
    void'($value$plusargs("fv_dbfpic_mx=%d", mx));
    void'($value$plusargs("fv_dbfpic_my=%d", my));
    void'($value$plusargs("fv_ipb_fade=%d", fade));
    void'($value$plusargs("fv_ipb_noise=%d", noise));
  endfunction

  // luma4x4BlkIdx of the 4x4 block at column bx, row by (0..3) of an MB
  static function int blk_idx(int bx, int by);
    return 8 * (by / 2) + 4 * (bx / 2) + 2 * (by % 2) + (bx % 2);
  endfunction

  // Motion of the 4x4 block (bx, by) of raster MB a in the model's frame just coded: uses[l]
  // (list l predicts it), mv[l]; intra and nz (nonzero luma coefficients)
  function void blk_motion(chan_t c, int a, int bx, int by, output bit intra, output bit nz,
                           output bit uses[2], output int mvx[2], output int mvy[2]);
    int q = 2 * (by / 2) + (bx / 2);
    int k = c.mb_field(a, fvm_dpi_pkg::FVM_MBF_MBK, 0);
    intra = k < int'(fv_env_pkg::FV_MBK_P_SKIP);
    nz    = c.mb_field(a, fvm_dpi_pkg::FVM_MBF_NNZ, blk_idx(bx, by)) > 0;
    for (int l = 0; l < 2; l++) begin
      uses[l] = !intra && c.mb_field(a, fvm_dpi_pkg::FVM_MBF_REF, 2 * q + l) >= 0;
      mvx[l]  = c.mb_field(a, fvm_dpi_pkg::FVM_MBF_MVX, 2 * q + l);
      mvy[l]  = c.mb_field(a, fvm_dpi_pkg::FVM_MBF_MVY, 2 * q + l);
    end
  endfunction

  static function bit near(int ax, int ay, int bx, int by);
    return (ax - bx < 4) && (bx - ax < 4) && (ay - by < 4) && (by - ay < 4);
  endfunction

  // One luma edge segment between block p (bxp, byp of MB ap) and block q (bxq, byq of MB aq)
  function void segment(chan_t c, int k, int ap, int bxp, int byp, int aq, int bxq, int byq,
                        string where);
    bit intra_p;
    bit intra_q;
    bit nz_p;
    bit nz_q;
    bit use_p   [2];
    bit use_q   [2];
    int mvx_p   [2];
    int mvy_p   [2];
    int mvx_q   [2];
    int mvy_q   [2];
    blk_motion(c, ap, bxp, byp, intra_p, nz_p, use_p, mvx_p, mvy_p);
    blk_motion(c, aq, bxq, byq, intra_q, nz_q, use_q, mvx_q, mvy_q);
    if (intra_p || intra_q || nz_p || nz_q) return;
    if (use_p[0] != use_p[1] && use_q[0] != use_q[1] && use_p[0] != use_q[0]) begin
      int lp = use_p[0] ? 0 : 1;
      int lq = 1 - lp;
      if (!near(mvx_p[lp], mvy_p[lp], mvx_q[lq], mvy_q[lq])) return;
      if (n_l0_l1 < MaxNotes)
        $display(
          "%s: frame %0d %s: L%0d-only block MV (%0d,%0d) beside L%0d-only block MV (%0d,%0d)",
          name,
          k,
          where,
          lp,
          mvx_p[lp],
          mvy_p[lp],
          lq,
          mvx_q[lq],
          mvy_q[lq]
        );
      n_l0_l1++;
    end else if (use_p[0] && use_p[1] && use_q[0] && use_q[1]) begin
      n_bi_bi++;
    end
  endfunction

  // Every luma edge segment of frame k (the model's frame just coded) where the two blocks may
  // differ in motion: the left and top MB edges and the internal edges between quadrants
  // (disable_deblocking_filter_idc 0: every edge inside the frame is filtered).
  function void count_segments(chan_t c, int k, int w_mb, int h_mb);
    for (int y = 0; y < h_mb; y++) begin
      for (int x = 0; x < w_mb; x++) begin
        int a = y * w_mb + x;
        for (int r = 0; r < 4; r++) begin
          if (x > 0)
            segment(c, k, a - 1, 3, r, a, 0, r, $sformatf("MB (%0d,%0d) left edge row %0d", x, y, r
                    ));
          segment(c, k, a, 1, r, a, 2, r, $sformatf("MB (%0d,%0d) edge x=8 row %0d", x, y, r));
          if (y > 0)
            segment(c, k, a - w_mb, r, 3, a, r, 0, $sformatf(
                    "MB (%0d,%0d) top edge column %0d", x, y, r));
          segment(c, k, a, r, 1, a, r, 2, $sformatf("MB (%0d,%0d) edge y=8 column %0d", x, y, r));
        end
      end
    end
  endfunction

  virtual function int plan();
    chan_t c = add_chan(0, 1'b0);
    c.model_setup();
    for (int i = 0; i < NumFrames; i++) begin
      fv_env_pkg::fv_env_frame f = content(seed, mx, my, i, FrameW, FrameH);
      fv_env_pkg::fv_env_layout lay = new(
        1'b1, FrameW, FrameH, FrameW, FrameW, 0, 0, FrameW, FrameH, c.src_base(i)
      );
      int ft = i == 0 ? fv_env_pkg::FV_DSC_TYPE_I : fv_env_pkg::FV_DSC_TYPE_B;
      if (c.add_frame(
          f, lay, ft, i == 0, fv_env_pkg::FV_DSC_SLICE_ROW, 1'b0, 0, 0, 0, 0, 2 * i
        ) != 0)
        return -1;
      if (i == 0) continue;
      begin
        fv_env_pkg::fv_env_desc d = c.descs[i];
        fv_env_pkg::fv_env_desc r = c.descs[0];
        if (d.l0_y == r.rec_y && d.l1_y == r.rec_y && d.l0_c == r.rec_c && d.l1_c == r.rec_c &&
            d.l0_col == r.rec_col && d.l1_col == r.rec_col && d.same_ref())
          n_same_desc++;
        count_segments(c, i, d.w_mb(), d.h_mb());
      end
    end
    return 0;
  endfunction

  virtual function void check_plan();
    $display("%s: %0d luma edge segments between an L0-only and an L1-only block of one %s", name,
             n_l0_l1, "picture with MVs less than 4 quarter samples apart (bS 0)");
    $display("%s: %0d luma edge segments between two bi-predicted blocks of one picture", name,
             n_bi_bi);
    if (n_same_desc != NumFrames - 1)
      env.fail($sformatf(
               "plan: %0d of %0d B descriptors name the IDR frame's buffers in both lists",
               n_same_desc,
               NumFrames - 1
               ));
    if (n_l0_l1 == 0)
      env.fail("plan: no edge between an L0-only and an L1-only block with close MVs");
  endfunction

endclass
