// fv_venc_enc_slice_test: one-row, one-group and whole-frame slices (doc/testplan.rst, top-level
// function: fv_venc_enc_slice_row_multicam, fv_venc_enc_slice_group_multicam,
// fv_venc_enc_slice_frame_multicam; doc/formats.rst, joining rows). Content: the project's moving
// texture as a conveyor (a 16-row band moving right 6 pixels per frame, the rest still), so
// that P frames hold rows of skipped MBs whose skip runs join across rows. Rows: 48 (row
// slices) or 80 (five MB rows, two groups). Row slices run on a best-effort channel in
// fixed-QP mode; group and frame slices run in CBR mode (targets below the coded size, so the
// row QPs move: mb_qp_delta of later rows not 0), group slices on a best-effort channel, frame
// slices on a real-time one (doc/formats.rst, descriptor checks). The plan must contain those
// cases (checked from the model's rows): a later row of a multi-row slice with a QP change and a
// skip run across two rows of one slice.
class fv_venc_enc_slice_test #(
  int DATA_W     = 128,
  int ADDR_W     = 40,
  int ID_W       = 4,
  int MAX_RD_OUT = 32,
  int MAX_WR_OUT = 16
) extends fv_venc_enc_test #(DATA_W, ADDR_W, ID_W, MAX_RD_OUT, MAX_WR_OUT);

  localparam int Frames = 3;
  localparam int W = 64;

  int slice_h;

  function new(virtual tb_fv_venc_top_if vif,
               virtual fv_axi_if #(
                 .DATA_W(DATA_W),
                 .ADDR_W(ADDR_W),
                 .ID_W  (ID_W)
               ) axi_vif,
               virtual fv_apb_if apb_vif, fv_venc_top_cfg cfg, string test_name, int height);
    super.new(vif, axi_vif, apb_vif, cfg, test_name);
    slice_h = height;
  endfunction

  virtual function int plan();
    chan_t                     c;
    int                        h = slice_h == fv_env_pkg::FV_DSC_SLICE_ROW ? 48 : 80;
    fv_env_pkg::fv_env_texture t = new(5, fv_env_pkg::FV_TEX_CONVEYOR, -6);
    c = add_chan(1, slice_h == fv_env_pkg::FV_DSC_SLICE_FRAME);
    if (slice_h != fv_env_pkg::FV_DSC_SLICE_ROW) begin
      // CBR: 40 bits per MB targets (1/16 bit), six QP steps per 2,000 bits of deviation
      c.rc_mode = 1;
      c.tgt_i   = 16 * 40;
      c.tgt_p   = 16 * 40;
      c.tgt_b   = 16 * 40;
      c.gain    = 805306;
      c.dqp_row = 4;
    end
    c.model_setup();
    for (int i = 0; i < Frames; i++) begin
      fv_env_pkg::fv_env_frame  f = t.frame(i, W, h);
      fv_env_pkg::fv_env_layout lay = new(1'b1, W, h, W, W, 0, 0, W, h, c.src_base(i));
      if (c.add_frame(
          f, lay, i == 0 ? fv_env_pkg::FV_DSC_TYPE_I : fv_env_pkg::FV_DSC_TYPE_P, i == 0, slice_h
        ) != 0)
        return -1;
    end
    return 0;
  endfunction

  virtual function void check_plan();
    chan_t c = chans[0];
    if (slice_h != fv_env_pkg::FV_DSC_SLICE_ROW && c.n_qp_change == 0)
      env.fail("plan: no later row of a multi-row slice changes the QP");
    if (slice_h != fv_env_pkg::FV_DSC_SLICE_ROW && c.n_skip_merge == 0)
      env.fail("plan: no skip run joins two rows of a slice");
  endfunction

endclass
