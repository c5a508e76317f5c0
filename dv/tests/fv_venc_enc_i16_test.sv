// fv_venc_enc_i16_test: Intra16x16 vertical and plane prediction (doc/testplan.rst, top-level
// function: fv_venc_enc_i16_multicam; cover points cg_i16.cp_mode.vertical and plane). One IDR
// frame of 32x64 on channel 0, best-effort, one group slice (one-row slices leave the MB above
// unavailable, where neither mode can be chosen), fixed QP 28, content made for the two
// modes: luma rows 0 to 31 a plane 20 + 3x + 2y (the MB at (1, 1) has a plane above and left of
// it, which Intra16x16 plane predicts exactly), rows 32 to 63 vertical stripes of hashed column
// values (the MBs of the last MB row have the same stripes above them, which Intra16x16 vertical
// predicts exactly); chroma flat at 128. The plan must hold Intra16x16 MBs of both modes (from
// the model's decisions). The checks are the base's: ring bytes, status area, reconstruction and
// the ffmpeg decode against the reference model.
class fv_venc_enc_i16_test #(
  int DATA_W     = 128,
  int ADDR_W     = 40,
  int ID_W       = 4,
  int MAX_RD_OUT = 32,
  int MAX_WR_OUT = 16
) extends fv_venc_enc_test #(DATA_W, ADDR_W, ID_W, MAX_RD_OUT, MAX_WR_OUT);

  localparam int W = 32;
  localparam int H = 64;

  int n_vertical;
  int n_plane;

  function new(virtual tb_fv_venc_top_if vif,
               virtual fv_axi_if #(
                 .DATA_W(DATA_W),
                 .ADDR_W(ADDR_W),
                 .ID_W  (ID_W)
               ) axi_vif,
               virtual fv_apb_if apb_vif, fv_venc_top_cfg cfg, string test_name);
    super.new(vif, axi_vif, apb_vif, cfg, test_name);
    n_vertical = 0;
    n_plane    = 0;
  endfunction

  virtual function int plan();
    chan_t                    c = add_chan(0, 1'b0);
    fv_env_pkg::fv_env_frame  f = new(W, H);
    fv_env_pkg::fv_env_layout lay = new(1'b1, W, H, W, W, 0, 0, W, H, c.src_base(0));
    for (int yy = 0; yy < H; yy++) begin
      for (int x = 0; x < W; x++) begin
        int v = 20 + 3 * x + 2 * yy;
        if (yy >= H / 2) v = 40 + int'(fv_env_pkg::fv_env_texture::hash32(unsigned'(x)) % 160);
        f.set(0, x, yy, 8'(v));
      end
    end
    for (int p = 1; p < 3; p++)
    for (int yy = 0; yy < H / 2; yy++) for (int x = 0; x < W / 2; x++) f.set(p, x, yy, 8'd128);
    c.model_setup();
    if (c.add_frame(f, lay, fv_env_pkg::FV_DSC_TYPE_I, 1'b1, fv_env_pkg::FV_DSC_SLICE_GROUP) != 0)
      return -1;
    for (int a = 0; a < (W / 16) * (H / 16); a++) begin
      if (c.mb_field(a, fvm_dpi_pkg::FVM_MBF_MBK, 0) != int'(fv_env_pkg::FV_MBK_I16)) continue;
      case (c.mb_field(
        a, fvm_dpi_pkg::FVM_MBF_I16M, 0
      ))
        0:       n_vertical++;
        3:       n_plane++;
        default: ;
      endcase
    end
    return 0;
  endfunction

  virtual function void check_plan();
    $display("%s: %0d Intra16x16 vertical and %0d plane MBs in the plan", name, n_vertical,
             n_plane);
    if (n_vertical == 0) env.fail("plan: no Intra16x16 vertical MB");
    if (n_plane == 0) env.fail("plan: no Intra16x16 plane MB");
  endfunction

endclass
