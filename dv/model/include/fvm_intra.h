// Fulmar-VENC reference model: intra prediction (Intra4x4, Intra16x16, chroma 8x8) from
// neighbor samples and availability flags, as the standard defines them for 8-bit 4:2:0.
#ifndef FVM_INTRA_H
#define FVM_INTRA_H

#include <cstdint>

#include "fvm_types.h"

namespace fvm {

enum Intra4x4Mode {
  I4_VERTICAL = 0, I4_HORIZONTAL, I4_DC, I4_DIAG_DOWN_LEFT, I4_DIAG_DOWN_RIGHT,
  I4_VERTICAL_RIGHT, I4_HORIZONTAL_DOWN, I4_VERTICAL_LEFT, I4_HORIZONTAL_UP
};
enum Intra16x16Mode { I16_VERTICAL = 0, I16_HORIZONTAL, I16_DC, I16_PLANE };
enum IntraChromaMode { IC_DC = 0, IC_HORIZONTAL, IC_VERTICAL, IC_PLANE };

// Neighbors of a 4x4 block: top[0..7] is p[x,-1] (4..7 the top-right), left[y] is p[-1,y].
struct Intra4x4Nbr {
  uint8_t top[8] = {};
  uint8_t left[4] = {};
  uint8_t topleft = 0;
  bool avail_top = false;
  bool avail_left = false;
  bool avail_topleft = false;
  bool avail_topright = false;   // when false and top is available, p[3,-1] is substituted
};

struct Intra16Nbr {
  uint8_t top[16] = {};
  uint8_t left[16] = {};
  uint8_t topleft = 0;
  bool avail_top = false;
  bool avail_left = false;
  bool avail_topleft = false;
};

// One chroma component's 8x8 block neighbors.
struct ChromaNbr {
  uint8_t top[8] = {};
  uint8_t left[8] = {};
  uint8_t topleft = 0;
  bool avail_top = false;
  bool avail_left = false;
  bool avail_topleft = false;
};

bool intra4x4_mode_allowed(int mode, const Intra4x4Nbr& n);
bool intra16_mode_allowed(int mode, const Intra16Nbr& n);
bool chroma_mode_allowed(int mode, const ChromaNbr& n);

// Prediction, raster order (pred[x + 4y], pred[x + 16y], pred[x + 8y]).
void predict_intra4x4(int mode, const Intra4x4Nbr& n, uint8_t pred[16]);
void predict_intra16(int mode, const Intra16Nbr& n, uint8_t pred[256]);
void predict_chroma(int mode, const ChromaNbr& n, uint8_t pred[64]);

// Neighbor gathering from a (partly reconstructed) plane. (x0, y0) is the block's top-left
// sample; the flags say which neighbors are available for intra prediction.
Intra4x4Nbr gather_intra4x4(const Plane& p, int x0, int y0, bool left, bool top, bool topleft,
                            bool topright);
Intra16Nbr gather_intra16(const Plane& p, int x0, int y0, bool left, bool top, bool topleft);
ChromaNbr gather_chroma(const Plane& p, int x0, int y0, bool left, bool top, bool topleft);

// Availability of the 4x4 block's neighbors from the MB-level availability of A (left),
// B (top), C (top-right) and D (top-left) MBs, for luma4x4BlkIdx blk. Blocks whose
// top-right lies in a later block in decoding order (3, 7, 11, 13, 15, and 5 without C)
// get topright = false.
void intra4x4_block_avail(int blk, bool mb_a, bool mb_b, bool mb_c, bool mb_d, bool* left,
                          bool* top, bool* topleft, bool* topright);

}  // namespace fvm

#endif
