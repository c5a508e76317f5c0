// fv_fme_ut_dpi: DPI-C glue of the fractional-search testbench. Holds one frame of stimulus
// (the reference picture of each list and the current picture: the list-0 reference moved by a
// global motion plus noise; in B frames the list-1 reference is the current picture moved the
// other way plus noise) and answers with the reference model: the padded reference pixel (the
// standard's coordinate clamp, as the belt's padding holds it), the current luma, and the
// motion search of one MB by fvm::motion_search with the frame's fractional-search enable
// (doc/algorithms-me.rst: refinement, mode filtering, fractional search, bi-prediction,
// delivered results and the fractional-search enable). Only int scalars cross the boundary; a
// call before a frame exists or with a bad list returns -1.
#include <cmath>
#include <cstdint>
#include <exception>

#include "fvm_me.h"
#include "fvm_sched.h"
#include "fvm_types.h"

namespace {

constexpr int kTexNoise = 1;
constexpr int kTexSmooth = 2;

fvm::EncConfig g_cfg = fvm::EncConfig::multicam();
fvm::Plane g_ref[2];
fvm::Plane g_cur;
fvm::MeResult g_res;
bool g_have = false;
uint32_t g_rng = 1;

uint32_t rnd() {
  g_rng ^= g_rng << 13;
  g_rng ^= g_rng >> 17;
  g_rng ^= g_rng << 5;
  return g_rng;
}

int clamp255(int v) { return v < 0 ? 0 : (v > 255 ? 255 : v); }

void texture(fvm::Plane& p, int tex, int level) {
  const double fx = 0.05 + 0.25 * double(rnd() % 100) / 100.0;
  const double fy = 0.05 + 0.25 * double(rnd() % 100) / 100.0;
  const double ph = double(rnd() % 628) / 100.0;
  for (int y = 0; y < p.height; ++y) {
    for (int x = 0; x < p.width; ++x) {
      int v = level;
      if (tex == kTexNoise) {
        v = int(rnd() & 255);
      } else if (tex == kTexSmooth) {
        v = 128 + int(70.0 * std::sin(fx * x + ph) * std::cos(fy * y)) + int(rnd() % 9) - 4;
      }
      p.at(x, y) = uint8_t(clamp255(v));
    }
  }
}

void moved(const fvm::Plane& src, fvm::Plane& dst, int dx, int dy, int noise) {
  dst = fvm::Plane(src.width, src.height);
  for (int y = 0; y < src.height; ++y) {
    for (int x = 0; x < src.width; ++x) {
      int v = src.clamped(x + dx, y + dy);
      if (noise > 0) v += int(rnd() % uint32_t(2 * noise + 1)) - noise;
      dst.at(x, y) = uint8_t(clamp255(v));
    }
  }
}

}  // namespace

