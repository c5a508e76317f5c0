// fv_venc_enc_src_test: NV12 or I420 input with line pitches larger than the width
// (doc/testplan.rst, top-level function: fv_venc_enc_src_nv12_multicam,
// fv_venc_enc_src_i420_multicam; doc/formats.rst, source picture). Three frames (IDR, P, P) of
// ffmpeg's mandelbrot, 64x48, on channel 2 (NV12: best-effort, luma pitch 96, chroma pitch 112,
// one-group slices through the channel default CH_STREAM.SLICE_H, descriptor SLICE_H 3) or channel
// 3 (I420: real-time, luma pitch 80, chroma pitch 48, one-row slices). Only the frame's samples are
// written: the line padding stays unwritten memory.
class fv_venc_enc_src_test #(
  int DATA_W     = 128,
  int ADDR_W     = 40,
  int ID_W       = 4,
  int MAX_RD_OUT = 32,
  int MAX_WR_OUT = 16
) extends fv_venc_enc_test #(DATA_W, ADDR_W, ID_W, MAX_RD_OUT, MAX_WR_OUT);

  localparam int Frames = 3;
  localparam int W = 64;
  localparam int H = 48;

  bit nv12;

  function new(virtual tb_fv_venc_top_if vif,
               virtual fv_axi_if #(
                 .DATA_W(DATA_W),
                 .ADDR_W(ADDR_W),
                 .ID_W  (ID_W)
               ) axi_vif,
               virtual fv_apb_if apb_vif, fv_venc_top_cfg cfg, string test_name, bit is_nv12);
    super.new(vif, axi_vif, apb_vif, cfg, test_name);
    nv12 = is_nv12;
  endfunction

  virtual function int plan();
    chan_t c;
    int    ch = nv12 ? 2 : 3;
    if (ch >= int'(env.cfg.num_ch)) ch = int'(env.cfg.num_ch) - 1;
    c = add_chan(ch, !nv12);
    if (nv12) begin
      c.ch_slice_h = fv_env_pkg::FV_DSC_SLICE_GROUP;
      c.model_setup();
      return add_ipp(
        c, "mandelbrot", Frames, 1'b1, W, H, 96, 112, 0, 0, W, H, fv_env_pkg::FV_DSC_SLICE_DEFAULT
      );
    end
    c.model_setup();
    return add_ipp(
      c, "mandelbrot", Frames, 1'b0, W, H, 80, 48, 0, 0, W, H, fv_env_pkg::FV_DSC_SLICE_ROW
    );
  endfunction

  virtual function void check_plan();
    foreach (chans[k]) begin
      foreach (chans[k].descs[i]) begin
        if (chans[k].descs[i].y_stride <= chans[k].descs[i].crop_w ||
            chans[k].descs[i].c_stride <= (nv12 ? 2 : 1) * chans[k].descs[i].crop_w / 2)
          env.fail($sformatf(
                   "channel %0d frame %0d: a pitch is not larger than the line", chans[k].ch, i));
        if (chans[k].descs[i].i420 == nv12)
          env.fail($sformatf("channel %0d frame %0d: wrong source format", chans[k].ch, i));
      end
    end
  endfunction

endclass
