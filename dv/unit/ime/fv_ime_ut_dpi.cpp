// fv_ime_ut_dpi: DPI-C glue of the coarse-search testbench. Holds, per frame (its index in the
// test), the current picture and one reference picture per list (the testbench's stimulus:
// flat, noise or smooth texture; the current picture is the list-0 reference moved by a global
// motion plus noise)
// and answers with the reference model: Cur6 of an MB by fvm::sub6, the subsampled reference
// Ref6 by fvm::SubPlane (doc/algorithms-me.rst, 4x4 averaging to 6-bit pixels) and the coarse
// search of one list by fvm::coarse_search (doc/algorithms-me.rst, search center and coarse
// search). Only int scalars cross the boundary; a call with a bad frame or list returns -1.
#include <cmath>
#include <cstdint>
#include <vector>

#include "fvm_me.h"
#include "fvm_sched.h"
#include "fvm_types.h"

namespace {

constexpr int kFrames = 4096;
constexpr int kTexFlat = 0;
constexpr int kTexNoise = 1;
constexpr int kTexSmooth = 2;

struct Pictures {
  fvm::Plane cur;
  fvm::Plane ref[2];
  fvm::SubPlane ref6[2];
};

std::vector<Pictures> g_pic(kFrames);
fvm::EncConfig g_cfg = fvm::EncConfig::multicam();
fvm::CoarseResult g_res;
uint32_t g_rng = 1;

uint32_t rnd() {
  g_rng ^= g_rng << 13;
  g_rng ^= g_rng >> 17;
  g_rng ^= g_rng << 5;
  return g_rng;
}

bool pic_ok(int pic) { return pic >= 0 && pic < kFrames; }
bool list_ok(int list) { return list == 0 || list == 1; }

int clamp255(int v) { return v < 0 ? 0 : (v > 255 ? 255 : v); }

}  // namespace

