// fv_rc_ut_dpi: DPI-C glue of the rate-control testbench. One reference-model rate controller
// (fvm::RateControl, doc/algorithms-coding.rst, rate control) per channel with the channel's
// register values (fvm::RcSettings). The testbench drives it in each channel's coding order,
// independent of any timing: an IDR reset and a frame start at each frame, the row QP at each
// row's first MB, then that MB's coded size. Only int scalars cross the boundary.
#include <cstdint>

#include "fvm_rc.h"

namespace {

constexpr int kChannels = 8;

struct Channel {
  fvm::RateControl rc;
  fvm::RcSettings set;
};

Channel g_ch[kChannels];

bool ch_ok(int ch) { return ch >= 0 && ch < kChannels; }

// Field numbers of rcut_set (the testbench names the same values)
enum { F_MODE = 0, F_QP_I, F_QP_P, F_QP_B, F_QP_MIN, F_QP_MAX, F_DQP_ROW, F_TGT_I, F_TGT_P,
       F_TGT_B, F_GAIN };

}  // namespace

extern "C" {

// A register value of the channel, used from the next frame start on.
int rcut_set(int ch, int field, int value) {
  if (!ch_ok(ch)) return -1;
  fvm::RcSettings& s = g_ch[ch].set;
  switch (field) {
    case F_MODE: s.mode = value; break;
    case F_QP_I: s.qp[0] = value; break;
    case F_QP_P: s.qp[1] = value; break;
    case F_QP_B: s.qp[2] = value; break;
    case F_QP_MIN: s.qp_min = value; break;
    case F_QP_MAX: s.qp_max = value; break;
    case F_DQP_ROW: s.dqp_row = value; break;
    case F_TGT_I: s.tgt[0] = uint32_t(value); break;
    case F_TGT_P: s.tgt[1] = uint32_t(value); break;
    case F_TGT_B: s.tgt[2] = uint32_t(value); break;
    case F_GAIN: s.gain = uint32_t(value); break;
    default: return -1;
  }
  return 0;
}

// IDR reset of the channel's rate state.
int rcut_reset(int ch) {
  if (!ch_ok(ch)) return -1;
  g_ch[ch].rc.reset();
  return 0;
}

// Start of a frame (FIRST = 1).
int rcut_frame_start(int ch) {
  if (!ch_ok(ch)) return -1;
  g_ch[ch].rc.frame_start();
  return 0;
}

// QP of the row whose first MB is the channel's next MB in coding order.
int rcut_row_qp(int ch, int ftype, int slice_first_row, int qp_ovr, int qp) {
  if (!ch_ok(ch) || ftype < 0 || ftype > 2) return -1;
  return g_ch[ch].rc.row_qp(g_ch[ch].set, ftype, slice_first_row != 0, qp_ovr != 0, qp);
}

// Coded size of the channel's next MB in coding order; counted = 0 for frames whose sizes rate
// control does not count (fixed QP, descriptor override).
int rcut_add_size(int ch, int bits, int ftype, int counted) {
  if (!ch_ok(ch) || ftype < 0 || ftype > 2) return -1;
  g_ch[ch].rc.add_size(bits, ftype, g_ch[ch].set, counted != 0);
  return 0;
}

// VBUF of the channel after the counts so far (diagnostics).
long long rcut_vbuf(int ch) {
  if (!ch_ok(ch)) return 0;
  return g_ch[ch].rc.vbuf();
}

}  // extern "C"
