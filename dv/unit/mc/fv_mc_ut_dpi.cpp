// fv_mc_ut_dpi: DPI-C glue of the motion compensation unit testbench. Holds the reference
// pictures of the test (4:2:0 frames of the coded size, filled from a seed), serves their
// padded luma samples (doc/belt.rst, Boundary padding: coordinates clamped into the coded
// picture) and the bytes of their chroma tiles (doc/formats.rst, Tiled reconstruction: one
// 128-byte tile per MB, 8 rows of 16 bytes, Cb at even and Cr at odd bytes), and computes the
// expected prediction of one MB with the reference model (fvm::mc_partition per 8x8 quadrant,
// default bi-prediction average). Only int scalars cross the boundary.
#include <cstdint>
#include <cstdio>
#include <exception>
#include <map>

#include "fvm_mc.h"
#include "fvm_types.h"

namespace {

std::map<int, fvm::Frame> g_pics;

struct Quad {
  bool use[2] = {false, false};
  fvm::Mv mv[2];
};

Quad g_quad[4];
uint8_t g_pred[384];  // Y raster 16x16 at 0, Cb raster 8x8 at 256, Cr raster 8x8 at 320

uint32_t lcg_next(uint32_t& s) {
  s = s * 1664525u + 1013904223u;
  return s >> 8;
}

}  // namespace

extern "C" {

// Creates (or replaces) picture id of w_mb x h_mb MBs. style 0: independent random samples;
// style 1: a smooth gradient with small noise (rounding paths near equal neighbours).
void mcut_pic_new(int id, int w_mb, int h_mb, int seed, int style) {
  fvm::Frame f(16 * w_mb, 16 * h_mb);
  uint32_t s = uint32_t(seed) * 2654435761u + 12345u;
  fvm::Plane* planes[3] = {&f.y, &f.cb, &f.cr};
  for (int p = 0; p < 3; ++p) {
    fvm::Plane& pl = *planes[p];
    int gx = int(lcg_next(s) % 7) - 3;
    int gy = int(lcg_next(s) % 7) - 3;
    int base = int(lcg_next(s) % 256);
    for (int y = 0; y < pl.height; ++y) {
      for (int x = 0; x < pl.width; ++x) {
        int v;
        if (style == 0) {
          v = int(lcg_next(s) & 255);
        } else {
          v = base + gx * x + gy * y + int(lcg_next(s) % 9) - 4;
        }
        pl.at(x, y) = fvm::clip1(v);
      }
    }
  }
  g_pics[id] = f;
}

// Luma sample of picture id at (x, y), coordinates clamped into the coded picture; -1 for an
// unknown picture.
int mcut_luma(int id, int x, int y) {
  auto it = g_pics.find(id);
  if (it == g_pics.end()) return -1;
  return it->second.y.clamped(x, y);
}

// Byte at offset off of picture id's chroma tile buffer (128 W_mb H_mb bytes); -1 outside it.
int mcut_cbyte(int id, int off) {
  auto it = g_pics.find(id);
  if (it == g_pics.end()) return -1;
  const fvm::Frame& f = it->second;
  int w_mb = f.width() / 16;
  int h_mb = f.height() / 16;
  if (off < 0 || off >= 128 * w_mb * h_mb) return -1;
  int tile = off / 128;
  int row = (off % 128) / 16;
  int b = off % 16;
  int x = 8 * (tile % w_mb) + b / 2;
  int y = 8 * (tile / w_mb) + row;
  return (b % 2 == 0) ? f.cb.at(x, y) : f.cr.at(x, y);
}

// Chroma sample of picture id, plane c (0 Cb, 1 Cr) at (x, y), coordinates clamped into the
// coded picture; -1 for an unknown picture.
int mcut_csample(int id, int c, int x, int y) {
  auto it = g_pics.find(id);
  if (it == g_pics.end()) return -1;
  return (c == 0 ? it->second.cb : it->second.cr).clamped(x, y);
}

void mcut_mb_clear() {
  for (Quad& q : g_quad) q = Quad();
}

// Motion of quadrant q (raster 8x8), list l: use, MV in quarter samples.
void mcut_mb_quad(int q, int l, int use, int mvx, int mvy) {
  if (q < 0 || q > 3 || l < 0 || l > 1) return;
  g_quad[q].use[l] = use != 0;
  g_quad[q].mv[l] = fvm::Mv(mvx, mvy);
}

// Expected prediction of MB (mbx, mby) from pictures id0 (L0) and id1 (L1); 0 on success.
int mcut_mb_run(int id0, int id1, int mbx, int mby) {
  try {
    auto i0 = g_pics.find(id0);
    auto i1 = g_pics.find(id1);
    const fvm::Frame* r0 = i0 == g_pics.end() ? nullptr : &i0->second;
    const fvm::Frame* r1 = i1 == g_pics.end() ? nullptr : &i1->second;
    for (int q = 0; q < 4; ++q) {
      int x0 = 16 * mbx + 8 * (q % 2);
      int y0 = 16 * mby + 8 * (q / 2);
      fvm::mc_partition(r0, r1, g_quad[q].use, g_quad[q].mv, x0, y0, 8, 8, g_pred, g_pred + 256,
                        g_pred + 320);
    }
  } catch (const std::exception& e) {
    std::fprintf(stderr, "mcut_mb_run: %s\n", e.what());
    return -1;
  }
  return 0;
}

// Sample i of the last expected prediction (0..255 Y, 256..319 Cb, 320..383 Cr, raster).
int mcut_mb_get(int i) {
  if (i < 0 || i >= 384) return -1;
  return g_pred[i];
}

}  // extern "C"
