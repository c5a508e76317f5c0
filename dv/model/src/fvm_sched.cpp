// Fulmar-VENC reference model: configurations, coding order, slices, belt position.
#include "fvm_sched.h"

#include <cstdlib>
#include <stdexcept>

namespace fvm {

namespace {

EncConfig::Belt derive_belt(int rows, int cols, int srx, int sry, int span, int seg_mbrows) {
  EncConfig::Belt b{};
  b.rows = rows;
  b.cols = cols;
  b.srx = srx;
  b.sry = sry;
  b.tr = rows / 16;
  b.tc = cols / 16;
  b.k = (b.tc - span - 2) / 2;
  b.ft = 2 * b.k + 1;
  b.slide = b.tc - b.ft - span + 1;
  b.clamp_x = ((16 * b.k - srx - 6) / 4) * 4;
  b.cy_min = ((sry + 5 + 3) / 4) * 4;
  b.cy_max = ((rows - 16 - sry - 5) / 4) * 4;
  b.top_ofs = (rows - 16 * seg_mbrows) / 2;
  return b;
}

}  // namespace

void EncConfig::derive() {
  seg_mbrows = rows_in_turn ? 1 : group_rows;
  span = rows_in_turn ? 1 : group_skew * (group_rows - 1) + 1;
  avg_excl = rows_in_turn ? 8 : 32;
  p = derive_belt(p_rows, p_cols, p_srx, p_sry, span, seg_mbrows);
  b = derive_belt(b_rows, b_cols, b_srx, b_sry, span, seg_mbrows);
}

EncConfig EncConfig::multicam() {
  EncConfig c;
  c.sensor = false;
  c.max_width = 4096;
  c.max_height = 2304;
  c.p_srx = 128;
  c.p_sry = 64;
  c.b_srx = 64;
  c.b_sry = 32;
  c.p_rows = 256;
  c.p_cols = 512;
  c.b_rows = 160;
  c.b_cols = 400;
  c.group_rows = 4;
  c.group_skew = 2;
  c.rows_in_turn = false;
  c.derive();
  return c;
}

EncConfig EncConfig::sensor_node() {
  EncConfig c;
  c.sensor = true;
  c.max_width = 352;
  c.max_height = 288;
  c.p_srx = 16;
  c.p_sry = 8;
  c.b_srx = 8;
  c.b_sry = 4;
  c.p_rows = 48;
  c.p_cols = 160;
  c.b_rows = 48;
  c.b_cols = 80;
  c.group_rows = 4;
  c.group_skew = 0;
  c.rows_in_turn = true;
  c.derive();
  return c;
}

int group_position(int x, int r, int rg, int w, int s) {
  int q = 0;
  for (int rp = 0; rp < rg; ++rp) {
    int v = x + s * (r - rp);
    if (v < 0) v = 0;
    if (v > w) v = w;
    q += v;
  }
  for (int rp = 0; rp < r; ++rp) {
    if (x + s * (r - rp) <= w - 1) ++q;
  }
  return q;
}

std::vector<MbOrder> coding_order(const EncConfig& cfg, int wmb, int hmb) {
  std::vector<MbOrder> out;
  out.reserve(size_t(wmb) * hmb);
  int s = cfg.rows_in_turn ? wmb : cfg.group_skew;
  int ngroups = (hmb + cfg.group_rows - 1) / cfg.group_rows;
  for (int g = 0; g < ngroups; ++g) {
    int rg = hmb - cfg.group_rows * g;
    if (rg > cfg.group_rows) rg = cfg.group_rows;
    int base = cfg.group_rows * wmb * g;
    int steps = wmb + s * (rg - 1);
    int q = 0;
    for (int t = 0; t < steps; ++t) {
      for (int r = 0; r < rg; ++r) {
        int x = t - s * r;
        if (x < 0 || x > wmb - 1) continue;
        if (group_position(x, r, rg, wmb, s) != q) {
          throw std::logic_error("coding_order: position formula disagrees with the order");
        }
        MbOrder m;
        m.mbx = x;
        m.mby = cfg.group_rows * g + r;
        m.pos = base + q;
        m.group = g;
        m.grow = r;
        out.push_back(m);
        ++q;
      }
    }
  }
  return out;
}

int slice_of_row(int mby, int slh, int group_rows) {
  switch (slh) {
    case 0: return mby;
    case 1: return mby / group_rows;
    default: return 0;
  }
}

bool row_starts_slice(int mby, int slh, int group_rows) {
  if (mby == 0) return true;
  return slice_of_row(mby, slh, group_rows) != slice_of_row(mby - 1, slh, group_rows);
}

int belt_top(const EncConfig::Belt& bt, int ys, int d16, int hmb) {
  int lo = -bt.top_ofs;
  int hi = 16 * hmb + bt.top_ofs - bt.rows;
  if (hi < lo) hi = lo;
  int v = ys + 16 * d16 - bt.top_ofs;
  if (v < lo) v = lo;
  if (v > hi) v = hi;
  return v;
}

int belt_d16(int64_t s, int n) {
  if (n == 0) return 0;
  int64_t a = s < 0 ? -s : s;
  int q = 0;
  for (int k = 1; k <= 6; ++k) {
    if (a >= int64_t(32) * n * (2 * k - 1)) q = k;
  }
  return s >= 0 ? q : -q;
}

int level_vmax(int level_idc) {
  if (level_idc <= 10) return 64;
  if (level_idc <= 20) return 128;
  if (level_idc <= 30) return 256;
  return 512;
}

}  // namespace fvm
