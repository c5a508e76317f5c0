// fv_venc_enc_ipp_test: IDR plus P frames of one channel (doc/testplan.rst, top-level function:
// fv_venc_enc_ipp_multicam, fv_venc_enc_ipp_sensor). Channel 0, best-effort, one-row slices; three
// frames of the project's moving texture panning 3 pixels left and 2 up per frame (64x48 at
// multi-camera, 48x32 at sensor-node), NV12 with the stride equal to the width; rate control in
// fixed-QP mode (QP_I 28, QP_P 30). The plan must hold coded inter MBs in the P frames (from the
// model's decisions). The checks are the base's: ring bytes, status areas, reconstructions and the
// ffmpeg decode against the reference model.
class fv_venc_enc_ipp_test #(
  int DATA_W     = 128,
  int ADDR_W     = 40,
  int ID_W       = 4,
  int MAX_RD_OUT = 32,
  int MAX_WR_OUT = 16
) extends fv_venc_enc_test #(DATA_W, ADDR_W, ID_W, MAX_RD_OUT, MAX_WR_OUT);

  localparam int Frames = 3;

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
    chan_t                     c = add_chan(0, 1'b0);
    int                        w = env.cfg.num_ch > 2 ? 64 : 48;
    int                        h = env.cfg.num_ch > 2 ? 48 : 32;
    fv_env_pkg::fv_env_texture t = new(3, fv_env_pkg::FV_TEX_PAN, 3, 2);
    c.model_setup();
    for (int i = 0; i < Frames; i++) begin
      fv_env_pkg::fv_env_frame  f = t.frame(i, w, h);
      fv_env_pkg::fv_env_layout lay = new(1'b1, w, h, w, w, 0, 0, w, h, c.src_base(i));
      if (c.add_frame(
          f,
          lay,
          i == 0 ? fv_env_pkg::FV_DSC_TYPE_I : fv_env_pkg::FV_DSC_TYPE_P,
          i == 0,
          fv_env_pkg::FV_DSC_SLICE_ROW
        ) != 0)
        return -1;
    end
    return 0;
  endfunction

  virtual function void check_plan();
    if (chans[0].n_p_inter == 0) env.fail("plan: the P frames hold no coded inter MB");
  endfunction

endclass
