// Fulmar-VENC reference model: motion-vector prediction (clause 8.4.1.3: median and
// directional prediction of 16x8 and 8x16 partitions) and the P_Skip motion vector
// (clause 8.4.1.1), over a per-picture motion field of 4x4 blocks.
#ifndef FVM_MVPRED_H
#define FVM_MVPRED_H

#include <cstdint>
#include <vector>

#include "fvm_types.h"

namespace fvm {

// Motion field of one picture. ref = -1 marks an intra block or an unused list.
// slice[mb] = -1 marks an MB not yet coded in this picture.
class MotionField {
 public:
  MotionField() = default;
  MotionField(int width_mbs, int height_mbs);
  void reset();
  int width_mbs() const { return wmb_; }
  int height_mbs() const { return hmb_; }
  int& slice(int mbx, int mby) { return slice_[size_t(mby) * wmb_ + mbx]; }
  int slice(int mbx, int mby) const { return slice_[size_t(mby) * wmb_ + mbx]; }
  // 4x4 block coordinates in the picture.
  int& ref(int list, int bx, int by) { return ref_[list][idx(bx, by)]; }
  int ref(int list, int bx, int by) const { return ref_[list][idx(bx, by)]; }
  Mv& mv(int list, int bx, int by) { return mv_[list][idx(bx, by)]; }
  const Mv& mv(int list, int bx, int by) const { return mv_[list][idx(bx, by)]; }
  // Set a rectangle of 4x4 blocks (picture coordinates).
  void fill(int list, int bx, int by, int w4, int h4, int ref_idx, Mv mv);

 private:
  size_t idx(int bx, int by) const { return size_t(by) * (wmb_ * 4) + bx; }
  int wmb_ = 0;
  int hmb_ = 0;
  std::vector<int> slice_;
  std::vector<int> ref_[2];
  std::vector<Mv> mv_[2];
};

// Motion vector predictor of the partition at (px4, py4) of size w4 x h4 (4x4 block units
// inside the MB at (mbx, mby)) for list and ref_idx. done_mask has bit (x4 + 4 y4) set for
// every block of the current MB already decoded (its neighbors C inside the MB are
// available only then). The current MB's slice must already be set in the field.
Mv predict_mv(const MotionField& mf, int mbx, int mby, int px4, int py4, int w4, int h4,
              int list, int ref_idx, uint16_t done_mask);

// P_Skip motion vector of the MB (reference index 0).
Mv predict_pskip(const MotionField& mf, int mbx, int mby);

// Colocated motion of one MB of RefPicList1[0] with direct_8x8_inference_flag 1: for each
// 8x8 quadrant the corner 4x4 block's reference index and vector (its L0 motion when it used
// L0, otherwise its L1 motion); ref_idx -1 for intra blocks.
struct ColocatedMb {
  int ref_idx[4] = {-1, -1, -1, -1};
  Mv mv[4];
};
ColocatedMb colocated_from_field(const MotionField& mf, int mbx, int mby);

// The 16-byte colocated record of an MB as four 32-bit words (doc/formats.rst, "Colocated
// motion data"): word c for quadrant c, MVX [13:0], MVY [27:14], L0 [28], INTRA [29]. An MB
// whose four blocks all have ref_idx -1 is intra.
void colocated_to_words(const ColocatedMb& col, uint32_t words[4]);
ColocatedMb colocated_from_words(const uint32_t words[4]);

// Spatial direct motion (clause 8.4.1.2.2) of the MB: reference index per list (-1: list not
// used) and the vector of every 8x8 quadrant. It serves B_Skip, B_Direct_16x16 and
// B_Direct_8x8 alike (the neighbors are the MB's A, B and C).
struct DirectMotion {
  int ref_idx[2] = {-1, -1};
  Mv mv[2][4];
};
DirectMotion direct_spatial(const MotionField& mf, int mbx, int mby, const ColocatedMb& col);

}  // namespace fvm

#endif