extern "C" {

// Selects the configuration: 0 multi-camera, 1 sensor-node.
int fmeut_cfg(int sensor) {
  g_cfg = sensor ? fvm::EncConfig::sensor_node() : fvm::EncConfig::multicam();
  return 0;
}

// Builds a frame of w x h luma pixels: texture 0 flat (value level), 1 noise, 2 smooth; the
// current picture is the list-0 reference at (x + dx, y + dy) plus noise of amplitude noise;
// the list-1 reference is the current picture at (x + dx, y - dy) plus noise.
int fmeut_frame(int w, int h, int tex, int level, int dx, int dy, int noise, int seed) {
  if (w <= 0 || h <= 0) return -1;
  g_rng = uint32_t(seed) * 2654435761u + 1u;
  if (g_rng == 0) g_rng = 1;
  g_ref[0] = fvm::Plane(w, h);
  texture(g_ref[0], tex, level);
  moved(g_ref[0], g_cur, dx, dy, noise);
  moved(g_cur, g_ref[1], dx, -dy, noise);
  g_have = false;
  return 0;
}

// Reference pixel of a list at frame coordinates (x, y), clamped into the picture.
int fmeut_ref(int list, int x, int y) {
  if ((list != 0 && list != 1) || g_ref[list].width == 0) return -1;
  return g_ref[list].clamped(x, y);
}

// Current luma pixel at frame coordinates (x, y).
int fmeut_cur(int x, int y) {
  if (g_cur.width == 0 || x < 0 || y < 0 || x >= g_cur.width || y >= g_cur.height) return -1;
  return g_cur.at(x, y);
}

// Motion search of the MB at (mbx, mby) by the model, with FME_ON = fme_on; the results are
// read with fmeut_get.
int fmeut_search(int bframe, int mbx, int mby, int qp, int level_idc, int pmv0x, int pmv0y,
                 int pmv1x, int pmv1y, int bt0, int bt1, int fme_on) {
  if (g_ref[0].width == 0) return -1;
  static uint8_t cur[256];
  for (int j = 0; j < 16; ++j) {
    for (int i = 0; i < 16; ++i) {
      int v = fmeut_cur(16 * mbx + i, 16 * mby + j);
      if (v < 0) return -1;
      cur[16 * j + i] = uint8_t(v);
    }
  }
  static fvm::SubPlane sub0;
  static fvm::SubPlane sub1;
  sub0 = fvm::SubPlane(g_ref[0]);
  if (bframe) sub1 = fvm::SubPlane(g_ref[1]);
  fvm::MeInput in;
  in.cfg = &g_cfg;
  in.bframe = bframe != 0;
  in.mbx = mbx;
  in.mby = mby;
  in.width = g_ref[0].width;
  in.height = g_ref[0].height;
  in.qp = qp;
  in.level_idc = level_idc;
  in.cur = cur;
  in.ref[0] = &g_ref[0];
  in.ref[1] = bframe ? &g_ref[1] : nullptr;
  in.ref6[0] = &sub0;
  in.ref6[1] = bframe ? &sub1 : nullptr;
  in.pmv[0] = fvm::Mv(pmv0x, pmv0y);
  in.pmv[1] = fvm::Mv(pmv1x, pmv1y);
  in.bt[0] = bt0;
  in.bt[1] = bt1;
  in.fme_on = fme_on != 0;
  try {
    g_res = fvm::motion_search(in);
  } catch (const std::exception&) {
    g_have = false;
    return -1;
  }
  g_have = true;
  return 0;
}

// Results of the last search, list l, PIDX p, index k:
//   5, 6 refined MV x, y (quarter-pel); 7 refined cost CI; 8 owning window N; 9 kept neighbor
//   cost k (FV_NC_* order, the maximum cost where the neighbor is unavailable); 10 selected
//   type k; 11 windows of list l; 12, 13 window k's candidate x, y (quarter-pel);
//   20 delivered VLD of p; 21 delivered direction PD; 22, 23 delivered MV of list l x, y
//   (zero for a list the direction does not use); 24 delivered cost; 25 fractional cost CF of
//   list l; 26, 27 fractional MV of list l x, y; 28 bi-prediction cost; 29 winning fractional
//   candidate of list l (0 .. 4 T, 5 .. 11 Q).
int fmeut_get(int field, int l, int p, int k) {
  static const int nc_ex[8] = {-1, 0, 1, -1, 1, -1, 0, 1};
  static const int nc_ey[8] = {-1, -1, -1, 0, 0, 1, 1, 1};
  if (!g_have) return -1;
  const fvm::MeResult& r = g_res;
  l &= 1;
  if (p < 0 || p > 8) p = 0;
  const fvm::RefineResult& rr = r.refine[l][p];
  const fvm::MePart& mp = r.part[p];
  const fvm::FracResult& fr = r.frac[l][p];
  switch (field) {
    case 5: return rr.mi.x * 4;
    case 6: return rr.mi.y * 4;
    case 7: return rr.ci;
    case 8: return rr.n;
    case 9: {
      int e = k & 7;
      return rr.nc_avail[nc_ey[e] + 1][nc_ex[e] + 1] ? rr.nc[nc_ey[e] + 1][nc_ex[e] + 1]
                                                     : fvm::kCostMax;
    }
    case 10: return r.types[k & 1];
    case 11: return r.ncand[l];
    case 12: return r.cand[k & 3].x * 4;
    case 13: return r.cand[k & 3].y * 4;
    case 20: return mp.valid ? 1 : 0;
    case 21: return mp.pd;
    case 22: return mp.mv[l].x;
    case 23: return mp.mv[l].y;
    case 24: return mp.cost;
    case 25: return fr.cost;
    case 26: return fr.mv.x;
    case 27: return fr.mv.y;
    case 28: return r.bi_cost[p];
    case 29: return fr.cand;
    default: return -1;
  }
}

}  // extern "C"
