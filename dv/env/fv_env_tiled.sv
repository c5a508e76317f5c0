// fv_env_tiled: reads a tiled reconstruction from the memory model and untiles it (doc/formats.rst,
// tiled reconstruction): luma 256-byte tiles of 16 x 16, chroma 128-byte tiles of 8 rows of 16
// bytes with Cb and Cr interleaved, both in raster MB order. The result covers the coded size
// (16 W_mb x 16 H_mb, pixels beyond the crop included).
class fv_env_tiled;

  static function fv_env_addr_t luma_addr(fv_env_addr_t rec_y, int w_mb, int x, int y);
    int o = 256 * ((y / 16) * w_mb + x / 16) + 16 * (y % 16) + (x % 16);
    return rec_y + fv_env_addr_t'(o);
  endfunction

  // Cb address of chroma sample (x, y); Cr is the next byte.
  static function fv_env_addr_t chroma_addr(fv_env_addr_t rec_c, int w_mb, int x, int y);
    int o = 128 * ((y / 8) * w_mb + x / 8) + 16 * (y % 8) + 2 * (x % 8);
    return rec_c + fv_env_addr_t'(o);
  endfunction

  // The coded frame at rec_y / rec_c; unwritten counts the bytes the memory model never had
  // written (they read as its fill value).
  static function fv_env_frame read(fv_axi_pkg::fv_axi_mem_store mem, fv_env_addr_t rec_y,
                                    fv_env_addr_t rec_c, int w_mb, int h_mb, output int unwritten);
    fv_env_frame  f = new(16 * w_mb, 16 * h_mb);
    fv_env_addr_t a;
    unwritten = 0;
    for (int y = 0; y < 16 * h_mb; y++) begin
      for (int x = 0; x < 16 * w_mb; x++) begin
        a = luma_addr(rec_y, w_mb, x, y);
        unwritten += int'(!mem.written(a));
        f.set(0, x, y, mem.read_byte(a));
      end
    end
    for (int y = 0; y < 8 * h_mb; y++) begin
      for (int x = 0; x < 8 * w_mb; x++) begin
        a = chroma_addr(rec_c, w_mb, x, y);
        unwritten += int'(!mem.written(a)) + int'(!mem.written(a + 1));
        f.set(1, x, y, mem.read_byte(a));
        f.set(2, x, y, mem.read_byte(a + 1));
      end
    end
    return f;
  endfunction

endclass
