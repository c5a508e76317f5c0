// fv_venc_enc_dbf_test: the three disable_deblocking_filter_idc modes with alpha and beta
// offsets (doc/testplan.rst, top-level function: fv_venc_enc_dbf_idc_multicam,
// fv_venc_enc_dbf_idc_sensor; doc/dbf.rst, edge flags; doc/formats.rst, descriptor CTRL word).
// Channel 0, best-effort, fixed QP; the project's moving texture panning (-4, +3) pixels per
// frame at 64x80 (five MB rows: two groups, the second of one row), NV12. Five frames, IDR then
// P, each with its own descriptor DBF_IDC, ALPHA, BETA and SLICE_H:
//   frame 0  I  idc 2, alpha +6, beta -6, group slices (the edge between rows 3 and 4 is a
//               slice boundary and stays unfiltered; rows 1 to 3 filter their top edges)
//   frame 1  P  idc 0, alpha -6, beta +6, group slices
//   frame 2  P  idc 2, alpha  0, beta  0, one-row slices (no top MB edge filtered)
//   frame 3  P  idc 1, one-row slices (no edge filtered; the offsets are not coded)
//   frame 4  P  idc 2, alpha +6, beta +6, group slices
// Expected values come from the reference model through the scoreboard (ring bytes, status
// areas, reconstructions, ffmpeg decode). The plan must hold every idc, an idc 2 frame with a
// slice boundary inside it, offsets -6 and +6, and coded inter MBs (from the model's decisions).
class fv_venc_enc_dbf_test #(
  int DATA_W     = 128,
  int ADDR_W     = 40,
  int ID_W       = 4,
  int MAX_RD_OUT = 32,
  int MAX_WR_OUT = 16
) extends fv_venc_enc_test #(DATA_W, ADDR_W, ID_W, MAX_RD_OUT, MAX_WR_OUT);

  localparam int Frames = 5;
  localparam int W = 64;
  localparam int H = 80;

  // Per frame: DBF_IDC, ALPHA, BETA, SLICE_H
  int idc[Frames] = '{2, 0, 2, 1, 2};
  int alpha[Frames] = '{6, -6, 0, 0, 6};
  int beta[Frames] = '{-6, 6, 0, 0, 6};
  int slice_h[Frames] = '{
    fv_env_pkg::FV_DSC_SLICE_GROUP,
    fv_env_pkg::FV_DSC_SLICE_GROUP,
    fv_env_pkg::FV_DSC_SLICE_ROW,
    fv_env_pkg::FV_DSC_SLICE_ROW,
    fv_env_pkg::FV_DSC_SLICE_GROUP
  };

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
    fv_env_pkg::fv_env_texture t = new(75, fv_env_pkg::FV_TEX_PAN, -4, 3);
    c.model_setup();
    for (int i = 0; i < Frames; i++) begin
      fv_env_pkg::fv_env_frame  f = t.frame(i, W, H);
      fv_env_pkg::fv_env_layout lay = new(1'b1, W, H, W, W, 0, 0, W, H, c.src_base(i));
      if (c.add_frame(
          f,
          lay,
          i == 0 ? fv_env_pkg::FV_DSC_TYPE_I : fv_env_pkg::FV_DSC_TYPE_P,
          i == 0,
          slice_h[i],
          1'b0,
          0,
          idc[i],
          alpha[i],
          beta[i]
        ) != 0)
        return -1;
    end
    return 0;
  endfunction

  // The plan's own conditions, from the descriptors and the model's slices.
  virtual function void check_plan();
    chan_t c = chans[0];
    bit    seen_idc             [3];
    bit    idc2_boundary = 1'b0;
    bit    neg = 1'b0;
    bit    pos = 1'b0;
    foreach (c.descs[i]) begin
      fv_env_pkg::fv_env_desc d = c.descs[i];
      int                     rows = d.slice_h == fv_env_pkg::FV_DSC_SLICE_ROW ? 1 : 4;
      if (d.dbf_idc >= 0 && d.dbf_idc < 3) seen_idc[d.dbf_idc] = 1'b1;
      if (d.dbf_idc == 2 && d.h_mb() > rows) idc2_boundary = 1'b1;
      if (d.dbf_idc != 1 && (d.alpha == -6 || d.beta == -6)) neg = 1'b1;
      if (d.dbf_idc != 1 && (d.alpha == 6 || d.beta == 6)) pos = 1'b1;
    end
    foreach (seen_idc[k]) if (!seen_idc[k]) env.fail($sformatf("plan: no frame with idc %0d", k));
    if (!idc2_boundary) env.fail("plan: no idc 2 frame has a slice boundary inside it");
    if (!neg || !pos) env.fail("plan: offsets -6 and +6 are not both coded");
    if (c.n_p_inter == 0) env.fail("plan: the P frames hold no coded inter MB");
    // One-row slices give 5 slices per frame, group slices 2: 2 + 2 + 5 + 5 + 2
    if (sb.chan(c.ch).slice_end.size() != 16)
      env.fail($sformatf(
               "plan: the model codes %0d slices, the slice heights give 16",
               sb.chan(
                 c.ch
               ).slice_end.size()
               ));
  endfunction

endclass
