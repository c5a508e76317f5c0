// fv_src_ut_frame: one random source frame of the source fetch testbench: frame-parameter
// entry (crop origin and size even and not multiples of 16, strides multiples of 16, NV12 or
// I420, plane bases 256-byte aligned), the plane bytes the memory holds, the MB coding order
// of doc/architecture.rst (MB coding order), the MB headers, the read requests that
// doc/src.rst (set-up, row requests) gives for each MB, and the expected slot words and
// subsampled pixels, which come from the reference model's source fetch over DPI-C. One frame
// in ten is aborted: the memory port completes its reads locally with FV_MRSP_DROP and zero
// data (doc/interfaces.rst, memory-port client interface), and its expected pixels are zero.
class fv_src_ut_frame;
  int seq;  // frame number in the test
  int tag;
  int ch;
  int ft;
  bit nv12;
  int crop_x;
  int crop_y;
  int crop_w;
  int crop_h;
  int y_stride;
  int c_stride;
  int wmb;
  int hmb;
  longint base[3];
  int rows[3];  // rows of each plane in memory (0 .. rows - 1)
  int row0[3];  // first picture row of each plane (the crop origin)
  byte unsigned plane[3][];
  int mb_x[$];  // coding order
  int mb_y[$];
  bit grp_first[$];
  bit grp_last[$];
  int released;  // MBs released by rfn
  bit drop;  // frame aborted: its reads complete locally with zero data
  logic [FV_FTB_W-1:0] entry;

  function new(int seq, int tag, int max_wmb, int max_hmb);
    this.seq = seq;
    this.tag = tag;
    ch       = $urandom_range(0, CFG_NUM_CH - 1);
    drop     = ($urandom_range(0, 9) == 0);
    ft       = $urandom_range(0, 2);
    nv12     = 1'($urandom_range(0, 1));
    wmb      = $urandom_range(1, max_wmb);
    hmb      = $urandom_range(1, max_hmb);
    crop_w   = 16 * (wmb - 1) + 2 * $urandom_range(1, 7);
    crop_h   = 16 * (hmb - 1) + 2 * $urandom_range(1, 7);
    crop_x   = rand_even_off16(1, 400);
    crop_y   = rand_even_off16(1, 20);
    y_stride = round16(crop_x + crop_w) + 16 * $urandom_range(0, 40);
    if (nv12) c_stride = round16(crop_x + crop_w) + 16 * $urandom_range(0, 40);
    else c_stride = round16(crop_x / 2 + crop_w / 2) + 16 * $urandom_range(0, 20);
    rows[0] = crop_y + crop_h;
    rows[1] = crop_y / 2 + crop_h / 2;
    rows[2] = nv12 ? 0 : rows[1];
    row0[0] = crop_y;
    row0[1] = crop_y / 2;
    row0[2] = crop_y / 2;
    for (int p = 0; p < 3; p++) begin
      // distinct 16 MB regions per (frame, plane); 40-bit addresses use bits above 32
      base[p] = (longint'(seq) % 16 << 28) | (longint'(p) << 24) |
        (longint'($urandom_range(0, 4095)) << 8);
      if (FV_MEM_ADDR_W > 36 && seq[0]) base[p] |= longint'(1) << 36;
    end
    fill_planes();
    order();
    make_entry();
  endfunction

  static function int round16(int v);
    return (v + 15) / 16 * 16;
  endfunction

  // Even value in 2 lo .. 2 hi that is not a multiple of 16
  static function int rand_even_off16(int lo, int hi);
    int v;
    do v = 2 * $urandom_range(lo, hi); while (v % 16 == 0);
    return v;
  endfunction

  function int stride(int p);
    return (p == 0) ? y_stride : c_stride;
  endfunction

  function int nplanes();
    return nv12 ? 2 : 3;
  endfunction

  // Random plane bytes, given to the model picture of the tag
  function void fill_planes();
    int r;
    r = srcut_pic_begin(
      tag,
      y_stride,
      c_stride,
      int'(nv12),
      crop_x,
      crop_y,
      crop_w,
      crop_h,
      rows[0] * y_stride,
      rows[1] * c_stride,
      rows[2] * c_stride
    );
    if (r != 0) fv_ut_report::fail("model picture set-up refused");
    for (int p = 0; p < 3; p++) begin
      plane[p] = new[rows[p] * stride(p)];
      for (int i = 0; i < plane[p].size(); i++) begin
        plane[p][i] = 8'($urandom);
        void'(srcut_pic_byte(tag, p, i, int'(plane[p][i])));
      end
    end
    if (srcut_pic_fetch(tag) != 0) fv_ut_report::fail("model source fetch failed");
  endfunction

  // MB coding order (doc/architecture.rst, MB coding order): groups of four rows, column step
  // t, rows r of the step coding x = t - S r; S = W in rows-in-turn order
  function void order();
    int s;
    int rg;
    s = (FV_SKEW_RIT != 0) ? wmb : FV_SKEW;
    for (int g = 0; 4 * g < hmb; g++) begin
      int first;
      first = mb_x.size();
      rg    = (hmb - 4 * g < 4) ? hmb - 4 * g : 4;
      for (int t = 0; t <= wmb - 1 + s * (rg - 1); t++) begin
        for (int r = 0; r < rg; r++) begin
          int x;
          x = t - s * r;
          if (x >= 0 && x < wmb) begin
            mb_x.push_back(x);
            mb_y.push_back(4 * g + r);
            grp_first.push_back(mb_x.size() - 1 == first);
            grp_last.push_back(1'b0);
          end
        end
      end
      grp_last[mb_x.size()-1] = 1'b1;
    end
  endfunction

  function int mbs();
    return mb_x.size();
  endfunction

  // Frame-parameter table entry: the fields src reads, every other field random
  function void make_entry();
    for (int i = 0; i < FV_FTB_W; i += 32) entry[i+:32] = $urandom;
    entry[FV_FTB_CH_LSB+:FV_FTB_CH_W]       = FV_FTB_CH_W'(ch);
    entry[FV_FTB_FT_LSB+:FV_FTB_FT_W]       = FV_FTB_FT_W'(ft);
    entry[FV_FTB_IDR_LSB]                   = (ft == 0);
    entry[FV_FTB_MBWM1_LSB+:FV_FTB_MBWM1_W] = FV_FTB_MBWM1_W'(wmb - 1);
    entry[FV_FTB_MBHM1_LSB+:FV_FTB_MBHM1_W] = FV_FTB_MBHM1_W'(hmb - 1);
    entry[FV_FTB_CROPX_LSB+:FV_FTB_CROPX_W] = FV_FTB_CROPX_W'(crop_x);
    entry[FV_FTB_CROPY_LSB+:FV_FTB_CROPY_W] = FV_FTB_CROPY_W'(crop_y);
    entry[FV_FTB_CROPW_LSB+:FV_FTB_CROPW_W] = FV_FTB_CROPW_W'(crop_w);
    entry[FV_FTB_CROPH_LSB+:FV_FTB_CROPH_W] = FV_FTB_CROPH_W'(crop_h);
    entry[FV_FTB_SFMT_LSB+:FV_FTB_SFMT_W]   = nv12 ? FV_SFMT_NV12 : FV_SFMT_I420;
    entry[FV_FTB_SRCY_LSB+:FV_FTB_SRCY_W]   = FV_FTB_SRCY_W'(base[0]);
    entry[FV_FTB_SRCU_LSB+:FV_FTB_SRCU_W]   = FV_FTB_SRCU_W'(base[1]);
    entry[FV_FTB_SRCV_LSB+:FV_FTB_SRCV_W]   = FV_FTB_SRCV_W'(base[2]);
    entry[FV_FTB_SSTRY_LSB+:FV_FTB_SSTRY_W] = FV_FTB_SSTRY_W'(y_stride);
    entry[FV_FTB_SSTRC_LSB+:FV_FTB_SSTRC_W] = FV_FTB_SSTRC_W'(c_stride);
  endfunction

  // MB header of the MB at coding-order position k: position fields and the flags of
  // doc/interfaces.rst (MB command) that follow from the position, other fields random
  function logic [FV_MBH_W-1:0] mbh(int k);
    logic [FV_MBH_W-1:0] h;
    logic [FV_MBF_N-1:0] f;
    for (int i = 0; i < FV_MBH_W; i += 32) h[i+:32] = $urandom;
    f                                 = FV_MBF_N'($urandom);
    f[FV_MBF_FRM_FIRST]               = (k == 0);
    f[FV_MBF_FRM_LAST]                = (k == mbs() - 1);
    f[FV_MBF_RUN_FIRST]               = (k == 0);
    f[FV_MBF_RUN_LAST]                = (k == mbs() - 1);
    f[FV_MBF_GRP_FIRST]               = grp_first[k];
    f[FV_MBF_GRP_LAST]                = grp_last[k];
    f[FV_MBF_ROW_FIRST]               = (mb_x[k] == 0);
    f[FV_MBF_ROW_LAST]                = (mb_x[k] == wmb - 1);
    h[FV_MBH_TAG_LSB+:FV_MBH_TAG_W]   = FV_MBH_TAG_W'(tag);
    h[FV_MBH_CH_LSB+:FV_MBH_CH_W]     = FV_MBH_CH_W'(ch);
    h[FV_MBH_FT_LSB+:FV_MBH_FT_W]     = FV_MBH_FT_W'(ft);
    h[FV_MBH_MBX_LSB+:FV_MBH_MBX_W]   = FV_MBH_MBX_W'(mb_x[k]);
    h[FV_MBH_MBY_LSB+:FV_MBH_MBY_W]   = FV_MBH_MBY_W'(mb_y[k]);
    h[FV_MBH_POS_LSB+:FV_MBH_POS_W]   = FV_MBH_POS_W'(k);
    h[FV_MBH_GROW_LSB+:FV_MBH_GROW_W] = FV_MBH_GROW_W'(mb_y[k] % 4);
    h[FV_MBH_FLG_LSB+:FV_MBH_FLG_W]   = f;
    h[FV_MBH_QP_LSB+:FV_MBH_QP_W]     = FV_MBH_QP_W'($urandom_range(0, 51));
    return h;
  endfunction

  // Read requests of the MB at position k (doc/src.rst, set-up and row requests)
  function void reqs(int k, ref fv_src_ut_req q[$]);
    longint       a    [3];
    int           nb   [3];
    int           vrows[3];
    int           nrows[3];
    int           n;
    int           ry;
    int           lx;
    int           ly;
    int           cx;
    int           cy;
    int           ux;
    fv_src_ut_req e;
    lx       = crop_x + 16 * mb_x[k];
    ly       = crop_y + 16 * mb_y[k];
    n        = (crop_w - 16 * mb_x[k] < 16) ? crop_w - 16 * mb_x[k] : 16;
    ry       = (crop_h - 16 * mb_y[k] < 16) ? crop_h - 16 * mb_y[k] : 16;
    cx       = crop_x / 2 + 8 * mb_x[k];
    cy       = crop_y / 2 + 8 * mb_y[k];
    a[0]     = base[0] + longint'(ly) * y_stride + longint'(lx);
    ux       = nv12 ? lx : cx;
    a[1]     = base[1] + longint'(cy) * c_stride + longint'(ux);
    a[2]     = base[2] + longint'(cy) * c_stride + longint'(cx);
    nb[0]    = n;
    nb[1]    = nv12 ? n : n / 2;
    nb[2]    = n / 2;
    nrows[0] = 16;
    nrows[1] = 8;
    nrows[2] = 8;
    vrows[0] = ry;
    vrows[1] = ry / 2;
    vrows[2] = ry / 2;
    for (int p = 0; p < nplanes(); p++) begin
      for (int r = 0; r < nrows[p]; r++) begin
        longint ra;
        longint start;
        longint stop;
        int     off;
        int     cnt;
        int     rr;
        rr    = (r < vrows[p]) ? r : vrows[p] - 1;
        ra    = a[p] + longint'(rr) * longint'(stride(p));
        off   = int'(ra % longint'(FV_MEM_BEAT_B));
        start = ra - longint'(off);
        cnt   = ((off + nb[p] - 1) / FV_MEM_BEAT_B) + 1;
        stop  = start + longint'(cnt * FV_MEM_BEAT_B);
        if ((start >> 12) != ((stop - 1) >> 12)) begin
          longint bnd;
          bnd = ((start >> 12) + 1) << 12;
          e = new(start, int'((bnd - start) / longint'(FV_MEM_BEAT_B)), p, r, 1'b0, nv12, ch, tag);
          q.push_back(e);
          e = new(bnd, int'((stop - bnd) / longint'(FV_MEM_BEAT_B)), p, r, 1'b1, nv12, ch, tag);
          q.push_back(e);
        end else begin
          e = new(start, cnt, p, r, 1'b1, nv12, ch, tag);
          q.push_back(e);
        end
      end
    end
  endfunction

  // 1 when [addr, addr + len) lies inside one picture row of one of the frame's planes
  function bit inside_rows(longint addr, int len);
    for (int p = 0; p < nplanes(); p++) begin
      longint off;
      longint row;
      off = addr - base[p];
      if (off < 0 || off >= longint'(rows[p]) * stride(p)) continue;
      row = off / longint'(stride(p));
      return (row >= longint'(row0[p])) && (off + longint'(len) <= (row + 1) * longint'(stride(p)));
    end
    return 1'b0;
  endfunction

  // The memory byte at addr when a plane of the frame holds it
  function bit mem_byte(longint addr, output byte unsigned v);
    for (int p = 0; p < nplanes(); p++) begin
      longint off;
      off = addr - base[p];
      if (off >= 0 && off < longint'(plane[p].size())) begin
        v = plane[p][off];
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Expected slot word w (FV_SRCW layout) of the MB at position k, from the model
  function logic [FV_BUF_W-1:0] word(int k, int w);
    logic [FV_BUF_W-1:0] d;
    int                  x0;
    int                  y0;
    x0 = mb_x[k];
    y0 = mb_y[k];
    for (int i = 0; i < 16; i++) begin
      int v;
      if (w < FV_SRCW_CB0) begin
        v = srcut_pix(tag, 0, 16 * x0 + i, 16 * y0 + w);
      end else begin
        int p;
        int kk;
        p  = (w < FV_SRCW_CR0) ? 1 : 2;
        kk = (p == 1) ? w - FV_SRCW_CB0 : w - FV_SRCW_CR0;
        v  = srcut_pix(tag, p, 8 * x0 + i % 8, 8 * y0 + 2 * kk + i / 8);
      end
      if (v < 0) fv_ut_report::fail("model pixel outside the coded frame");
      // an aborted frame's reads return zero data, which src assembles like any other
      if (drop) v = 0;
      d[8*i+:8] = 8'(v);
    end
    return d;
  endfunction

  // Expected subsampled pixels of the MB at position k (element 4j + i), from the model
  function logic [FV_SUBMB_SUB_N*FV_SUBMB_SUB_W-1:0] sub(int k);
    logic [FV_SUBMB_SUB_N*FV_SUBMB_SUB_W-1:0] s;
    for (int j = 0; j < 4; j++) begin
      for (int i = 0; i < 4; i++) begin
        int v;
        v = srcut_sub(tag, mb_x[k], mb_y[k], i, j);
        if (v < 0) fv_ut_report::fail("model subsampled pixel outside the coded frame");
        if (drop) v = 0;
        s[(4*j+i)*FV_SUBMB_SUB_W+:FV_SUBMB_SUB_W] = FV_SUBMB_SUB_W'(v);
      end
    end
    return s;
  endfunction

  function string describe();
    return $sformatf(
      "frame %0d tag %0d ch %0d %s %0dx%0d MBs crop (%0d,%0d) %0dx%0d strides %0d/%0d",
      seq,
      tag,
      ch,
      nv12 ? "NV12" : "I420",
      wmb,
      hmb,
      crop_x,
      crop_y,
      crop_w,
      crop_h,
      y_stride,
      c_stride
    );
  endfunction
endclass
