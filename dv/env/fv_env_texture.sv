// fv_env_texture: the project's moving-texture source, deterministic from a seed. The texture is
// value noise of three octaves (cells of 32, 8 and 2 pixels, bilinear at 1/16 pel) with hashed
// bright squares of 16 pixels and per-pixel detail; chroma is low-frequency noise of its own.
// Motions (per frame t, full-pel unless noted):
//   FV_TEX_PAN       the whole picture shows the texture at (x + dx t, y + dy t)
//   FV_TEX_VERTICAL  as PAN with dx = 0
//   FV_TEX_CONVEYOR  luma rows band_y0 .. band_y0 + band_h - 1 move right by dx per frame (a
//                    conveyor; a dx beyond +-64 is beyond the B search range and the belt's
//                    horizontal limit of P search centers), the other rows stand still
//   FV_TEX_ZOOM      scale (256 + zoom t) / 256 about the picture center, zoom in 1/256
class fv_env_texture;

  int unsigned    seed;
  fv_env_motion_e kind;
  int             dx;
  int             dy;
  int             zoom;
  int             band_y0;
  int             band_h;

  // step_x, step_y: dx and dy; zoom_step: zoom. Only the components of the motion kind are
  // kept (dx for PAN and CONVEYOR, dy for PAN and VERTICAL, zoom for ZOOM).
  function new(int unsigned texture_seed, fv_env_motion_e motion, int step_x = 0, int step_y = 0,
               int zoom_step = 0);
    seed    = texture_seed;
    kind    = motion;
    dx      = motion == FV_TEX_PAN || motion == FV_TEX_CONVEYOR ? step_x : 0;
    dy      = motion == FV_TEX_PAN || motion == FV_TEX_VERTICAL ? step_y : 0;
    zoom    = motion == FV_TEX_ZOOM ? zoom_step : 0;
    band_y0 = 16;
    band_h  = 16;
  endfunction

  // 32-bit integer hash (xorshift-multiply finalizer).
  static function int unsigned hash32(int unsigned v);
    v = v ^ (v >> 16);
    v = v * 32'h7feb352d;
    v = v ^ (v >> 15);
    v = v * 32'h846ca68b;
    v = v ^ (v >> 16);
    return v;
  endfunction

  function int lattice(int i, int j, int salt);
    int unsigned k;
    k = (unsigned'(i) * 32'h9E3779B1) ^ (unsigned'(j) * 32'h85EBCA77) ^ (seed * 32'hC2B2AE3D) ^
        unsigned'(salt);
    return int'(hash32(k) & 32'hFF);
  endfunction

  // Bilinear value noise at (uq, vq) in 1/16 pel, cells of 2^cell_log2 pixels: 0 to 255.
  function int smooth(int uq, int vq, int cell_log2, int salt);
    int sh;
    int i;
    int j;
    int fx;
    int fy;
    int s;
    int top;
    int bot;
    sh  = 4 + cell_log2;
    s   = 1 << sh;
    i   = uq >>> sh;
    j   = vq >>> sh;
    fx  = uq - (i <<< sh);
    fy  = vq - (j <<< sh);
    top = lattice(i, j, salt) * (s - fx) + lattice(i + 1, j, salt) * fx;
    bot = lattice(i, j + 1, salt) * (s - fx) + lattice(i + 1, j + 1, salt) * fx;
    // top and bot are below 2^8 * 2^9: the products stay below 2^26.
    return ((top >>> sh) * (s - fy) + (bot >>> sh) * fy) >>> sh;
  endfunction

  static function byte unsigned clip8(int v);
    return fv_env_u8_t'(v < 0 ? 0 : (v > 255 ? 255 : v));
  endfunction

  function byte unsigned luma_at(int uq, int vq);
    int v;
    int px;
    int py;
    px = uq >>> 4;
    py = vq >>> 4;
    v  = (smooth(uq, vq, 5, 1) * 128 + smooth(uq, vq, 3, 2) * 77 + smooth(uq, vq, 1, 3) * 51) >>> 8;
    if ((lattice(px >>> 4, py >>> 4, 4) & 3) == 0) v += 48;
    v += (lattice(px, py, 5) & 15) - 8;
    return clip8(v);
  endfunction

  function byte unsigned chroma_at(int uq, int vq, int salt);
    return clip8(128 + ((smooth(uq, vq, 4, salt) - 128) >>> 1));
  endfunction

  // Texture coordinates (1/16 pel) of luma position (x, y) in frame t of a w x h picture.
  function void map(int t, int x, int y, int w, int h, output int uq, output int vq);
    case (kind)
      FV_TEX_CONVEYOR: begin
        uq = 16 * ((y >= band_y0 && y < band_y0 + band_h) ? x - dx * t : x);
        vq = 16 * y;
      end
      FV_TEX_ZOOM: begin
        int s;
        s  = 256 + zoom * t;
        uq = 8 * w + ((x - w / 2) * 4096) / s;
        vq = 8 * h + ((y - h / 2) * 4096) / s;
      end
      FV_TEX_PAN, FV_TEX_VERTICAL: begin
        uq = 16 * (x + dx * t);
        vq = 16 * (y + dy * t);
      end
      default: begin
        uq = 16 * x;
        vq = 16 * y;
      end
    endcase
  endfunction

  // Frame t of a w x h picture (w and h even).
  function fv_env_frame frame(int t, int w, int h);
    fv_env_frame f = new(w, h);
    int          uq;
    int          vq;
    for (int y = 0; y < h; y++) begin
      for (int x = 0; x < w; x++) begin
        map(t, x, y, w, h, uq, vq);
        f.set(0, x, y, luma_at(uq, vq));
      end
    end
    for (int y = 0; y < h / 2; y++) begin
      for (int x = 0; x < w / 2; x++) begin
        map(t, 2 * x, 2 * y, w, h, uq, vq);
        f.set(1, x, y, chroma_at(uq, vq, 11));
        f.set(2, x, y, chroma_at(uq, vq, 13));
      end
    end
    f.poc = 2 * t;
    return f;
  endfunction

endclass
