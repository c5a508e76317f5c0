// Fulmar-VENC reference model: motion estimation (doc/algorithms-me.rst).
#include "fvm_me.h"

#include <array>
#include <cstdlib>
#include <map>
#include <stdexcept>
#include <tuple>

#include "fvm_mc.h"

namespace fvm {

const int kLambda[52] = {
  4,    4,    5,    5,    6,    7,    7,    8,    9,    10,
  12,   13,   15,   17,   19,   21,   23,   26,   30,   33,
  37,   42,   47,   53,   59,   66,   74,   83,   94,   105,
  118,  132,  149,  167,  187,  210,  236,  265,  297,  334,
  375,  421,  472,  530,  595,  668,  749,  841,  944,  1060,
  1189, 1335};

const PartGeom kPidxGeom[9] = {
  {0, 0, 16, 16}, {0, 0, 16, 8}, {0, 8, 16, 8}, {0, 0, 8, 16}, {8, 0, 8, 16},
  {0, 0, 8, 8},   {8, 0, 8, 8},  {0, 8, 8, 8},  {8, 8, 8, 8}};

int pidx_first(int pt) {
  static const int f[4] = {0, 1, 3, 5};
  return f[pt & 3];
}

int pidx_count(int pt) {
  static const int c[4] = {1, 2, 2, 4};
  return c[pt & 3];
}

namespace {

int msb(uint32_t a) {
  int m = -1;
  while (a) {
    ++m;
    a >>= 1;
  }
  return m;
}

// Floor division by 4 (arithmetic shift of a signed value).
int asr2(int a) { return a >= 0 ? (a >> 2) : -((-a + 3) >> 2); }
int grid_lo(int a) { return asr2(a + 3); }
int grid_hi(int a) { return asr2(a); }
int clip(int lo, int hi, int v) { return v < lo ? lo : (v > hi ? hi : v); }

// Lexicographic key of doc/algorithms-me.rst: cost, |mvd.x| + |mvd.y|, mv.y, mv.x.
using Key = std::tuple<int, int, int, int>;
Key mv_key(Mv mv, int cost, Mv pmv) {
  return Key(cost, std::abs(mv.x - pmv.x) + std::abs(mv.y - pmv.y), mv.y, mv.x);
}

// Blocks (8x8 quadrants) of each PIDX.
const int kPidxBlocks[9][4] = {{0, 1, 2, 3}, {0, 1, -1, -1}, {2, 3, -1, -1}, {0, 2, -1, -1},
                               {1, 3, -1, -1}, {0, -1, -1, -1}, {1, -1, -1, -1},
                               {2, -1, -1, -1}, {3, -1, -1, -1}};

const int kLptC[4][8] = {{8, 8, 8, 8, 8, 8, 8, 8},
                         {12, 10, 6, 3, -3, -6, -10, -12},
                         {8, 4, -4, -8, -8, -4, 4, 8},
                         {10, -3, -12, -6, 6, 12, 3, -10}};

// Per-MB motion search state for one list.
class ListSearch {
 public:
  ListSearch(const MeInput& in, int list) : in_(in), list_(list) {}

  // SAD of the sixteen 4x4 blocks at full-pel position m (cached).
  const std::array<int, 16>& sad4(Mv m) {
    auto key = std::make_pair(m.x, m.y);
    auto it = cache_.find(key);
    if (it != cache_.end()) return it->second;
    std::array<int, 16> s{};
    const Plane& ref = *in_.ref[list_];
    int x0 = 16 * in_.mbx + m.x;
    int y0 = 16 * in_.mby + m.y;
    for (int j = 0; j < 16; ++j) {
      for (int i = 0; i < 16; ++i) {
        int d = int(in_.cur[16 * j + i]) - int(ref.clamped(x0 + i, y0 + j));
        s[size_t((i >> 2) + 4 * (j >> 2))] += d < 0 ? -d : d;
      }
    }
    return cache_.emplace(key, s).first->second;
  }

  int sad_part(Mv m, int pidx) {
    const std::array<int, 16>& s = sad4(m);
    const PartGeom& g = kPidxGeom[pidx];
    int sum = 0;
    for (int by = g.y / 4; by < (g.y + g.h) / 4; ++by) {
      for (int bx = g.x / 4; bx < (g.x + g.w) / 4; ++bx) sum += s[size_t(bx + 4 * by)];
    }
    return sum;
  }

  // COST_R(P, m), m full-pel.
  int cost_r(Mv m, int pidx) {
    return sat_cost(int64_t(sad_part(m, pidx)) + mv_cost(in_.qp, Mv(4 * m.x, 4 * m.y),
                                                         in_.pmv[list_]));
  }

