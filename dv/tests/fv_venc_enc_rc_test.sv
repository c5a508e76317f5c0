// fv_venc_enc_rc_test: CBR, VBR and fixed QP at the top level (doc/testplan.rst, rate control:
// fv_venc_enc_rc_multicam). Three best-effort channels code eight frames each at 48x64 (one-group
// slices, so that later rows carry mb_qp_delta): an IDR frame and seven P frames, frames 0 to 3
// of ffmpeg's testsrc2 and frames 4 to 7 of mandelbrot (a scene change coded as a P frame).
// Channel 0 is CBR, channel 1 VBR, channel 2 fixed QP; the CBR and VBR channels share targets
// (P 160 bits per MB, I 640) and gain (six QP steps per frame of target bits,
// doc/algorithms-coding.rst, rate control), QP clamp 12 to 48 and DQP_ROW 2. The checks are the
// base's (every byte, status area and reconstruction against the model, ffmpeg's decode);
// beside them, from the model's row QPs and the rule of doc/algorithms-coding.rst computed here:
// the fixed-QP channel's rows all at RC_QP_I or RC_QP_P, the CBR and VBR rows inside the clamp,
// within DQP_ROW of the previous row of the frame and within 12 of the slice QP, and the
// rate-controlled channels' QPs not constant (the controller acts). The coded bits per MB of
// each frame and of the P frames against the target are printed: doc/rc.rst and
// doc/algorithms-coding.rst state no tolerance of the coded size against the target for CBR or
// VBR, so none is checked (doc/known-issues.rst).
class fv_venc_enc_rc_test #(
  int DATA_W     = 128,
  int ADDR_W     = 40,
  int ID_W       = 4,
  int MAX_RD_OUT = 32,
  int MAX_WR_OUT = 16
) extends fv_venc_enc_test #(DATA_W, ADDR_W, ID_W, MAX_RD_OUT, MAX_WR_OUT);

  localparam int Frames = 8;
  localparam int SceneCut = 4;
  localparam int W = 48;
  localparam int H = 64;
  localparam int TgtP = 16 * 160;
  localparam int TgtI = 16 * 640;
  localparam int QpMin = 12;
  localparam int QpMax = 48;
  localparam int DqpRow = 2;

  // Per channel and frame: the model's row QPs (checked at plan time) and coded bytes
  int row_qp     [3] [Frames] [H/16];
  int bytes      [3] [Frames];
  int n_qp_values[3];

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
    int gain;
    if (env.cfg.num_ch < 3) begin
      env.fail("the rate-control test is planned for the multi-camera configuration");
      return -1;
    end
    // Six QP steps when the deviation reaches one frame of P target bits B:
    // RC_GAIN = round(2^28 * 6 / B)
    gain = int'(real'(1 << 28) * 6.0 / real'((W / 16) * (H / 16) * (TgtP / 16)));
    for (int m = 0; m < 3; m++) begin
      chan_t c = add_chan(m, 1'b0);
      c.desc_n     = 16;
      c.rc_mode    = m == 2 ? 0 : m + 1;
      c.qp_i       = 30;
      c.qp_p       = 32;
      c.qp_min     = QpMin;
      c.qp_max     = QpMax;
      c.dqp_row    = DqpRow;
      c.tgt_i      = TgtI;
      c.tgt_p      = TgtP;
      c.tgt_b      = TgtP / 2;
      c.gain       = gain;
      c.ch_slice_h = fv_env_pkg::FV_DSC_SLICE_GROUP;
      c.model_setup();
      for (int i = 0; i < Frames; i++) begin
        string                    src = i < SceneCut ? "testsrc2" : "mandelbrot";
        int                       idx = i < SceneCut ? i : i - SceneCut;
        fv_env_pkg::fv_env_frame  f = lavfi_frame(src, W, H, SceneCut, idx);
        fv_env_pkg::fv_env_layout lay;
        if (f == null) return -1;
        lay = new(1'b1, W, H, W, W, 0, 0, W, H, c.src_base(i));
        if (c.add_frame(
            f,
            lay,
            i == 0 ? fv_env_pkg::FV_DSC_TYPE_I : fv_env_pkg::FV_DSC_TYPE_P,
            i == 0,
            fv_env_pkg::FV_DSC_SLICE_DEFAULT
          ) != 0)
          return -1;
        bytes[m][i] = fvm_dpi_pkg::fvm_dpi_stream_size(c.ch);
        for (int r = 0; r < H / 16; r++)
        row_qp[m][i][r] = fvm_dpi_pkg::fvm_dpi_row(c.ch, r, fvm_dpi_pkg::FVM_ROW_QP);
      end
    end
    return 0;
  endfunction

  virtual function void check_plan();
    for (int m = 0; m < 3; m++) begin
      int seen[int];
      for (int i = 0; i < Frames; i++) begin
        for (int r = 0; r < H / 16; r++) begin
          int q = row_qp[m][i][r];
          seen[q] = 1;
          if (m == 2) begin
            if (q != (i == 0 ? 30 : 32))
              env.fail($sformatf("fixed QP channel: frame %0d row %0d QP %0d", i, r, q));
            continue;
          end
          if (q < QpMin || q > QpMax)
            env.fail($sformatf("channel %0d frame %0d row %0d: QP %0d outside the clamp", m, i, r, q
                     ));
          // One slice per frame (one group of four rows): the slice QP is row 0's
          if (r > 0 && (q > row_qp[m][i][r-1] + DqpRow || q < row_qp[m][i][r-1] - DqpRow))
            env.fail($sformatf(
                     "channel %0d frame %0d row %0d: QP %0d after %0d, DQP_ROW %0d",
                     m,
                     i,
                     r,
                     q,
                     row_qp[m][i][r-1],
                     DqpRow
                     ));
          if (q > row_qp[m][i][0] + 12 || q < row_qp[m][i][0] - 12)
            env.fail(
              $sformatf(
              "channel %0d frame %0d row %0d: QP %0d, slice QP %0d", m, i, r, q, row_qp[m][i][0]));
        end
      end
      n_qp_values[m] = seen.num();
      if (m < 2 && seen.num() < 3)
        env.fail($sformatf(
                 "channel %0d (%s): only %0d row QP values in %0d frames: %s",
                 m,
                 m == 0 ? "CBR" : "VBR",
                 seen.num(),
                 Frames,
                 "the controller did not act"
                 ));
    end
  endfunction

  virtual function void check_end();
    int mbs = (W / 16) * (H / 16);
    for (int m = 0; m < 3; m++) begin
      longint p_bits = 0;
      string  s = "";
      for (int i = 0; i < Frames; i++) begin
        s = {s, $sformatf(" %0d", bytes[m][i] * 8 / mbs)};
        if (i > 0) p_bits += longint'(bytes[m][i]) * 8;
      end
      $display(
        "%s: channel %0d (%s): coded bits per MB per frame (headers included):%s; %s %0.1f, %s",
        name, m, m == 0 ? "CBR" : (m == 1 ? "VBR" : "fixed QP"), s, "P frames",
        real'(p_bits) / real'(mbs * (Frames - 1)), $sformatf("target %0d; %0d row QP values",
                                                             TgtP / 16, n_qp_values[m]));
    end
  endfunction

endclass
