// fv_env_desc: one frame descriptor (doc/formats.rst, descriptor layout and CTRL word): the
// fields software writes, packed into the 128-byte ring entry (status area zero). Addresses are
// byte addresses; the descriptor holds their bits 39:8 (buffers are 256-byte aligned).
class fv_env_desc;

  int           ftype;  // FV_DSC_TYPE_I, _P, _B
  bit           idr;
  bit           sps_pps;
  bit           i420;
  int           slice_h;  // FV_DSC_SLICE_ROW, _GROUP, _FRAME, _DEFAULT
  int           dbf_idc;
  int           alpha;
  int           beta;
  int           idr_pic_id;
  int           poc;
  int unsigned  deadline;
  int           qp;
  bit           qp_ovr;
  int           crop_x;
  int           crop_y;
  int           crop_w;
  int           crop_h;
  int           y_stride;
  int           c_stride;
  int           stab_n;
  fv_env_addr_t src_y;
  fv_env_addr_t src_cb;
  fv_env_addr_t src_cr;
  fv_env_addr_t stab;
  fv_env_addr_t l0_y;
  fv_env_addr_t l0_c;
  fv_env_addr_t l0_col;
  fv_env_addr_t l1_y;
  fv_env_addr_t l1_c;
  fv_env_addr_t l1_col;
  fv_env_addr_t rec_y;
  fv_env_addr_t rec_c;
  fv_env_addr_t rec_col;

  function new();
    ftype      = FV_DSC_TYPE_I;
    idr        = 1'b1;
    sps_pps    = 1'b1;
    slice_h    = FV_DSC_SLICE_ROW;
    dbf_idc    = 0;
    alpha      = 0;
    beta       = 0;
    deadline   = 0;
    qp         = 28;
    qp_ovr     = 1'b0;
    stab_n     = 0;
    i420       = 1'b0;
    idr_pic_id = 0;
    poc        = 0;
    crop_x     = 0;
    crop_y     = 0;
    crop_w     = 0;
    crop_h     = 0;
    y_stride   = 0;
    c_stride   = 0;
    src_y      = 0;
    src_cb     = 0;
    src_cr     = 0;
    stab       = 0;
    l0_y       = 0;
    l0_c       = 0;
    l0_col     = 0;
    l1_y       = 0;
    l1_c       = 0;
    l1_col     = 0;
    rec_y      = 0;
    rec_c      = 0;
    rec_col    = 0;
  endfunction

  // Source fields from a layout.
  function void set_source(fv_env_layout l);
    i420     = !l.nv12;
    crop_x   = l.crop_x;
    crop_y   = l.crop_y;
    crop_w   = l.crop_w;
    crop_h   = l.crop_h;
    y_stride = l.y_stride;
    c_stride = l.c_stride;
    src_y    = l.src_y;
    src_cb   = l.src_cb;
    src_cr   = l.src_cr;
  endfunction

  function bit [31:0] ctrl_word();
    bit [31:0] w = '0;
    w[FV_DSC_TYPE_LSB+:FV_DSC_TYPE_W]       = FV_DSC_TYPE_W'(unsigned'(ftype));
    w[FV_DSC_IDR_BIT]                       = idr;
    w[FV_DSC_SPSPPS_BIT]                    = sps_pps;
    w[FV_DSC_FMT_BIT]                       = i420;
    w[FV_DSC_SLICE_H_LSB+:FV_DSC_SLICE_H_W] = FV_DSC_SLICE_H_W'(unsigned'(slice_h));
    w[FV_DSC_DBF_IDC_LSB+:FV_DSC_DBF_IDC_W] = FV_DSC_DBF_IDC_W'(unsigned'(dbf_idc));
    w[FV_DSC_ALPHA_LSB+:FV_DSC_ALPHA_W]     = FV_DSC_ALPHA_W'(unsigned'(alpha));
    w[FV_DSC_BETA_LSB+:FV_DSC_BETA_W]       = FV_DSC_BETA_W'(unsigned'(beta));
    return w;
  endfunction

  static function bit [31:0] addr_word(fv_env_addr_t a);
    return 32'(a >> FV_DSC_ADDR_SHIFT);
  endfunction

  static function void put_word(ref bit [7:0] b[$], input int ofs, input bit [31:0] w);
    for (int k = 0; k < 4; k++) b[ofs+k] = w[8*k+:8];
  endfunction

  // True when every 16-bit descriptor field holds its value.
  function bit fields_fit();
    int f[] = '{idr_pic_id, poc, crop_x, crop_y, crop_w, crop_h, y_stride, c_stride, stab_n};
    foreach (f[i]) if (f[i] < 0 || f[i] > 65535) return 1'b0;
    return 1'b1;
  endfunction

  // The 128-byte entry; a field that does not fit its width stops the simulation.
  function void to_bytes(ref bit [7:0] b[$]);
    if (!fields_fit()) $fatal(1, "fv_env_desc: a 16-bit field is out of range");
    b.delete();
    for (int i = 0; i < FV_DSC_BYTES; i++) b.push_back(8'h00);
    put_word(b, FV_DSC_CTRL_OFS, ctrl_word());
    put_word(b, FV_DSC_PIC_OFS, {16'(poc), 16'(idr_pic_id)});
    put_word(b, FV_DSC_DEADLINE_OFS, deadline);
    put_word(b, FV_DSC_QP_OFS, {23'd0, qp_ovr, 2'd0, 6'(qp)});
    put_word(b, FV_DSC_CROP_XY_OFS, {16'(crop_y), 16'(crop_x)});
    put_word(b, FV_DSC_CROP_WH_OFS, {16'(crop_h), 16'(crop_w)});
    put_word(b, FV_DSC_STRIDE_OFS, {16'(c_stride), 16'(y_stride)});
    put_word(b, FV_DSC_STAB_N_OFS, {16'd0, 16'(stab_n)});
    put_word(b, FV_DSC_SRC_Y_OFS, addr_word(src_y));
    put_word(b, FV_DSC_SRC_CB_OFS, addr_word(src_cb));
    put_word(b, FV_DSC_SRC_CR_OFS, addr_word(src_cr));
    put_word(b, FV_DSC_STAB_OFS, addr_word(stab));
    put_word(b, FV_DSC_L0_Y_OFS, addr_word(l0_y));
    put_word(b, FV_DSC_L0_C_OFS, addr_word(l0_c));
    put_word(b, FV_DSC_L0_COL_OFS, addr_word(l0_col));
    put_word(b, FV_DSC_L1_Y_OFS, addr_word(l1_y));
    put_word(b, FV_DSC_L1_C_OFS, addr_word(l1_c));
    put_word(b, FV_DSC_L1_COL_OFS, addr_word(l1_col));
    put_word(b, FV_DSC_REC_Y_OFS, addr_word(rec_y));
    put_word(b, FV_DSC_REC_C_OFS, addr_word(rec_c));
    put_word(b, FV_DSC_REC_COL_OFS, addr_word(rec_col));
  endfunction

  // L0 and L1 name one picture (a B frame with L0_Y equal to L1_Y).
  function bit same_ref();
    return ftype == FV_DSC_TYPE_B && l0_y == l1_y;
  endfunction

  function int w_mb();
    return (crop_w + 15) / 16;
  endfunction

  function int h_mb();
    return (crop_h + 15) / 16;
  endfunction

  // Codes the loaded source of channel ch in the reference model with this descriptor's frame
  // parameters (fme_on: CTRL.FME_EN; ch_slice_h: CH_STREAM.SLICE_H, the height of SLICE_H =
  // FV_DSC_SLICE_DEFAULT); returns fvm_dpi_encode's result.
  // A B frame whose L0_Y equals its L1_Y names one picture in both lists (doc/formats.rst,
  // descriptor layout): the model takes its last reference as both.
  function int model_encode(int ch, bit fme_on = 1'b1, int ch_slice_h = FV_DSC_SLICE_FRAME);
    int sh = slice_h == FV_DSC_SLICE_DEFAULT ? ch_slice_h : slice_h;
    if (fvm_dpi_same_ref(ch, int'(same_ref())) != 0) return -1;
    return fvm_dpi_encode(
      ch,
      ftype,
      int'(idr),
      int'(sps_pps),
      sh,
      dbf_idc,
      alpha,
      beta,
      poc,
      idr_pic_id,
      int'(qp_ovr),
      qp,
      int'(fme_on)
    );
  endfunction

endclass
