// Fulmar-VENC reference model: motion-compensated prediction (clause 8.4.2.2): luma
// quarter-sample interpolation, chroma eighth-sample interpolation (4:2:0 frames),
// reference coordinates clamped into the picture, default weighted bi-prediction.
#ifndef FVM_MC_H
#define FVM_MC_H

#include <cstdint>

#include "fvm_types.h"

namespace fvm {

// One luma prediction sample at integer position (xint, yint) with fraction (xfrac, yfrac)
// in quarter samples.
uint8_t luma_sample(const Plane& ref, int xint, int yint, int xfrac, int yfrac);

// Luma block prediction: block at (x0, y0) of size w x h, motion vector mv (quarter samples).
void mc_luma(const Plane& ref, int x0, int y0, int w, int h, Mv mv, uint8_t* out, int stride);

// Chroma block prediction: block at chroma position (xc0, yc0) of size w x h; mv is the
// luma vector, used as an eighth-sample chroma vector (frames, 4:2:0).
void mc_chroma(const Plane& ref, int xc0, int yc0, int w, int h, Mv mv, uint8_t* out,
               int stride);

// Default weighted sample prediction for bi-prediction: (a + b + 1) >> 1.
void bipred_average(const uint8_t* a, const uint8_t* b, uint8_t* out, int n);

// Prediction of a whole partition (luma w x h at (x0, y0), chroma w/2 x h/2) into an MB
// buffer: pred_y 16x16 at (x0 & 15, y0 & 15), pred_cb/cr 8x8. use[l] says whether list l
// predicts; with both lists the default average is applied.
void mc_partition(const Frame* ref0, const Frame* ref1, const bool use[2], const Mv mv[2],
                  int x0, int y0, int w, int h, uint8_t pred_y[256], uint8_t pred_cb[64],
                  uint8_t pred_cr[64]);

}  // namespace fvm

#endif
