// fv_venc_enc_pan_test: panning content whose predictors point outside the belt and outside the
// frame (doc/testplan.rst, top-level function: fv_venc_enc_pan_multicam, fv_venc_enc_pan_sensor;
// race "a predictor pointing outside the belt or frame"; doc/algorithms-me.rst, search center;
// doc/belt.rst, search-center clamp). The project's moving texture pans on two channels, three
// frames each (IDR, P, P), one-row slices, 96x48 at multi-camera and 64x48 at sensor-node. Channel
// 0: motion vectors of (+20, +24) pixels at multi-camera and (+20, +2) at sensor-node: the left
// neighbours of right-column MBs reach more than one MB past those MBs' frame bound, so their
// centers are clamped by the frame. Channel 1: vectors of (-48, -8) at multi-camera, beyond the
// belt's CLAMP_X of 40 pixels, and (+12, +4) at sensor-node, whose belt allows no vertical center
// offset. The plan must hold centers clamped by the frame and by the belt (counted from the model's
// decisions; the motion values were chosen from them).
class fv_venc_enc_pan_test #(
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
    bit mc = env.cfg.num_ch > 2;
    int w = mc ? 96 : 64;
    int h = 48;
    // Motion vectors of the texture in pixels per frame, per channel: x0, y0, x1, y1
    int mv                      [4];
    if (mc) mv = '{20, 24, -48, -8};
    else mv = '{20, 2, 12, 4};
    for (int k = 0; k < 2; k++) begin
      chan_t c = add_chan(k, k == 1);
      fv_env_pkg::fv_env_texture t = new(
        unsigned'(31 + k), fv_env_pkg::FV_TEX_PAN, mv[2*k], mv[2*k+1]
      );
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
    end
    return 0;
  endfunction

  virtual function void check_plan();
    int by_frame = 0;
    int by_belt = 0;
    foreach (chans[k]) begin
      foreach (chans[k].n_clamp[s]) begin
        if (s.substr(0, 4) == "frame") by_frame += chans[k].n_clamp[s];
        else by_belt += chans[k].n_clamp[s];
      end
    end
    if (by_frame == 0) env.fail("plan: no search center is clamped by the frame");
    if (by_belt == 0) env.fail("plan: no search center is clamped by the belt");
  endfunction

endclass
