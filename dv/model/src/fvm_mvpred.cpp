// Fulmar-VENC reference model: motion-vector prediction.
#include "fvm_mvpred.h"

namespace fvm {

MotionField::MotionField(int w, int h) : wmb_(w), hmb_(h) { reset(); }

void MotionField::reset() {
  size_t nb = size_t(wmb_) * 4 * hmb_ * 4;
  slice_.assign(size_t(wmb_) * hmb_, -1);
  for (int l = 0; l < 2; ++l) {
    ref_[l].assign(nb, -1);
    mv_[l].assign(nb, Mv());
  }
}

void MotionField::fill(int list, int bx, int by, int w4, int h4, int ref_idx, Mv m) {
  for (int y = by; y < by + h4; ++y) {
    for (int x = bx; x < bx + w4; ++x) {
      ref_[list][idx(x, y)] = ref_idx;
      mv_[list][idx(x, y)] = m;
    }
  }
}

namespace {

struct Nbr {
  bool avail;
  int ref;
  Mv mv;
};

// Neighbor 4x4 block at (x4, y4) relative to the current MB (x4, y4 in -1..4).
Nbr neighbor(const MotionField& mf, int mbx, int mby, int x4, int y4, int list,
             uint16_t done_mask) {
  Nbr n{false, -1, Mv()};
  int nmx = mbx + (x4 < 0 ? -1 : (x4 > 3 ? 1 : 0));
  int nmy = mby + (y4 < 0 ? -1 : (y4 > 3 ? 1 : 0));
  if (nmx < 0 || nmy < 0 || nmx >= mf.width_mbs() || nmy >= mf.height_mbs()) return n;
  if (nmx == mbx && nmy == mby) {
    if (!(done_mask & (1u << (x4 + 4 * y4)))) return n;
  } else {
    // Only MBs earlier in raster order (A, B, C, D) of the same slice are available.
    if (nmy > mby || (nmy == mby && nmx > mbx)) return n;
    if (mf.slice(nmx, nmy) < 0 || mf.slice(nmx, nmy) != mf.slice(mbx, mby)) return n;
  }
  int bx = mbx * 4 + x4;
  int by = mby * 4 + y4;
  n.avail = true;
  n.ref = mf.ref(list, bx, by);
  n.mv = n.ref >= 0 ? mf.mv(list, bx, by) : Mv();
  return n;
}

int median3(int a, int b, int c) {
  int mx = a > b ? a : b;
  int mn = a < b ? a : b;
  return c > mx ? mx : (c < mn ? mn : c);
}

}  // namespace

Mv predict_mv(const MotionField& mf, int mbx, int mby, int px4, int py4, int w4, int h4,
              int list, int ref_idx, uint16_t done_mask) {
  Nbr a = neighbor(mf, mbx, mby, px4 - 1, py4, list, done_mask);
  Nbr b = neighbor(mf, mbx, mby, px4, py4 - 1, list, done_mask);
  Nbr c = neighbor(mf, mbx, mby, px4 + w4, py4 - 1, list, done_mask);
  if (!c.avail) c = neighbor(mf, mbx, mby, px4 - 1, py4 - 1, list, done_mask);

  // Directional prediction of 16x8 and 8x16 partitions.
  if (w4 == 4 && h4 == 2) {
    if (py4 == 0 && b.ref == ref_idx) return b.mv;
    if (py4 == 2 && a.ref == ref_idx) return a.mv;
  } else if (w4 == 2 && h4 == 4) {
    if (px4 == 0 && a.ref == ref_idx) return a.mv;
    if (px4 == 2 && c.ref == ref_idx) return c.mv;
  }

  // Median prediction.
  if (!b.avail && !c.avail && a.avail) {
    b = a;
    c = a;
  }
  int matches = (a.ref == ref_idx) + (b.ref == ref_idx) + (c.ref == ref_idx);
  if (matches == 1) {
    if (a.ref == ref_idx) return a.mv;
    if (b.ref == ref_idx) return b.mv;
    return c.mv;
  }
  return Mv(median3(a.mv.x, b.mv.x, c.mv.x), median3(a.mv.y, b.mv.y, c.mv.y));
}

Mv predict_pskip(const MotionField& mf, int mbx, int mby) {
  Nbr a = neighbor(mf, mbx, mby, -1, 0, 0, 0);
  Nbr b = neighbor(mf, mbx, mby, 0, -1, 0, 0);
  if (!a.avail || !b.avail) return Mv();
  if (a.ref == 0 && a.mv == Mv()) return Mv();
  if (b.ref == 0 && b.mv == Mv()) return Mv();
  return predict_mv(mf, mbx, mby, 0, 0, 4, 4, 0, 0, 0);
}

ColocatedMb colocated_from_field(const MotionField& mf, int mbx, int mby) {
  ColocatedMb c;
  for (int q = 0; q < 4; ++q) {
    int bx = mbx * 4 + (q & 1) * 3;
    int by = mby * 4 + (q >> 1) * 3;
    if (mf.ref(0, bx, by) >= 0) {
      c.ref_idx[q] = mf.ref(0, bx, by);
      c.mv[q] = mf.mv(0, bx, by);
    } else if (mf.ref(1, bx, by) >= 0) {
      c.ref_idx[q] = mf.ref(1, bx, by);
      c.mv[q] = mf.mv(1, bx, by);
    }
  }
  return c;
}

void colocated_to_words(const ColocatedMb& col, uint32_t words[4]) {
  bool intra = true;
  for (int q = 0; q < 4; ++q) intra = intra && col.ref_idx[q] < 0;
  for (int q = 0; q < 4; ++q) {
    uint32_t w = 0;
    if (intra) {
      w = 1u << 29;
    } else if (col.ref_idx[q] >= 0) {
      w = (uint32_t(col.mv[q].x) & 0x3fffu) | ((uint32_t(col.mv[q].y) & 0x3fffu) << 14) |
          (1u << 28);
    }
    words[q] = w;
  }
}

ColocatedMb colocated_from_words(const uint32_t words[4]) {
  ColocatedMb c;
  for (int q = 0; q < 4; ++q) {
    uint32_t w = words[q];
    if ((w >> 29) & 1u) continue;
    if (!((w >> 28) & 1u)) continue;
    // Sign-extend the 14-bit fields.
    int mx = int(w & 0x3fffu);
    int my = int((w >> 14) & 0x3fffu);
    if (mx & 0x2000) mx -= 0x4000;
    if (my & 0x2000) my -= 0x4000;
    c.ref_idx[q] = 0;
    c.mv[q] = Mv(mx, my);
  }
  return c;
}

namespace {

int min_positive(int x, int y) {
  if (x >= 0 && y >= 0) return x < y ? x : y;
  return x > y ? x : y;
}

}  // namespace

DirectMotion direct_spatial(const MotionField& mf, int mbx, int mby, const ColocatedMb& col) {
  DirectMotion d;
  for (int l = 0; l < 2; ++l) {
    Nbr a = neighbor(mf, mbx, mby, -1, 0, l, 0);
    Nbr b = neighbor(mf, mbx, mby, 0, -1, l, 0);
    Nbr c = neighbor(mf, mbx, mby, 4, -1, l, 0);
    if (!c.avail) c = neighbor(mf, mbx, mby, -1, -1, l, 0);
    d.ref_idx[l] = min_positive(a.ref, min_positive(b.ref, c.ref));
  }
  bool direct_zero = d.ref_idx[0] < 0 && d.ref_idx[1] < 0;
  if (direct_zero) {
    d.ref_idx[0] = 0;
    d.ref_idx[1] = 0;
  }
  for (int l = 0; l < 2; ++l) {
    if (d.ref_idx[l] < 0) continue;
    Mv mvp = direct_zero ? Mv() : predict_mv(mf, mbx, mby, 0, 0, 4, 4, l, d.ref_idx[l], 0);
    for (int q = 0; q < 4; ++q) {
      // colZeroFlag: the L1 reference is short-term (always here), refIdxCol 0 and both
      // colocated vector components within +-1.
      bool col_zero = col.ref_idx[q] == 0 && col.mv[q].x >= -1 && col.mv[q].x <= 1 &&
                      col.mv[q].y >= -1 && col.mv[q].y <= 1;
      bool zero = direct_zero || (d.ref_idx[l] == 0 && col_zero);
      d.mv[l][q] = zero ? Mv() : mvp;
    }
  }
  return d;
}

}  // namespace fvm
