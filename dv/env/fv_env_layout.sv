// fv_env_layout: placement of one source picture in memory (doc/formats.rst, source picture):
// format (NV12 or I420), luma and chroma line pitch, crop rectangle and the 256-byte aligned
// plane addresses; the source frame placed there is src_w x src_h pixels. Gives the byte
// address of every source sample and the coded size in MBs, and checks the descriptor rules of
// doc/formats.rst (descriptor checks) that concern the source.
// Waiver: the environment's classes are a library of which each test uses a part; slang reports
// the methods and constructors that other tests call as unused.
// verilog_format: off
`pragma diagnostic push
`pragma diagnostic ignore="-Wunused-class-method"
`pragma diagnostic ignore="-Wunused-constructor"
// verilog_format: on
class fv_env_layout;

  bit           nv12;
  int           y_stride;
  int           c_stride;
  int           crop_x;
  int           crop_y;
  int           crop_w;
  int           crop_h;
  int           src_w;
  int           src_h;
  fv_env_addr_t src_y;
  fv_env_addr_t src_cb;
  fv_env_addr_t src_cr;

  // Planes at base: luma, then chroma (and Cr for I420), each rounded up to 256 bytes.
  function new(bit is_nv12, int frame_w, int frame_h, int luma_pitch, int chroma_pitch, int left,
               int top, int pic_w, int pic_h, fv_env_addr_t base);
    nv12     = is_nv12;
    src_w    = frame_w;
    src_h    = frame_h;
    y_stride = luma_pitch;
    c_stride = chroma_pitch;
    crop_x   = left;
    crop_y   = top;
    crop_w   = pic_w;
    crop_h   = pic_h;
    src_y    = base;
    src_cb   = base + luma_bytes();
    src_cr   = nv12 ? 0 : base + luma_bytes() + chroma_bytes();
  endfunction

  static function fv_env_addr_t round256(fv_env_addr_t v);
    return (v + 255) & ~fv_env_addr_t'(255);
  endfunction

  // Bytes of the luma plane and of one chroma plane, rounded up to 256.
  function fv_env_addr_t luma_bytes();
    return round256(fv_env_addr_t'(y_stride) * fv_env_addr_t'(src_h));
  endfunction

  function fv_env_addr_t chroma_bytes();
    return round256(fv_env_addr_t'(c_stride) * (fv_env_addr_t'(src_h) / 2));
  endfunction

  // Bytes from base that the planes occupy.
  function fv_env_addr_t footprint();
    return nv12 ? luma_bytes() + chroma_bytes() : luma_bytes() + 2 * chroma_bytes();
  endfunction

  function int w_mb();
    return (crop_w + 15) / 16;
  endfunction

  function int h_mb();
    return (crop_h + 15) / 16;
  endfunction

  // Address of source luma sample (col, row) of the placed frame.
  function fv_env_addr_t y_addr(int col, int row);
    return src_y + fv_env_addr_t'(row) * fv_env_addr_t'(y_stride) + fv_env_addr_t'(col);
  endfunction

  // Addresses of chroma sample (col, row) (chroma coordinates).
  function fv_env_addr_t cb_addr(int col, int row);
    fv_env_addr_t line = src_cb + fv_env_addr_t'(row) * fv_env_addr_t'(c_stride);
    return nv12 ? line + fv_env_addr_t'(2 * col) : line + fv_env_addr_t'(col);
  endfunction

  function fv_env_addr_t cr_addr(int col, int row);
    if (nv12) return cb_addr(col, row) + 1;
    return src_cr + fv_env_addr_t'(row) * fv_env_addr_t'(c_stride) + fv_env_addr_t'(col);
  endfunction

  // Empty when the layout is legal, else the first rule it breaks.
  function string check(int max_width, int max_height);
    if (src_y[7:0] != 0 || src_cb[7:0] != 0 || (!nv12 && src_cr[7:0] != 0))
      return "plane address not 256-byte aligned";
    if (crop_w <= 0 || crop_h <= 0 || crop_w[0] || crop_h[0]) return "crop size zero or odd";
    if (crop_x[0] || crop_y[0]) return "crop origin odd";
    if (y_stride % 16 != 0 || c_stride % 16 != 0) return "stride not a multiple of 16";
    if (y_stride < crop_x + crop_w) return "Y_STRIDE below CROP_X + CROP_W";
    if (16 * w_mb() > max_width || 16 * h_mb() > max_height) return "coded size above the limit";
    if (crop_x + crop_w > src_w || crop_y + crop_h > src_h) return "crop outside the frame";
    if (y_stride < src_w || c_stride < (nv12 ? src_w : src_w / 2))
      return "stride below the frame's line";
    return "";
  endfunction

endclass

// verilog_format: off
`pragma diagnostic pop
// verilog_format: on
