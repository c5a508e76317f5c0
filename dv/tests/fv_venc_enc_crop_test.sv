// fv_venc_enc_crop_test: a picture size that is not a multiple of 16 (doc/testplan.rst, top-level
// function: fv_venc_enc_crop_multicam, fv_venc_enc_crop_sensor; doc/formats.rst, source picture:
// edge replication beyond the crop and frame_cropping_flag). Channel 0 (multi-camera) or 1
// (sensor-node), real-time, one-row slices; three frames (IDR, P, P) of the project's moving
// texture (panning 3 pixels right and 1 down per frame) of 84x52 pixels placed as I420 with pitches
// 96 and 48, cropped to 58x38 at (6, 4): W_mb 4, H_mb 3, padding on the right and bottom. The
// decoded stream must have the cropped size (the scoreboard compares the crop).
class fv_venc_enc_crop_test #(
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
    chan_t                     c = add_chan(env.cfg.num_ch > 2 ? 0 : 1, 1'b1);
    fv_env_pkg::fv_env_texture t = new(21, fv_env_pkg::FV_TEX_PAN, -3, -1);
    c.model_setup();
    for (int i = 0; i < Frames; i++) begin
      fv_env_pkg::fv_env_frame  f = t.frame(i, 84, 52);
      fv_env_pkg::fv_env_layout lay = new(1'b0, 84, 52, 96, 48, 6, 4, 58, 38, c.src_base(i));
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
    foreach (chans[k])
    foreach (chans[k].descs[i])
    if (chans[k].descs[i].crop_w % 16 == 0 || chans[k].descs[i].crop_h % 16 == 0)
      env.fail("the crop size is a multiple of 16");
  endfunction

endclass
