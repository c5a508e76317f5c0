// Fulmar-VENC reference model: motion estimation of doc/algorithms-me.rst. 4x4 averaging to
// 6-bit pixels, MV cost and tie-break key, search center with its level, frame and belt
// clamps, coarse search (P rhombus, B two rectangles), refinement (+/-3 x +/-2, nine
// partitions, kept neighbor costs), mode filtering (two partition types), fractional search
// (directional 5T12S pattern, LPT-DCT cost, quarter-pel from averaged coefficients), the
// bi-prediction cost and the fractional-search enable.
#ifndef FVM_ME_H
#define FVM_ME_H

#include <cstdint>
#include <vector>

#include "fvm_sched.h"
#include "fvm_types.h"

namespace fvm {

constexpr int kCostMax = (1 << 20) - 1;
inline int sat_cost(int64_t c) { return c > kCostMax ? kCostMax : int(c); }

// Motion lambda table (4 fractional bits) and the rate function LR.
extern const int kLambda[52];
inline int lr_cost(int qp, int bits) { return (kLambda[qp] * bits + 8) >> 4; }
// Length of se(v) for one component difference.
int len_se(int d);
int len_ue(uint32_t k);
// MV cost against the 16x16 predictor pmv (quarter-pel).
inline int mv_cost(int qp, Mv mv, Mv pmv) {
  return lr_cost(qp, len_se(mv.x - pmv.x) + len_se(mv.y - pmv.y));
}

// Subsampled 6-bit average of a 4x4 block: sum >> 6.
int sub6(const uint8_t* p, int stride);

// Subsampled reference: Ref6(gx, gy) for every grid position, coordinates clamped as the
// padding of Ref implies (a grid column left of the picture averages column 0, and so on).
class SubPlane {
 public:
  SubPlane() = default;
  explicit SubPlane(const Plane& ref);
  int at(int gx, int gy) const {
    gx = gx < -1 ? -1 : (gx > gw_ ? gw_ : gx);
    gy = gy < -1 ? -1 : (gy > gh_ ? gh_ : gy);
    return v_[size_t(gy + 1) * (gw_ + 2) + (gx + 1)];
  }

 private:
  int gw_ = 0;
  int gh_ = 0;
  std::vector<uint8_t> v_;
};

// Partition geometry of PIDX 0..8 (x, y, w, h in pixels) and its 8x8 blocks.
struct PartGeom {
  int x, y, w, h;
};
extern const PartGeom kPidxGeom[9];
int pidx_first(int pt);    // first PIDX of partition type pt (0, 1, 3, 5)
int pidx_count(int pt);    // 1, 2, 2, 4

// Everything motion search needs for one MB.
struct MeInput {
  const EncConfig* cfg = nullptr;
  bool bframe = false;
  int mbx = 0, mby = 0;
  int width = 0, height = 0;       // coded luma size W, H
  int qp = 26;
  int level_idc = 40;
  const uint8_t* cur = nullptr;    // 16x16 source luma, stride 16
  const Plane* ref[2] = {nullptr, nullptr};
  const SubPlane* ref6[2] = {nullptr, nullptr};
  Mv pmv[2];                       // 16x16 predictors, quarter-pel
  int bt[2] = {0, 0};              // belt top rows of the lists' belts
  bool fme_on = true;
};

// Coarse search of one list (doc/algorithms-me.rst, coarse search).
struct CoarseResult {
  int gx = 0, gy = 0;              // clamped center, grid units
  Mv best[2];                      // quarter-pel MVs of BEST1, BEST2
  int cost[2] = {0, 0};
  int candidates = 0;
};

// Search center (grid units) of list l after the three clamps.
void search_center(const MeInput& in, int list, int* gx, int* gy);
CoarseResult coarse_search(const MeInput& in, int list, const uint8_t cur6[16]);

// Refinement result per list and partition.
struct RefineResult {
  bool valid = false;
  Mv mi;                          // full-pel MV (in full-pel units)
  int ci = 0;
  int n = 0;                      // owning window
  int dx = 0, dy = 0;             // offset inside the owning window
  int nc[3][3] = {};              // kept neighbor costs [ey + 1][ex + 1]
  bool nc_avail[3][3] = {};
};

// Fractional result per list and partition.
struct FracResult {
  Mv mv;                          // quarter-pel
  int cost = 0;
  int cand = 0;                   // 0..4 T candidate, 5..11 Q candidate (pattern order)
  int src_a = 0, src_b = 0;       // T indices of the plane(s) of the winner
  int ox = 0, oy = 0;             // offset of the winner, quarter-pel
};

// Final motion of one partition as delivered to mode decision.
struct MePart {
  bool valid = false;
  int pd = 0;                     // FV_PD_L0, FV_PD_L1, FV_PD_BI
  Mv mv[2];
  int cost = 0;
};

struct MeResult {
  int types[2] = {0, 1};          // the two selected partition types, in type order
  MePart part[9];                 // by PIDX; valid for the partitions of the selected types
  CoarseResult coarse[2];
  int ncand[2] = {0, 0};          // refinement windows per list
  Mv cand[4];                     // refinement centers (full-pel units), index n
  RefineResult refine[2][9];
  FracResult frac[2][9];
  int bi_cost[9] = {};
  int64_t type_cost[4] = {};      // TC per partition type
};

MeResult motion_search(const MeInput& in);

// LPT-DCT of one 8x8 residual block (first four basis rows of the 8x8 integer transform).
void lpt_dct8(const int r[64], int f[16]);

}  // namespace fvm

#endif
