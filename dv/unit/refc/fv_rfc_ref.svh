// fv_rfc_ref: one reference frame (luma) in tiled format (doc/formats.rst, Tiled
// reconstruction) at byte address base: pixel (i, j) of MB (mbx, mby) at
// base + 256 (mby W_mb + mbx) + 16 j + i. px() gives Ref(X, Y) with the boundary padding of
// doc/belt.rst (coordinates clamped to the coded frame); s6() the 4x4 average of
// doc/algorithms-me.rst ((sum of 16 pixels) >> 6).
class fv_rfc_ref;
  int           w_mb;
  int           h_mb;
  longint       base;
  byte unsigned pix  [];  // raster, 16 w_mb pixels per row

  // Pixels: a position gradient plus noise, so that both the full-resolution pixels and the
  // 4x4 averages differ between neighboring positions.
  function new(int w_mb, int h_mb, longint base);
    this.w_mb = w_mb;
    this.h_mb = h_mb;
    this.base = base;
    pix       = new[256 * w_mb * h_mb];
    for (int y = 0; y < 16 * h_mb; y++) begin
      for (int x = 0; x < 16 * w_mb; x++) begin
        pix[y*16*w_mb+x] = 8'((5 * x + 3 * y + $urandom_range(0, 63)) % 256);
      end
    end
  endfunction

  function int px(int x, int y);
    int cx = (x < 0) ? 0 : (x > 16 * w_mb - 1) ? 16 * w_mb - 1 : x;
    int cy = (y < 0) ? 0 : (y > 16 * h_mb - 1) ? 16 * h_mb - 1 : y;
    return int'(pix[cy*16*w_mb+cx]);
  endfunction

  function int s6(int x0, int y0);
    int sum = 0;
    for (int j = 0; j < 4; j++) begin
      for (int i = 0; i < 4; i++) sum += px(x0 + i, y0 + j);
    end
    return sum >> 6;
  endfunction

  function bit holds(longint addr);
    return addr >= base && addr < base + 256 * longint'(w_mb * h_mb);
  endfunction

  // Byte at a memory address inside the frame's tiles
  function byte unsigned mem_byte(longint addr);
    longint off = addr - base;
    int     t = int'(off / 256);
    int     b = int'(off % 256);
    int     mbx = t % w_mb;
    int     mby = t / w_mb;
    return pix[(16*mby+b/16)*16*w_mb+16*mbx+b%16];
  endfunction
endclass
