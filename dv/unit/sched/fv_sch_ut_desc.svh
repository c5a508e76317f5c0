// fv_sch_ut_desc: one frame descriptor (doc/formats.rst, descriptor layout and CTRL word) with
// its 128-byte image, and what the test does to it: a fetch error, a software abort, a bus
// error or a staging overflow while it runs, a deadline in the past.
class fv_sch_ut_desc;
  // Descriptor fields
  int ftype;
  bit idr;
  bit spspps;
  bit fmt;
  int slice_h;
  int dbf_idc;
  int alpha;  // 4-bit two's complement code as written
  int beta;
  int idr_pic_id;
  int poc;
  int unsigned deadline;
  int qp;
  bit qp_ovr;
  int crop_x;
  int crop_y;
  int crop_w;
  int crop_h;
  int y_stride;
  int c_stride;
  int unsigned adr[13];  // SRC_Y .. REC_COL address words in layout order
  // What the test does
  int fetch_resp;  // 0: fetch answers OKAY; 2 SLVERR, 3 DECERR
  int inject;  // INJ_*
  bit late;  // deadline in the past at submission
  longint inj_addr;  // bus error report: address, client, response, direction
  int inj_cli;
  int inj_resp;
  int inj_wr;
  // Ring placement and outcome
  int ch;
  int idx;
  int seq;  // submission number in the test
  longint addr;
  longint done_cyc;  // cycle of its status write response

  localparam int INJ_NONE = 0;
  localparam int INJ_ABORT = 1;
  localparam int INJ_BUSERR = 2;
  localparam int INJ_OVF = 3;

  function new();
  endfunction

  function int wmb();
    return (crop_w + 15) / 16;
  endfunction

  function int hmb();
    return (crop_h + 15) / 16;
  endfunction

  // A descriptor that passes every check: type ft, frame of w x h MBs, slice height code slh
  function void make_ok(int ft, bit is_idr, int w, int h, int slh);
    ftype      = ft;
    idr        = is_idr;
    spspps     = $urandom_range(0, 1);
    fmt        = $urandom_range(0, 1);
    slice_h    = slh;
    dbf_idc    = $urandom_range(0, 2);
    alpha      = $urandom_range(0, 12) - 6;
    beta       = $urandom_range(0, 12) - 6;
    alpha      = alpha & 15;
    beta       = beta & 15;
    idr_pic_id = $urandom_range(0, 65535);
    poc        = $urandom_range(0, 65535);
    qp_ovr     = $urandom_range(0, 1);
    qp         = $urandom_range(0, 51);
    crop_w     = 16 * w - 2 * $urandom_range(0, 7);
    crop_h     = 16 * h - 2 * $urandom_range(0, 7);
    crop_x     = 2 * $urandom_range(0, 20);
    crop_y     = 2 * $urandom_range(0, 20);
    y_stride   = 16 * ((crop_x + crop_w + 15) / 16 + $urandom_range(0, 3));
    c_stride   = 16 * $urandom_range(1, 300);
    foreach (adr[i]) adr[i] = $urandom();
    // a quarter of the descriptors name one picture in both lists (L1_Y, L1_C = L0_Y, L0_C)
    if ((adr[7] & 3) == 0) begin
      adr[7] = adr[4];
      adr[8] = adr[5];
    end
    deadline = 0;
  endfunction

  // The 32 words of the descriptor image; the status area holds stale values
  function void image(ref int unsigned w[32]);
    w[0] = (ftype & 3) | (int'(idr) << 2) | (int'(spspps) << 3) | (int'(fmt) << 4) |
        ((slice_h & 3) << 8) | ((dbf_idc & 3) << 10) | ((alpha & 15) << 16) | ((beta & 15) << 20);
    w[1] = (idr_pic_id & 16'hffff) | ((poc & 16'hffff) << 16);
    w[2] = deadline;
    w[3] = (qp & 63) | (int'(qp_ovr) << 8);
    w[4] = (crop_x & 16'hffff) | ((crop_y & 16'hffff) << 16);
    w[5] = (crop_w & 16'hffff) | ((crop_h & 16'hffff) << 16);
    w[6] = (y_stride & 16'hffff) | ((c_stride & 16'hffff) << 16);
    w[7] = 0;
    // 0x20 SRC_Y, SRC_CB, SRC_CR, STAB, L0_Y, L0_C, L0_COL, -, L1_Y, L1_C, L1_COL, -, REC_Y ..
    w[8] = adr[0];
    w[9] = adr[1];
    w[10] = adr[2];
    w[11] = adr[3];
    w[12] = adr[4];
    w[13] = adr[5];
    w[14] = adr[6];
    w[15] = 0;
    w[16] = adr[7];
    w[17] = adr[8];
    w[18] = adr[9];
    w[19] = 0;
    w[20] = adr[10];
    w[21] = adr[11];
    w[22] = adr[12];
    w[23] = 0;
    for (int i = 24; i < 32; i++) w[i] = 32'hdead_0000 | i;
  endfunction

  // Address word k of the layout as a byte address (bits 39:8)
  function longint badr(int k);
    return longint'(adr[k]) << 8;
  endfunction

  function string str();
    return $sformatf(
      "ch %0d desc %0d (type %0d idr %0d %0dx%0d px slh %0d)",
      ch,
      idx,
      ftype,
      idr,
      crop_w,
      crop_h,
      slice_h
    );
  endfunction
endclass
