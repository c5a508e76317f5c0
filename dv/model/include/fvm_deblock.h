// Fulmar-VENC reference model: deblocking filter of a whole frame (clause 8.7), 8-bit 4:2:0,
// frame MBs, 4x4 transforms only.
#ifndef FVM_DEBLOCK_H
#define FVM_DEBLOCK_H

#include <cstdint>
#include <vector>

#include "fvm_types.h"

namespace fvm {

// Per-MB data the filter needs.
struct DbfMbInfo {
  bool intra = false;
  bool pcm = false;          // I_PCM: qP 0 for the filter
  int qp = 26;               // QPY of the MB
  int slice = 0;             // index into the slice parameter list
  uint16_t nz = 0;           // bit x4 + 4 y4: the 4x4 luma block has nonzero coefficients
  // Reference picture identity per list and 4x4 block (-1: list not used), and vectors.
  int ref_pic[2][16] = {{-1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1},
                        {-1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1}};
  Mv mv[2][16];
};

struct DbfSliceParams {
  int disable_deblocking_filter_idc = 0;
  int slice_alpha_c0_offset_div2 = 0;
  int slice_beta_offset_div2 = 0;
};

extern const uint8_t kDbfAlpha[52];
extern const uint8_t kDbfBeta[52];
extern const uint8_t kDbfTc0[52][3];   // bS 1..3

// Boundary strength between 4x4 blocks p (in MB mp) and q (in MB mq); mb_edge when the
// edge is a macroblock edge.
int boundary_strength(const DbfMbInfo& mp, int blk_p, const DbfMbInfo& mq, int blk_q,
                      bool mb_edge);

// Filters the frame in place. mbs has width_mbs * height_mbs entries in raster order.
void deblock_frame(Frame& f, const std::vector<DbfMbInfo>& mbs,
                   const std::vector<DbfSliceParams>& slices, int chroma_qp_index_offset);

}  // namespace fvm

#endif
