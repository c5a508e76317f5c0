// Fulmar-VENC reference model: deblocking filter.
#include "fvm_deblock.h"

#include <cstdlib>
#include <stdexcept>

#include "fvm_transform.h"

namespace fvm {

// Table 8-16 (alpha', beta') and Table 8-17 (tC0'), indexed by indexA / indexB.
const uint8_t kDbfAlpha[52] = {
  0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 4, 4, 5, 6, 7, 8, 9, 10, 12, 13,
  15, 17, 20, 22, 25, 28, 32, 36, 40, 45, 50, 56, 63, 71, 80, 90, 101, 113, 127, 144, 162,
  182, 203, 226, 255, 255};
const uint8_t kDbfBeta[52] = {
  0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 2, 2, 2, 3, 3, 3, 3, 4, 4, 4,
  6, 6, 7, 7, 8, 8, 9, 9, 10, 10, 11, 11, 12, 12, 13, 13, 14, 14, 15, 15, 16, 16, 17, 17,
  18, 18};
const uint8_t kDbfTc0[52][3] = {
  {0, 0, 0}, {0, 0, 0}, {0, 0, 0}, {0, 0, 0}, {0, 0, 0}, {0, 0, 0}, {0, 0, 0}, {0, 0, 0},
  {0, 0, 0}, {0, 0, 0}, {0, 0, 0}, {0, 0, 0}, {0, 0, 0}, {0, 0, 0}, {0, 0, 0}, {0, 0, 0},
  {0, 0, 0}, {0, 0, 1}, {0, 0, 1}, {0, 0, 1}, {0, 0, 1}, {0, 1, 1}, {0, 1, 1}, {1, 1, 1},
  {1, 1, 1}, {1, 1, 1}, {1, 1, 1}, {1, 1, 2}, {1, 1, 2}, {1, 1, 2}, {1, 1, 2}, {1, 2, 3},
  {1, 2, 3}, {2, 2, 3}, {2, 2, 4}, {2, 3, 4}, {2, 3, 4}, {3, 3, 5}, {3, 4, 6}, {3, 4, 6},
  {4, 5, 7}, {4, 5, 8}, {4, 6, 9}, {5, 7, 10}, {6, 8, 11}, {6, 8, 13}, {7, 10, 14},
  {8, 11, 16}, {9, 12, 18}, {10, 13, 20}, {11, 15, 23}, {13, 17, 25}};

namespace {

bool mv_far(const Mv& a, const Mv& b) {
  return std::abs(a.x - b.x) >= 4 || std::abs(a.y - b.y) >= 4;
}

}  // namespace

int boundary_strength(const DbfMbInfo& mp, int bp, const DbfMbInfo& mq, int bq, bool mb_edge) {
  if (mp.intra || mq.intra) return mb_edge ? 4 : 3;
  if (((mp.nz >> bp) & 1) || ((mq.nz >> bq) & 1)) return 2;

  int np = (mp.ref_pic[0][bp] >= 0) + (mp.ref_pic[1][bp] >= 0);
  int nq = (mq.ref_pic[0][bq] >= 0) + (mq.ref_pic[1][bq] >= 0);
  if (np != nq) return 1;
  if (np == 1) {
    int lp = mp.ref_pic[0][bp] >= 0 ? 0 : 1;
    int lq = mq.ref_pic[0][bq] >= 0 ? 0 : 1;
    if (mp.ref_pic[lp][bp] != mq.ref_pic[lq][bq]) return 1;
    return mv_far(mp.mv[lp][bp], mq.mv[lq][bq]) ? 1 : 0;
  }
  // Two vectors each: the sets of reference pictures must match.
  int p0 = mp.ref_pic[0][bp];
  int p1 = mp.ref_pic[1][bp];
  int q0 = mq.ref_pic[0][bq];
  int q1 = mq.ref_pic[1][bq];
  bool same_set = (p0 == q0 && p1 == q1) || (p0 == q1 && p1 == q0);
  if (!same_set) return 1;
  const Mv& mp0 = mp.mv[0][bp];
  const Mv& mp1 = mp.mv[1][bp];
  const Mv& mq0 = mq.mv[0][bq];
  const Mv& mq1 = mq.mv[1][bq];
  if (p0 != p1) {
    // Two different reference pictures: compare the vectors of the same picture.
    if (p0 == q0) return (mv_far(mp0, mq0) || mv_far(mp1, mq1)) ? 1 : 0;
    return (mv_far(mp0, mq1) || mv_far(mp1, mq0)) ? 1 : 0;
  }
  // Both vectors refer to the same picture: both pairings must fail for bS 1.
  bool straight = mv_far(mp0, mq0) || mv_far(mp1, mq1);
  bool crossed = mv_far(mp0, mq1) || mv_far(mp1, mq0);
  return (straight && crossed) ? 1 : 0;
}

namespace {

struct EdgeParams {
  int alpha;
  int beta;
  int index_a;
};

EdgeParams edge_params(int qp_p, int qp_q, const DbfSliceParams& sp) {
  int qpav = (qp_p + qp_q + 1) >> 1;
  int ia = clip3(0, 51, qpav + 2 * sp.slice_alpha_c0_offset_div2);
  int ib = clip3(0, 51, qpav + 2 * sp.slice_beta_offset_div2);
  return EdgeParams{kDbfAlpha[ia], kDbfBeta[ib], ia};
}

// Filters one line of samples across an edge. s points at q0; step is the distance between
// successive samples across the edge (1 for vertical edges, stride for horizontal edges).
void filter_line(uint8_t* s, int step, int bs, const EdgeParams& ep, bool chroma) {
  int p0 = s[-step];
  int p1 = s[-2 * step];
  int q0 = s[0];
  int q1 = s[step];
  if (!(std::abs(p0 - q0) < ep.alpha && std::abs(p1 - p0) < ep.beta &&
        std::abs(q1 - q0) < ep.beta)) {
    return;
  }
  int p2 = chroma ? 0 : s[-3 * step];
  int q2 = chroma ? 0 : s[2 * step];
  if (bs < 4) {
    int tc0 = kDbfTc0[ep.index_a][bs - 1];
    int ap = std::abs(p2 - p0);
    int aq = std::abs(q2 - q0);
    int tc = chroma ? tc0 + 1 : tc0 + (ap < ep.beta) + (aq < ep.beta);
    int delta = clip3(-tc, tc, ((((q0 - p0) << 2) + (p1 - q1) + 4) >> 3));
    s[-step] = clip1(p0 + delta);
    s[0] = clip1(q0 - delta);
    if (!chroma) {
      if (ap < ep.beta) {
        s[-2 * step] = uint8_t(p1 + clip3(-tc0, tc0, (p2 + ((p0 + q0 + 1) >> 1) - (p1 << 1)) >> 1));
      }
      if (aq < ep.beta) {
        s[step] = uint8_t(q1 + clip3(-tc0, tc0, (q2 + ((p0 + q0 + 1) >> 1) - (q1 << 1)) >> 1));
      }
    }
    return;
  }
  // bS == 4
  if (chroma) {
    s[-step] = uint8_t((2 * p1 + p0 + q1 + 2) >> 2);
    s[0] = uint8_t((2 * q1 + q0 + p1 + 2) >> 2);
    return;
  }
  int p3 = s[-4 * step];
  int q3 = s[3 * step];
  int ap = std::abs(p2 - p0);
  int aq = std::abs(q2 - q0);
  bool strong = std::abs(p0 - q0) < ((ep.alpha >> 2) + 2);
  if (ap < ep.beta && strong) {
    s[-step] = uint8_t((p2 + 2 * p1 + 2 * p0 + 2 * q0 + q1 + 4) >> 3);
    s[-2 * step] = uint8_t((p2 + p1 + p0 + q0 + 2) >> 2);
    s[-3 * step] = uint8_t((2 * p3 + 3 * p2 + p1 + p0 + q0 + 4) >> 3);
  } else {
    s[-step] = uint8_t((2 * p1 + p0 + q1 + 2) >> 2);
  }
  if (aq < ep.beta && strong) {
    s[0] = uint8_t((p1 + 2 * p0 + 2 * q0 + 2 * q1 + q2 + 4) >> 3);
    s[step] = uint8_t((p0 + q0 + q1 + q2 + 2) >> 2);
    s[2 * step] = uint8_t((2 * q3 + 3 * q2 + q1 + q0 + p0 + 4) >> 3);
  } else {
    s[0] = uint8_t((2 * q1 + q0 + p1 + 2) >> 2);
  }
}

int filter_qp(const DbfMbInfo& m) { return m.pcm ? 0 : m.qp; }

}  // namespace

void deblock_frame(Frame& f, const std::vector<DbfMbInfo>& mbs,
                   const std::vector<DbfSliceParams>& slices, int cqp_offset) {
  int wmb = f.width() / 16;
  int hmb = f.height() / 16;
  if (mbs.size() != size_t(wmb) * hmb) throw std::invalid_argument("deblock_frame: MB count");
  int ys = f.y.width;
  int cs = f.cb.width;
  for (int my = 0; my < hmb; ++my) {
    for (int mx = 0; mx < wmb; ++mx) {
      const DbfMbInfo& q = mbs[size_t(my) * wmb + mx];
      const DbfSliceParams& sp = slices.at(size_t(q.slice));
      int idc = sp.disable_deblocking_filter_idc;
      if (idc == 1) continue;
      const DbfMbInfo* left = mx > 0 ? &mbs[size_t(my) * wmb + mx - 1] : nullptr;
      const DbfMbInfo* top = my > 0 ? &mbs[size_t(my - 1) * wmb + mx] : nullptr;
      bool filter_left = left && !(idc == 2 && left->slice != q.slice);
      bool filter_top = top && !(idc == 2 && top->slice != q.slice);

      for (int dir = 0; dir < 2; ++dir) {   // 0: vertical edges, 1: horizontal edges
        int bs[4][4];                         // [edge][segment]
        bool edge_on[4];
        for (int e = 0; e < 4; ++e) {
          const DbfMbInfo* pm = &q;
          bool mb_edge = (e == 0);
          if (mb_edge) {
            pm = dir == 0 ? left : top;
            edge_on[e] = dir == 0 ? filter_left : filter_top;
          } else {
            edge_on[e] = true;
          }
          if (!edge_on[e]) continue;
          for (int k = 0; k < 4; ++k) {
            int bq = dir == 0 ? (e + 4 * k) : (k + 4 * e);
            int bp;
            if (dir == 0) bp = mb_edge ? (3 + 4 * k) : (e - 1 + 4 * k);
            else bp = mb_edge ? (k + 12) : (k + 4 * (e - 1));
            bs[e][k] = boundary_strength(*pm, bp, q, bq, mb_edge);
          }
        }
        // Luma
        for (int e = 0; e < 4; ++e) {
          if (!edge_on[e]) continue;
          const DbfMbInfo& pm = (e == 0) ? *(dir == 0 ? left : top) : q;
          EdgeParams ep = edge_params(filter_qp(pm), filter_qp(q), sp);
          for (int i = 0; i < 16; ++i) {
            int b = bs[e][i >> 2];
            if (b == 0) continue;
            uint8_t* s;
            if (dir == 0) s = &f.y.data[size_t(my * 16 + i) * ys + mx * 16 + 4 * e];
            else s = &f.y.data[size_t(my * 16 + 4 * e) * ys + mx * 16 + i];
            filter_line(s, dir == 0 ? 1 : ys, b, ep, false);
          }
        }
        // Chroma: edges 0 and 2 of luma map to chroma edges 0 and 4.
        for (int c = 0; c < 2; ++c) {
          Plane& pl = c == 0 ? f.cb : f.cr;
          for (int e = 0; e < 4; e += 2) {
            if (!edge_on[e]) continue;
            const DbfMbInfo& pm = (e == 0) ? *(dir == 0 ? left : top) : q;
            int qpp = chroma_qp(filter_qp(pm), cqp_offset);
            int qpq = chroma_qp(filter_qp(q), cqp_offset);
            EdgeParams ep = edge_params(qpp, qpq, sp);
            int ce = e * 2;   // chroma sample offset of the edge (0 or 4)
            for (int i = 0; i < 8; ++i) {
              int b = bs[e][i >> 1];
              if (b == 0) continue;
              uint8_t* s;
              if (dir == 0) s = &pl.data[size_t(my * 8 + i) * cs + mx * 8 + ce];
              else s = &pl.data[size_t(my * 8 + ce) * cs + mx * 8 + i];
              filter_line(s, dir == 0 ? 1 : cs, b, ep, true);
            }
          }
        }
      }
    }
  }
}

}  // namespace fvm
