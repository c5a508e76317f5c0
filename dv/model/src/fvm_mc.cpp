// Fulmar-VENC reference model: motion-compensated prediction.
#include "fvm_mc.h"

#include <stdexcept>

namespace fvm {

namespace {

int tap6(int e, int f, int g, int h, int i, int j) {
  return e - 5 * f + 20 * g + 20 * h - 5 * i + j;
}

// Intermediate (unrounded) horizontal half-sample value b1 at (x + 1/2, y).
int b1_at(const Plane& r, int x, int y) {
  return tap6(r.clamped(x - 2, y), r.clamped(x - 1, y), r.clamped(x, y), r.clamped(x + 1, y),
              r.clamped(x + 2, y), r.clamped(x + 3, y));
}

// Intermediate vertical half-sample value h1 at (x, y + 1/2).
int h1_at(const Plane& r, int x, int y) {
  return tap6(r.clamped(x, y - 2), r.clamped(x, y - 1), r.clamped(x, y), r.clamped(x, y + 1),
              r.clamped(x, y + 2), r.clamped(x, y + 3));
}

int b_at(const Plane& r, int x, int y) { return clip1((b1_at(r, x, y) + 16) >> 5); }
int h_at(const Plane& r, int x, int y) { return clip1((h1_at(r, x, y) + 16) >> 5); }

// Centre half-sample j at (x + 1/2, y + 1/2) from the vertical 6-tap of intermediate b1.
int j_at(const Plane& r, int x, int y) {
  int j1 = tap6(b1_at(r, x, y - 2), b1_at(r, x, y - 1), b1_at(r, x, y), b1_at(r, x, y + 1),
                b1_at(r, x, y + 2), b1_at(r, x, y + 3));
  return clip1((j1 + 512) >> 10);
}

int avg(int a, int b) { return (a + b + 1) >> 1; }

}  // namespace

uint8_t luma_sample(const Plane& r, int x, int y, int xf, int yf) {
  int G = r.clamped(x, y);
  switch (xf * 4 + yf) {
    case 0: return uint8_t(G);                                           // G
    case 1: return uint8_t(avg(G, h_at(r, x, y)));                       // d
    case 2: return uint8_t(h_at(r, x, y));                               // h
    case 3: return uint8_t(avg(r.clamped(x, y + 1), h_at(r, x, y)));     // n
    case 4: return uint8_t(avg(G, b_at(r, x, y)));                       // a
    case 5: return uint8_t(avg(b_at(r, x, y), h_at(r, x, y)));           // e
    case 6: return uint8_t(avg(h_at(r, x, y), j_at(r, x, y)));           // i
    case 7: return uint8_t(avg(h_at(r, x, y), b_at(r, x, y + 1)));       // p
    case 8: return uint8_t(b_at(r, x, y));                               // b
    case 9: return uint8_t(avg(b_at(r, x, y), j_at(r, x, y)));           // f
    case 10: return uint8_t(j_at(r, x, y));                              // j
    case 11: return uint8_t(avg(j_at(r, x, y), b_at(r, x, y + 1)));      // q
    case 12: return uint8_t(avg(r.clamped(x + 1, y), b_at(r, x, y)));    // c
    case 13: return uint8_t(avg(b_at(r, x, y), h_at(r, x + 1, y)));      // g
    case 14: return uint8_t(avg(j_at(r, x, y), h_at(r, x + 1, y)));      // k
    case 15: return uint8_t(avg(h_at(r, x + 1, y), b_at(r, x, y + 1)));  // r
    default: throw std::invalid_argument("luma_sample: fraction");
  }
}

void mc_luma(const Plane& ref, int x0, int y0, int w, int h, Mv mv, uint8_t* out, int stride) {
  int xf = mv.x & 3;
  int yf = mv.y & 3;
  int xi = x0 + (mv.x >> 2);
  int yi = y0 + (mv.y >> 2);
  for (int y = 0; y < h; ++y)
    for (int x = 0; x < w; ++x) out[x + y * stride] = luma_sample(ref, xi + x, yi + y, xf, yf);
}

void mc_chroma(const Plane& ref, int xc0, int yc0, int w, int h, Mv mv, uint8_t* out,
               int stride) {
  int xf = mv.x & 7;
  int yf = mv.y & 7;
  int xi = xc0 + (mv.x >> 3);
  int yi = yc0 + (mv.y >> 3);
  for (int y = 0; y < h; ++y) {
    for (int x = 0; x < w; ++x) {
      int A = ref.clamped(xi + x, yi + y);
      int B = ref.clamped(xi + x + 1, yi + y);
      int C = ref.clamped(xi + x, yi + y + 1);
      int D = ref.clamped(xi + x + 1, yi + y + 1);
      int v = ((8 - xf) * (8 - yf) * A + xf * (8 - yf) * B + (8 - xf) * yf * C + xf * yf * D +
               32) >> 6;
      out[x + y * stride] = uint8_t(v);
    }
  }
}

void bipred_average(const uint8_t* a, const uint8_t* b, uint8_t* out, int n) {
  for (int i = 0; i < n; ++i) out[i] = uint8_t((a[i] + b[i] + 1) >> 1);
}

void mc_partition(const Frame* ref0, const Frame* ref1, const bool use[2], const Mv mv[2],
                  int x0, int y0, int w, int h, uint8_t pred_y[256], uint8_t pred_cb[64],
                  uint8_t pred_cr[64]) {
  const Frame* refs[2] = {ref0, ref1};
  uint8_t ly[2][256];
  uint8_t lcb[2][64];
  uint8_t lcr[2][64];
  int n = 0;
  int which[2];
  for (int l = 0; l < 2; ++l) {
    if (!use[l]) continue;
    if (!refs[l]) throw std::invalid_argument("mc_partition: missing reference");
    mc_luma(refs[l]->y, x0, y0, w, h, mv[l], ly[l], 16);
    mc_chroma(refs[l]->cb, x0 / 2, y0 / 2, w / 2, h / 2, mv[l], lcb[l], 8);
    mc_chroma(refs[l]->cr, x0 / 2, y0 / 2, w / 2, h / 2, mv[l], lcr[l], 8);
    which[n++] = l;
  }
  if (n == 0) throw std::invalid_argument("mc_partition: no list");
  int bx = x0 & 15;
  int by = y0 & 15;
  for (int y = 0; y < h; ++y) {
    for (int x = 0; x < w; ++x) {
      int i = x + 16 * y;
      int v = n == 2 ? ((ly[0][i] + ly[1][i] + 1) >> 1) : ly[which[0]][i];
      pred_y[(bx + x) + 16 * (by + y)] = uint8_t(v);
    }
  }
  for (int y = 0; y < h / 2; ++y) {
    for (int x = 0; x < w / 2; ++x) {
      int i = x + 8 * y;
      int o = (bx / 2 + x) + 8 * (by / 2 + y);
      pred_cb[o] = uint8_t(n == 2 ? ((lcb[0][i] + lcb[1][i] + 1) >> 1) : lcb[which[0]][i]);
      pred_cr[o] = uint8_t(n == 2 ? ((lcr[0][i] + lcr[1][i] + 1) >> 1) : lcr[which[0]][i]);
    }
  }
}

}  // namespace fvm