 private:
  const MeInput& in_;
  int list_;
  std::map<std::pair<int, int>, std::array<int, 16>> cache_;
};

// Sample plane of a fractional offset (ox, oy) in quarter-pel of the integer MV mi (full-pel)
// over the MB: 256 samples.
void frac_plane(const MeInput& in, int list, Mv mi, int ox, int oy, uint8_t out[256]) {
  const Plane& ref = *in.ref[list];
  for (int y = 0; y < 16; ++y) {
    for (int x = 0; x < 16; ++x) {
      int qx = 4 * (16 * in.mbx + mi.x + x) + ox;
      int qy = 4 * (16 * in.mby + mi.y + y) + oy;
      out[16 * y + x] = luma_sample(ref, qx >> 2, qy >> 2, qx & 3, qy & 3);
    }
  }
}

// LPT coefficients of the four 8x8 blocks of Cur - plane.
void lpt_blocks(const uint8_t* cur, const uint8_t plane[256], int f[4][16]) {
  for (int q = 0; q < 4; ++q) {
    int bx = 8 * (q & 1);
    int by = 8 * (q >> 1);
    int r[64];
    for (int y = 0; y < 8; ++y) {
      for (int x = 0; x < 8; ++x) {
        r[8 * y + x] = int(cur[16 * (by + y) + bx + x]) - int(plane[16 * (by + y) + bx + x]);
      }
    }
    lpt_dct8(r, f[q]);
  }
}

int lpt_sum(const int f[16]) {
  int s = 0;
  for (int i = 0; i < 16; ++i) s += f[i] < 0 ? -f[i] : f[i];
  return s;
}

}  // namespace

int len_se(int d) {
  if (d == 0) return 1;
  return 2 * msb(uint32_t(d < 0 ? -d : d)) + 3;
}

int len_ue(uint32_t k) { return 2 * msb(k + 1) + 1; }

int sub6(const uint8_t* p, int stride) {
  int s = 0;
  for (int j = 0; j < 4; ++j) {
    for (int i = 0; i < 4; ++i) s += p[j * stride + i];
  }
  return s >> 6;
}

SubPlane::SubPlane(const Plane& ref) : gw_(ref.width / 4), gh_(ref.height / 4) {
  v_.assign(size_t(gw_ + 2) * (gh_ + 2), 0);
  for (int gy = -1; gy <= gh_; ++gy) {
    for (int gx = -1; gx <= gw_; ++gx) {
      int s = 0;
      for (int j = 0; j < 4; ++j) {
        for (int i = 0; i < 4; ++i) s += ref.clamped(4 * gx + i, 4 * gy + j);
      }
      v_[size_t(gy + 1) * (gw_ + 2) + (gx + 1)] = uint8_t(s >> 6);
    }
  }
}

void lpt_dct8(const int r[64], int f[16]) {
  int t1[8][4];
  for (int y = 0; y < 8; ++y) {
    for (int k = 0; k < 4; ++k) {
      int s = 0;
      for (int x = 0; x < 8; ++x) s += kLptC[k][x] * r[8 * y + x];
      t1[y][k] = (s + 4) >> 3;
    }
  }
  for (int l = 0; l < 4; ++l) {
    for (int k = 0; k < 4; ++k) {
      int s = 0;
      for (int y = 0; y < 8; ++y) s += kLptC[l][y] * t1[y][k];
      f[4 * l + k] = (s + 4) >> 3;
    }
  }
}

void search_center(const MeInput& in, int list, int* gxo, int* gyo) {
  const EncConfig::Belt& bt = in.cfg->belt(in.bframe);
  int srx = bt.srx;
  int sry = bt.sry;
  int x0 = 16 * in.mbx;
  int y0 = 16 * in.mby;
  Mv pmv = in.pmv[list];
  int gx = (pmv.x + 8) >> 4;
  int gy = (pmv.y + 8) >> 4;
  int vmax = level_vmax(in.level_idc);
  gx = clip(grid_lo(-2048 + srx + 4), grid_hi(2047 - srx - 4), gx);
  gy = clip(grid_lo(-vmax + sry + 3), grid_hi(vmax - 1 - sry - 3), gy);
  gx = clip(grid_lo(-x0 - 16), grid_hi(in.width - x0), gx);
  gy = clip(grid_lo(-y0 - 16), grid_hi(in.height - y0), gy);
  gx = clip(-(bt.clamp_x >> 2), bt.clamp_x >> 2, gx);
  int rel = y0 - in.bt[list];
  gy = clip(asr2(bt.cy_min - rel), asr2(bt.cy_max - rel), gy);
  *gxo = gx;
  *gyo = gy;
}

CoarseResult coarse_search(const MeInput& in, int list, const uint8_t cur6[16]) {
  CoarseResult r;
  search_center(in, list, &r.gx, &r.gy);
  const EncConfig::Belt& bt = in.cfg->belt(in.bframe);
  int sx = bt.srx / 4;
  int sy = bt.sry / 4;
  int gx0 = 4 * in.mbx + r.gx;
  int gy0 = 4 * in.mby + r.gy;
  const SubPlane& ref6 = *in.ref6[list];
  Key best[2];
  bool have[2] = {false, false};
  for (int v = -sy; v <= sy; ++v) {
    for (int u = -sx; u <= sx; ++u) {
      if (!in.bframe && std::abs(u) + 2 * std::abs(v) > sx) continue;
      int sad = 0;
      for (int q = 0; q < 4; ++q) {
        for (int p = 0; p < 4; ++p) {
          int d = int(cur6[4 * q + p]) - ref6.at(gx0 + u + p, gy0 + v + q);
          sad += d < 0 ? -d : d;
        }
      }
      Mv mv(16 * (r.gx + u), 16 * (r.gy + v));
      int cost = sat_cost((int64_t(sad) << 6) + mv_cost(in.qp, mv, in.pmv[list]));
      Key k = mv_key(mv, cost, in.pmv[list]);
      ++r.candidates;
      if (!have[0] || k < best[0]) {
        if (have[0]) {
          best[1] = best[0];
          r.best[1] = r.best[0];
          r.cost[1] = r.cost[0];
          have[1] = true;
        }
        best[0] = k;
        r.best[0] = mv;
        r.cost[0] = cost;
        have[0] = true;
      } else if (!have[1] || k < best[1]) {
        best[1] = k;
        r.best[1] = mv;
        r.cost[1] = cost;
        have[1] = true;
      }
    }
  }
  if (!have[1]) {
    r.best[1] = r.best[0];
    r.cost[1] = r.cost[0];
  }
  return r;
}

MeResult motion_search(const MeInput& in) {
  MeResult res;
  const int nlist = in.bframe ? 2 : 1;
  const EncConfig::Belt& bt = in.cfg->belt(in.bframe);

  // Subsampled current MB.
  uint8_t cur6[16];
  for (int q = 0; q < 4; ++q) {
    for (int p = 0; p < 4; ++p) cur6[4 * q + p] = uint8_t(sub6(in.cur + 16 * 4 * q + 4 * p, 16));
  }

  // Coarse search and refinement candidates.
  int nwin = 0;
  int win_list[4] = {0, 0, 0, 0};
  for (int l = 0; l < nlist; ++l) {
    res.coarse[l] = coarse_search(in, l, cur6);
    const CoarseResult& c = res.coarse[l];
    for (int k = 0; k < 2; ++k) {
      Mv full(c.best[k].x / 4, c.best[k].y / 4);
      bool dup = false;
      for (int n = 0; n < nwin; ++n) {
        if (win_list[n] == l && res.cand[n] == full) dup = true;
      }
      if (dup) continue;   // BEST2 = BEST1 only for a one-candidate window
      res.cand[nwin] = full;
      win_list[nwin] = l;
      ++nwin;
    }
    res.ncand[l] = 0;
  }
  if (!in.bframe) {
    const CoarseResult& c = res.coarse[0];
    int cx = 4 * c.gx;
    int cy = 4 * c.gy;
    Mv pr(clip(cx - bt.srx, cx + bt.srx, (in.pmv[0].x + 2) >> 2),
          clip(cy - bt.sry, cy + bt.sry, (in.pmv[0].y + 2) >> 2));
    bool dup = false;
    for (int n = 0; n < nwin; ++n) {
      if (res.cand[n] == pr) dup = true;
    }
    if (!dup) {
      res.cand[nwin] = pr;
      win_list[nwin] = 0;
      ++nwin;
    }
  }
  for (int n = 0; n < nwin; ++n) ++res.ncand[win_list[n]];

  // Refinement.
  ListSearch ls0(in, 0);
  ListSearch ls1(in, 1);
  ListSearch* ls[2] = {&ls0, &ls1};
  for (int l = 0; l < nlist; ++l) {
    for (int p = 0; p < 9; ++p) {
      RefineResult& rr = res.refine[l][p];
      std::tuple<Key, int> best;
      bool have = false;
      for (int n = 0; n < nwin; ++n) {
        if (win_list[n] != l) continue;
        for (int dx = -3; dx <= 3; ++dx) {
          for (int dy = -2; dy <= 2; ++dy) {
            Mv m(res.cand[n].x + dx, res.cand[n].y + dy);
            int cost = ls[l]->cost_r(m, p);
            auto k = std::make_tuple(mv_key(Mv(4 * m.x, 4 * m.y), cost, in.pmv[l]), n);
            if (!have || k < best) {
              best = k;
              have = true;
              rr.mi = m;
              rr.ci = cost;
              rr.n = n;
              rr.dx = dx;
              rr.dy = dy;
            }
          }
        }
      }
      rr.valid = have;
      for (int ey = -1; ey <= 1; ++ey) {
        for (int ex = -1; ex <= 1; ++ex) {
          bool av = std::abs(rr.dx + ex) <= 3 && std::abs(rr.dy + ey) <= 2;
          rr.nc_avail[ey + 1][ex + 1] = av;
          rr.nc[ey + 1][ex + 1] =
              av ? ls[l]->cost_r(Mv(rr.mi.x + ex, rr.mi.y + ey), p) : kCostMax;
        }
      }
    }
  }

  // Mode filtering: two partition types with the lowest integer type cost.
  for (int pt = 0; pt < 4; ++pt) {
    int64_t tc = 0;
    for (int k = 0; k < pidx_count(pt); ++k) {
      int p = pidx_first(pt) + k;
      int c = res.refine[0][p].ci;
      if (in.bframe && res.refine[1][p].ci < c) c = res.refine[1][p].ci;
      tc += c;
    }
    res.type_cost[pt] = tc;
  }
  {
    int a = 0;
    for (int pt = 1; pt < 4; ++pt) {
      if (res.type_cost[pt] < res.type_cost[a]) a = pt;
    }
    int b = -1;
    for (int pt = 0; pt < 4; ++pt) {
      if (pt == a) continue;
      if (b < 0 || res.type_cost[pt] < res.type_cost[b]) b = pt;
    }
    res.types[0] = a < b ? a : b;
    res.types[1] = a < b ? b : a;
  }

  // Fractional search (or its bypass) for the partitions of the two types.
  for (int ti = 0; ti < 2; ++ti) {
    int pt = res.types[ti];
    for (int k = 0; k < pidx_count(pt); ++k) {
      int p = pidx_first(pt) + k;
      MePart& mp = res.part[p];
      mp.valid = true;
      if (!in.fme_on) {
        for (int l = 0; l < nlist; ++l) {
          const RefineResult& rr = res.refine[l][p];
          res.frac[l][p].mv = Mv(4 * rr.mi.x, 4 * rr.mi.y);
          res.frac[l][p].cost = rr.ci;
        }
        if (!in.bframe || res.refine[0][p].ci <= res.refine[1][p].ci) {
          mp.pd = 0;
          mp.mv[0] = res.frac[0][p].mv;
          mp.cost = res.frac[0][p].cost;
        } else {
          mp.pd = 1;
          mp.mv[1] = res.frac[1][p].mv;
          mp.cost = res.frac[1][p].cost;
        }
        continue;
      }
      uint8_t win_plane[2][256];
      for (int l = 0; l < nlist; ++l) {
        const RefineResult& rr = res.refine[l][p];
        // Corner costs and direction.
        int best_c = -1;
        std::tuple<int, int, int> ck[4];
        for (int i = 0; i < 4; ++i) {
          int ex = (i & 1) ? 1 : -1;
          int ey = (i & 2) ? 1 : -1;
          bool u = !rr.nc_avail[ey + 1][ex + 1] || !rr.nc_avail[1][ex + 1] ||
                   !rr.nc_avail[ey + 1][1];
          // An unavailable neighbor keeps FV_COST_MAX, as the refinement record carries it.
          int cs = rr.nc[ey + 1][ex + 1] + rr.nc[1][ex + 1] + rr.nc[ey + 1][1];
          ck[i] = std::make_tuple(u ? 1 : 0, cs, i);
          if (best_c < 0 || ck[i] < ck[best_c]) best_c = i;
        }
        int d1 = best_c;
        int adj_x = d1 ^ 1;   // differs in the x sign (shares the y sign)
        int adj_y = d1 ^ 2;   // differs in the y sign (shares the x sign)
        int d2 = ck[adj_x] < ck[adj_y] ? adj_x : adj_y;
        int d1x = (d1 & 1) ? 1 : -1;
        int d1y = (d1 & 2) ? 1 : -1;
        bool axis_x = (d2 == adj_y);
        int s = axis_x ? d1x : d1y;
        int t = axis_x ? d1y : d1x;
        // Offsets in the main-axis-x frame; exchanged for main axis y.
        int tofs[5][2] = {{0, 0}, {0, 2 * t}, {2 * s, -2 * t}, {2 * s, 0}, {2 * s, 2 * t}};
        int qofs[7][2] = {{0, t}, {s, 0}, {s, 2 * t}, {2 * s, t}, {2 * s, -t}, {s, t}, {s, -t}};
        const int qsrc[7][2] = {{0, 1}, {0, 3}, {1, 4}, {3, 4}, {3, 2}, {3, 1}, {0, 2}};
        if (!axis_x) {
          for (auto& o : tofs) std::swap(o[0], o[1]);
          for (auto& o : qofs) std::swap(o[0], o[1]);
        }
        uint8_t planes[5][256];
        int f[5][4][16];
        for (int c = 0; c < 5; ++c) {
          frac_plane(in, l, rr.mi, tofs[c][0], tofs[c][1], planes[c]);
          lpt_blocks(in.cur, planes[c], f[c]);
        }
        FracResult& fr = res.frac[l][p];
        Key bestk;
        bool have = false;
        for (int c = 0; c < 12; ++c) {
          int ox = c < 5 ? tofs[c][0] : qofs[c - 5][0];
          int oy = c < 5 ? tofs[c][1] : qofs[c - 5][1];
          int64_t lpt = 0;
          for (int bi = 0; bi < 4 && kPidxBlocks[p][bi] >= 0; ++bi) {
            int q = kPidxBlocks[p][bi];
            if (c < 5) {
              lpt += lpt_sum(f[c][q]);
            } else {
              int a = qsrc[c - 5][0];
              int b = qsrc[c - 5][1];
              int fq[16];
              for (int i = 0; i < 16; ++i) fq[i] = (f[a][q][i] + f[b][q][i]) >> 1;
              lpt += lpt_sum(fq);
            }
          }
          Mv mv(4 * rr.mi.x + ox, 4 * rr.mi.y + oy);
          int cost = sat_cost(lpt + mv_cost(in.qp, mv, in.pmv[l]));
          Key kk = mv_key(mv, cost, in.pmv[l]);
          if (!have || kk < bestk) {
            bestk = kk;
            have = true;
            fr.mv = mv;
            fr.cost = cost;
            fr.cand = c;
            fr.ox = ox;
            fr.oy = oy;
            fr.src_a = c < 5 ? c : qsrc[c - 5][0];
            fr.src_b = c < 5 ? c : qsrc[c - 5][1];
          }
        }
        for (int i = 0; i < 256; ++i) {
          win_plane[l][i] = uint8_t((planes[fr.src_a][i] + planes[fr.src_b][i] + 1) >> 1);
        }
      }
      if (!in.bframe) {
        mp.pd = 0;
        mp.mv[0] = res.frac[0][p].mv;
        mp.cost = res.frac[0][p].cost;
        continue;
      }
      // Bi-prediction cost.
      uint8_t bip[256];
      for (int i = 0; i < 256; ++i) bip[i] = uint8_t((win_plane[0][i] + win_plane[1][i] + 1) >> 1);
      int fb[4][16];
      lpt_blocks(in.cur, bip, fb);
      int64_t lpt = 0;
      for (int bi = 0; bi < 4 && kPidxBlocks[p][bi] >= 0; ++bi) {
        lpt += lpt_sum(fb[kPidxBlocks[p][bi]]);
      }
      int cbi = sat_cost(lpt + mv_cost(in.qp, res.frac[0][p].mv, in.pmv[0]) +
                         mv_cost(in.qp, res.frac[1][p].mv, in.pmv[1]));
      res.bi_cost[p] = cbi;
      int c0 = res.frac[0][p].cost;
      int c1 = res.frac[1][p].cost;
      if (c0 <= c1 && c0 <= cbi) {
        mp.pd = 0;
        mp.cost = c0;
        mp.mv[0] = res.frac[0][p].mv;
      } else if (c1 <= cbi) {
        mp.pd = 1;
        mp.cost = c1;
        mp.mv[1] = res.frac[1][p].mv;
      } else {
        mp.pd = 2;
        mp.cost = cbi;
        mp.mv[0] = res.frac[0][p].mv;
        mp.mv[1] = res.frac[1][p].mv;
      }
    }
  }
  return res;
}

}  // namespace fvm