extern "C" {

// Selects the configuration: 0 multi-camera, 1 sensor-node.
int imeut_cfg(int sensor) {
  g_cfg = sensor ? fvm::EncConfig::sensor_node() : fvm::EncConfig::multicam();
  return 0;
}

// Builds the reference picture of a list: w x h luma pixels of a texture, from a seed; a flat
// texture has the value `level`.
int imeut_ref(int pic, int list, int w, int h, int texture, int level, int seed) {
  if (!pic_ok(pic) || !list_ok(list) || w <= 0 || h <= 0) return -1;
  g_rng = uint32_t(seed) * 2654435761u + 1u;
  if (g_rng == 0) g_rng = 1;
  fvm::Plane& p = g_pic[size_t(pic)].ref[list];
  p = fvm::Plane(w, h);
  const double fx = 0.05 + 0.2 * double(rnd() % 100) / 100.0;
  const double fy = 0.05 + 0.2 * double(rnd() % 100) / 100.0;
  const double ph = double(rnd() % 628) / 100.0;
  for (int y = 0; y < h; ++y) {
    for (int x = 0; x < w; ++x) {
      int v = level;
      if (texture == kTexNoise) {
        v = int(rnd() & 255);
      } else if (texture == kTexSmooth) {
        v = 128 + int(70.0 * std::sin(fx * x + ph) * std::cos(fy * y)) + int(rnd() % 9) - 4;
      }
      p.at(x, y) = uint8_t(clamp255(v));
    }
  }
  g_pic[size_t(pic)].ref6[list] = fvm::SubPlane(p);
  return 0;
}

// Builds the current picture of a frame: the list-0 reference at (x + dx, y + dy) with the
// standard's coordinate clamp, plus noise of amplitude `noise` (0: none); a flat current
// picture (flat >= 0) has that value everywhere.
int imeut_cur(int pic, int dx, int dy, int noise, int flat, int seed) {
  if (!pic_ok(pic)) return -1;
  const fvm::Plane& r = g_pic[size_t(pic)].ref[0];
  if (r.width == 0) return -1;
  g_rng = uint32_t(seed) * 2246822519u + 7u;
  if (g_rng == 0) g_rng = 1;
  fvm::Plane& c = g_pic[size_t(pic)].cur;
  c = fvm::Plane(r.width, r.height);
  for (int y = 0; y < r.height; ++y) {
    for (int x = 0; x < r.width; ++x) {
      int v = flat >= 0 ? flat : r.clamped(x + dx, y + dy);
      if (noise > 0) v += int(rnd() % uint32_t(2 * noise + 1)) - noise;
      c.at(x, y) = uint8_t(clamp255(v));
    }
  }
  return 0;
}

// Cur6(i, j) of the MB at (mbx, mby): element 4 j + i of the source record.
int imeut_cur6(int pic, int mbx, int mby, int i, int j) {
  if (!pic_ok(pic) || i < 0 || i > 3 || j < 0 || j > 3) return -1;
  const fvm::Plane& c = g_pic[size_t(pic)].cur;
  int x = 16 * mbx + 4 * i;
  int y = 16 * mby + 4 * j;
  if (x < 0 || y < 0 || x + 4 > c.width || y + 4 > c.height) return -1;
  return fvm::sub6(&c.data[size_t(y) * c.width + x], c.width);
}

// Ref6(gx, gy) of a list (absolute grid position; outside the picture the padding values).
int imeut_ref6(int pic, int list, int gx, int gy) {
  if (!pic_ok(pic) || !list_ok(list) || g_pic[size_t(pic)].ref[list].width == 0) return -1;
  return g_pic[size_t(pic)].ref6[list].at(gx, gy);
}

// Coarse search of one list of one MB by the model; the results are read with imeut_res.
int imeut_search(int pic, int list, int bframe, int mbx, int mby, int wmb, int hmb, int qp,
                 int level_idc, int pmv_x, int pmv_y, int bt) {
  if (!pic_ok(pic) || !list_ok(list) || g_pic[size_t(pic)].ref[list].width == 0) return -1;
  fvm::MeInput in;
  in.cfg = &g_cfg;
  in.bframe = bframe != 0;
  in.mbx = mbx;
  in.mby = mby;
  in.width = 16 * wmb;
  in.height = 16 * hmb;
  in.qp = qp;
  in.level_idc = level_idc;
  in.ref[list] = &g_pic[size_t(pic)].ref[list];
  in.ref6[list] = &g_pic[size_t(pic)].ref6[list];
  in.pmv[list] = fvm::Mv(pmv_x, pmv_y);
  in.bt[list] = bt;
  uint8_t cur6[16];
  for (int j = 0; j < 4; ++j) {
    for (int i = 0; i < 4; ++i) {
      int v = imeut_cur6(pic, mbx, mby, i, j);
      if (v < 0) return -1;
      cur6[4 * j + i] = uint8_t(v);
    }
  }
  g_res = fvm::coarse_search(in, list, cur6);
  return 0;
}

// Result of the last search: 0, 1 center gx, gy (grid); 2, 3 BEST1 x, y; 4, 5 BEST2 x, y
// (quarter-pel); 6, 7 their costs; 8 the number of candidates.
int imeut_res(int index) {
  switch (index) {
    case 0: return g_res.gx;
    case 1: return g_res.gy;
    case 2: return g_res.best[0].x;
    case 3: return g_res.best[0].y;
    case 4: return g_res.best[1].x;
    case 5: return g_res.best[1].y;
    case 6: return g_res.cost[0];
    case 7: return g_res.cost[1];
    case 8: return g_res.candidates;
    default: return -1;
  }
}

}  // extern "C"

extern "C" {

// Coarse cost SAT((SAD6 << 6) + MVC) of the quarter-pel MV (mv_x, mv_y) of the MB at (mbx,
// mby) against list l's reference and the predictor (pmv_x, pmv_y), by the model's functions;
// used to describe a mismatching record.
int imeut_cost(int pic, int list, int mbx, int mby, int qp, int pmv_x, int pmv_y, int mv_x,
               int mv_y) {
  if (!pic_ok(pic) || !list_ok(list) || g_pic[size_t(pic)].ref[list].width == 0) return -1;
  int sad = 0;
  for (int j = 0; j < 4; ++j) {
    for (int i = 0; i < 4; ++i) {
      int c = imeut_cur6(pic, mbx, mby, i, j);
      const fvm::SubPlane& r6 = g_pic[size_t(pic)].ref6[list];
      int r = r6.at(4 * mbx + (mv_x >> 4) + i, 4 * mby + (mv_y >> 4) + j);
      sad += c > r ? c - r : r - c;
    }
  }
  return fvm::sat_cost((int64_t(sad) << 6) +
                       fvm::mv_cost(qp, fvm::Mv(mv_x, mv_y), fvm::Mv(pmv_x, pmv_y)));
}

}  // extern "C"
