// fv_venc_enc_qp_test: intra modes and QP range of one channel (doc/testplan.rst, top-level
// function: fv_venc_enc_qp_multicam; doc/algorithms-coding.rst, intra prediction and mode
// decision, quantization). Channel 0, best-effort, one-row slices, fixed-QP rate control with the
// descriptor QP (QP_OVR) per frame, 64x64: smooth ramps made by ffmpeg's geq filter (the
// content where Intra16x16 prediction wins) as an IDR frame at QP 40 and a P frame at QP 34,
// then ffmpeg's testsrc2 (moving detail) as an IDR frame at QP 4 and a P frame at QP 16. The
// plan must hold Intra16x16 MBs and MBs in the QP bands 0-9, 10-19, 30-39 and 40-51 of the
// covergroup cg_mb (counted from the model's decisions). The checks are the base's: ring bytes,
// status areas, reconstructions and the ffmpeg decode against the reference model.
class fv_venc_enc_qp_test #(
  int DATA_W     = 128,
  int ADDR_W     = 40,
  int ID_W       = 4,
  int MAX_RD_OUT = 32,
  int MAX_WR_OUT = 16
) extends fv_venc_enc_test #(DATA_W, ADDR_W, ID_W, MAX_RD_OUT, MAX_WR_OUT);

  localparam int Frames = 4;
  // MB row 0 a horizontal ramp, row 1 a vertical ramp, row 2 flat, row 3 a diagonal ramp: the
  // content of the vertical, horizontal, DC and plane Intra16x16 modes.
  localparam string Ramps = {
    "format=yuv420p,geq=lum=if(lt(Y\\,16)\\,2*X+40\\,if(lt(Y\\,32)\\,4*Y\\,",
    "if(lt(Y\\,48)\\,128\\,X+Y+40))):cb=128:cr=128"
  };

  int n_i16;  // Intra16x16 MBs of the plan
  int n_band                               [5];  // MBs per QP band: 0-9, 10-19, 20-29, 30-39, 40-51

  function new(virtual tb_fv_venc_top_if vif,
               virtual fv_axi_if #(
                 .DATA_W(DATA_W),
                 .ADDR_W(ADDR_W),
                 .ID_W  (ID_W)
               ) axi_vif,
               virtual fv_apb_if apb_vif, fv_venc_top_cfg cfg, string test_name);
    super.new(vif, axi_vif, apb_vif, cfg, test_name);
    n_i16 = 0;
    foreach (n_band[i]) n_band[i] = 0;
  endfunction

  // Counts the Intra16x16 MBs and the QP bands of the frame the model has just coded.
  function void count_frame(chan_t c, int w, int h);
    int w_mb = w / 16;
    int h_mb = h / 16;
    for (int a = 0; a < w_mb * h_mb; a++) begin
      int qp = c.mb_field(a, fvm_dpi_pkg::FVM_MBF_QP, 0);
      if (c.mb_field(a, fvm_dpi_pkg::FVM_MBF_MBK, 0) == int'(fv_env_pkg::FV_MBK_I16)) n_i16++;
      if (qp >= 0 && qp <= 51) n_band[qp < 40 ? qp / 10 : 4]++;
    end
  endfunction

  virtual function int plan();
    chan_t c = add_chan(0, 1'b0);
    int    w = 64;
    int    h = 64;
    string src                   [Frames] = '{"color", "color", "testsrc2", "testsrc2"};
    string flt                   [Frames] = '{Ramps, Ramps, "", ""};
    int    qp                    [Frames] = '{40, 34, 4, 16};
    c.model_setup();
    for (int i = 0; i < Frames; i++) begin
      fv_env_pkg::fv_env_frame  f = lavfi_frame(src[i], w, h, 2, i % 2, flt[i]);
      fv_env_pkg::fv_env_layout lay;
      bit                       idr = (i % 2) == 0;
      if (f == null) return -1;
      lay = new(1'b1, w, h, w, w, 0, 0, w, h, c.src_base(i));
      if (c.add_frame(
          f,
          lay,
          idr ? fv_env_pkg::FV_DSC_TYPE_I : fv_env_pkg::FV_DSC_TYPE_P,
          idr,
          fv_env_pkg::FV_DSC_SLICE_ROW,
          1'b1,
          qp[i]
        ) != 0)
        return -1;
      count_frame(c, w, h);
    end
    return 0;
  endfunction

  virtual function void check_plan();
    if (n_i16 == 0) env.fail("plan: no Intra16x16 MB");
    foreach (n_band[i]) begin
      if (n_band[i] == 0 && i != 2) env.fail($sformatf("plan: no MB in QP band %0d", i));
    end
  endfunction

endclass
