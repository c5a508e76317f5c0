// fv_venc_top_desc: one frame descriptor of the descriptor ring (doc/formats.rst, descriptor
// layout and CTRL word) with its packing into the 128 bytes software writes, and an independent
// implementation of the descriptor checks of doc/formats.rst (descriptor checks): expected_code()
// gives the FSTAT code that a frame with this descriptor must end with when it codes nothing
// (BAD_DESCRIPTOR or NEED_IDR), or -1 when the descriptor is valid and the frame is coded.
// The offsets and bit positions are typed in from doc/formats.rst; the FSTAT codes come from the
// register description (fv_venc_reg_model). what names the field class a test made invalid.
class fv_venc_top_desc;

  // Byte offsets of the descriptor words (doc/formats.rst, descriptor layout)
  localparam int unsigned OfsCtrl = 'h00;
  localparam int unsigned OfsPic = 'h04;
  localparam int unsigned OfsDeadline = 'h08;
  localparam int unsigned OfsQp = 'h0C;
  localparam int unsigned OfsCropXy = 'h10;
  localparam int unsigned OfsCropWh = 'h14;
  localparam int unsigned OfsStride = 'h18;
  localparam int unsigned OfsStabN = 'h1C;
  localparam int unsigned OfsSrcY = 'h20;
  localparam int unsigned OfsSrcCb = 'h24;
  localparam int unsigned OfsSrcCr = 'h28;
  localparam int unsigned OfsStab = 'h2C;
  localparam int unsigned OfsL0Y = 'h30;
  localparam int unsigned OfsL0C = 'h34;
  localparam int unsigned OfsL0Col = 'h38;
  localparam int unsigned OfsL1Y = 'h40;
  localparam int unsigned OfsL1C = 'h44;
  localparam int unsigned OfsL1Col = 'h48;
  localparam int unsigned OfsRecY = 'h50;
  localparam int unsigned OfsRecC = 'h54;
  localparam int unsigned OfsRecCol = 'h58;
  // Status area, written by hardware: 32 bytes from 0x60
  localparam int unsigned OfsStatus = 'h60;
  localparam int unsigned StatusBytes = 32;
  localparam int unsigned Bytes = 128;
  // Frame types of CTRL.TYPE
  localparam int unsigned TypeI = 0;
  localparam int unsigned TypeP = 1;
  localparam int unsigned TypeB = 2;
  // CTRL.SLICE_H codes
  localparam int unsigned SliceRow = 0;
  localparam int unsigned SliceGroup = 1;
  localparam int unsigned SliceFrame = 2;
  localparam int unsigned SliceDefault = 3;

  // CTRL word fields
  bit    [ 1:0] frame_type;
  bit           idr;
  bit           sps_pps;
  bit           fmt;
  bit    [ 1:0] slice_h;
  bit    [ 1:0] dbf_idc;
  bit    [ 3:0] alpha;  // two's complement
  bit    [ 3:0] beta;  // two's complement
  bit    [31:0] ctrl_reserved;  // reserved CTRL bits set on purpose (hardware ignores them)
  // Other words
  bit    [15:0] idr_pic_id;
  bit    [15:0] poc;
  bit    [31:0] deadline;
  bit    [ 5:0] qp;
  bit           qp_ovr;
  bit    [15:0] crop_x;
  bit    [15:0] crop_y;
  bit    [15:0] crop_w;
  bit    [15:0] crop_h;
  bit    [15:0] y_stride;
  bit    [15:0] c_stride;
  bit    [15:0] stab_n;
  bit    [31:0] src_y;
  bit    [31:0] src_cb;
  bit    [31:0] src_cr;
  bit    [31:0] stab;
  bit    [31:0] l0_y;
  bit    [31:0] l0_c;
  bit    [31:0] l0_col;
  bit    [31:0] l1_y;
  bit    [31:0] l1_c;
  bit    [31:0] l1_col;
  bit    [31:0] rec_y;
  bit    [31:0] rec_c;
  bit    [31:0] rec_col;
  string        what;

  // A valid IDR I frame of w x h luma pixels (even, at most the configuration's limits) with
  // random buffer addresses (address bits 39:8) and random legal optional fields.
  function new(int unsigned w = 64, int unsigned h = 32);
    frame_type    = 2'(TypeI);
    idr           = 1'b1;
    sps_pps       = 1'($urandom);
    fmt           = 1'($urandom);
    slice_h       = 2'($urandom_range(SliceGroup, SliceRow));
    dbf_idc       = 2'($urandom_range(2, 0));
    alpha         = 4'($urandom_range(12) - 6);
    beta          = 4'($urandom_range(12) - 6);
    ctrl_reserved = 32'd0;
    idr_pic_id    = 16'($urandom);
    poc           = 16'($urandom_range(255) * 2);
    deadline      = $urandom;
    qp_ovr        = 1'($urandom);
    qp            = 6'($urandom_range(51));
    crop_x        = 16'(2 * $urandom_range(8));
    crop_y        = 16'(2 * $urandom_range(8));
    crop_w        = 16'(w);
    crop_h        = 16'(h);
    // A stride of exactly CROP_X + CROP_W rounded up to 16, or more
    y_stride      = 16'(((int'(crop_x) + int'(crop_w) + 15) / 16 + $urandom_range(2)) * 16);
    c_stride      = 16'(((int'(crop_x) + int'(crop_w) + 15) / 16 + $urandom_range(2)) * 16);
    stab_n        = 16'($urandom_range(4));  // 0: no slice table; may be below the slices
    src_y         = rand_addr();
    src_cb        = rand_addr();
    src_cr        = rand_addr();
    stab          = rand_addr();
    l0_y          = rand_addr();
    l0_c          = rand_addr();
    l0_col        = rand_addr();
    l1_y          = rand_addr();
    l1_c          = rand_addr();
    l1_col        = rand_addr();
    rec_y         = rand_addr();
    rec_c         = rand_addr();
    rec_col       = rand_addr();
    what          = "valid IDR frame";
  endfunction

  // Address bits 39:8 of a buffer in a region the tests keep apart from the rings.
  static function bit [31:0] rand_addr();
    return 32'h0300_0000 | 32'($urandom_range(24'hFF_FFFF));
  endfunction

  function bit [31:0] ctrl_word();
    return 32'(frame_type) | (32'(idr) << 2) | (32'(sps_pps) << 3) | (32'(fmt) << 4) |
        (32'(slice_h) << 8) | (32'(dbf_idc) << 10) | (32'(alpha) << 16) | (32'(beta) << 20) |
        ctrl_reserved;
  endfunction

  static function void put_word(ref bit [7:0] b[$], input int unsigned ofs, bit [31:0] w);
    for (int unsigned k = 0; k < 4; k++) b[ofs+k] = w[8*k+:8];
  endfunction

  // The 128 bytes as software writes them (reserved words zero, status area zero).
  function void pack(ref bit [7:0] b[$]);
    b.delete();
    repeat (Bytes) b.push_back(8'h00);
    put_word(b, OfsCtrl, ctrl_word());
    put_word(b, OfsPic, {poc, idr_pic_id});
    put_word(b, OfsDeadline, deadline);
    put_word(b, OfsQp, 32'(qp) | (32'(qp_ovr) << 8));
    put_word(b, OfsCropXy, {crop_y, crop_x});
    put_word(b, OfsCropWh, {crop_h, crop_w});
    put_word(b, OfsStride, {c_stride, y_stride});
    put_word(b, OfsStabN, 32'(stab_n));
    put_word(b, OfsSrcY, src_y);
    put_word(b, OfsSrcCb, src_cb);
    put_word(b, OfsSrcCr, src_cr);
    put_word(b, OfsStab, stab);
    put_word(b, OfsL0Y, l0_y);
    put_word(b, OfsL0C, l0_c);
    put_word(b, OfsL0Col, l0_col);
    put_word(b, OfsL1Y, l1_y);
    put_word(b, OfsL1C, l1_c);
    put_word(b, OfsL1Col, l1_col);
    put_word(b, OfsRecY, rec_y);
    put_word(b, OfsRecC, rec_c);
    put_word(b, OfsRecCol, rec_col);
  endfunction

  static function int signed4(bit [3:0] v);
    return v[3] ? int'(v) - 16 : int'(v);
  endfunction

  // The descriptor checks of doc/formats.rst. is_rt: the channel is real-time; ch_slice_h: the
  // channel's CH_STREAM.SLICE_H; need_idr: CH_STATUS.NEED_IDR at dispatch; max_w, max_h: the
  // configuration's CFG_MAX_WIDTH and CFG_MAX_HEIGHT; rm gives the FSTAT codes. The check of a
  // non-IDR frame's size against the last IDR frame is not made here: the tests only submit
  // non-IDR frames while the channel needs an IDR frame. Returns the FSTAT code, or -1 for a
  // valid descriptor.
  function int expected_code(fv_venc_reg_model rm, bit is_rt, int unsigned ch_slice_h, bit need_idr,
                             int unsigned max_w, int unsigned max_h);
    int unsigned eff_slice = (slice_h == 2'(SliceDefault)) ? ch_slice_h : int'(slice_h);
    int unsigned w_mb = (int'(crop_w) + 15) / 16;
    int unsigned h_mb = (int'(crop_h) + 15) / 16;
    bit          bad = 1'b0;
    if (frame_type == 2'd3) bad = 1'b1;
    if (idr && frame_type != 2'(TypeI)) bad = 1'b1;
    if (dbf_idc == 2'd3) bad = 1'b1;
    if (signed4(alpha) < -6 || signed4(alpha) > 6) bad = 1'b1;
    if (signed4(beta) < -6 || signed4(beta) > 6) bad = 1'b1;
    if (qp_ovr && qp > 6'd51) bad = 1'b1;
    if (eff_slice == SliceFrame && !is_rt) bad = 1'b1;
    if (crop_w == 0 || crop_h == 0 || crop_w[0] || crop_h[0]) bad = 1'b1;
    if (crop_x[0] || crop_y[0]) bad = 1'b1;
    if (16 * w_mb > max_w || 16 * h_mb > max_h) bad = 1'b1;
    if (y_stride[3:0] != 0 || c_stride[3:0] != 0) bad = 1'b1;
    if (int'(y_stride) < int'(crop_x) + int'(crop_w)) bad = 1'b1;
    if (bad) return rm.enum_value("FSTAT", "BAD_DESCRIPTOR");
    if (!idr && need_idr) return rm.enum_value("FSTAT", "NEED_IDR");
    return -1;
  endfunction

  function string to_string();
    return $sformatf(
      "%s: CTRL 0x%08h QP %0d OVR %0d crop %0d,%0d %0dx%0d stride %0d/%0d",
      what,
      ctrl_word(),
      qp,
      qp_ovr,
      crop_x,
      crop_y,
      crop_w,
      crop_h,
      y_stride,
      c_stride
    );
  endfunction

endclass
