// Fulmar-VENC reference model: rate control.
#include "fvm_rc.h"

#include <cmath>

namespace fvm {

namespace {

constexpr int64_t kVbufMax = (int64_t(1) << 35) - 1;
constexpr int64_t kVbufMin = -(int64_t(1) << 35);

int clip(int lo, int hi, int v) { return v < lo ? lo : (v > hi ? hi : v); }

}  // namespace

RcSettings rc_settings_for_rate(int mode, double bitrate, double fps, int mbs, int n_i, int n_p,
                                int n_b, double buffer_bits, int qp_i, int qp_p, int qp_b,
                                int qp_min, int qp_max, int dqp_row) {
  RcSettings s;
  s.mode = mode;
  s.qp[0] = qp_i;
  s.qp[1] = qp_p;
  s.qp[2] = qp_b;
  s.qp_min = qp_min;
  s.qp_max = qp_max;
  s.dqp_row = dqp_row;
  const double w[3] = {4.0, 2.0, 1.0};
  double den = fps * mbs * (n_i * w[0] + n_p * w[1] + n_b * w[2]);
  for (int x = 0; x < 3; ++x) {
    double t = 16.0 * bitrate * (n_i + n_p + n_b) * w[x] / den;
    if (t > 16777215.0) t = 16777215.0;
    s.tgt[x] = uint32_t(std::llround(t));
  }
  double g = std::ldexp(1.0, 28) * 6.0 / buffer_bits;
  if (g > 16777215.0) g = 16777215.0;
  s.gain = uint32_t(std::llround(g));
  return s;
}

void RateControl::reset() {
  sizes_.clear();
  n_done_ = 0;
  vbuf_ = 0;
  first_ = true;
}

void RateControl::count_until(int64_t last) {
  while (int64_t(n_done_) <= last && n_done_ < sizes_.size()) {
    const Size& z = sizes_[n_done_];
    if (z.counted && z.mode != RC_FIXED && z.mode != 3) {
      int64_t v = vbuf_ + int64_t(16) * z.bits - int64_t(z.tgt);
      if (v > kVbufMax) v = kVbufMax;
      if (v < kVbufMin) v = kVbufMin;
      if (z.mode == RC_VBR && v < 0) v = 0;
      vbuf_ = v;
    }
    ++n_done_;
  }
}

int RateControl::row_qp(const RcSettings& s, int ftype, bool first_row_of_slice, bool qp_ovr,
                        int ovr_qp) {
  int64_t g = int64_t(sizes_.size());
  count_until(g - kRcK);
  int qp;
  if (qp_ovr) {
    qp = ovr_qp > 51 ? 51 : ovr_qp;
  } else if (s.mode != RC_CBR && s.mode != RC_VBR) {
    qp = s.qp[ftype] > 51 ? 51 : s.qp[ftype];
  } else {
    int64_t prod = vbuf_ * int64_t(s.gain);    // 36 x 24 bits: fits 60 bits signed
    int64_t dq64 = prod >> 32;                 // floor
    int dq = int(dq64 < -51 ? -51 : (dq64 > 51 ? 51 : dq64));
    qp = clip(s.qp_min, s.qp_max, s.qp[ftype] + dq);
    if (!first_) qp = clip(qp_prev_ - s.dqp_row, qp_prev_ + s.dqp_row, qp);
    if (!first_row_of_slice) qp = clip(qp_slice_ - 12, qp_slice_ + 12, qp);
  }
  qp_prev_ = qp;
  first_ = false;
  if (first_row_of_slice) qp_slice_ = qp;
  return qp;
}

void RateControl::add_size(int bits, int ftype, const RcSettings& s, bool counted) {
  Size z;
  z.bits = bits;
  z.ftype = ftype;
  z.mode = s.mode;
  z.tgt = s.tgt[ftype];
  z.counted = counted;
  sizes_.push_back(z);
}

}  // namespace fvm
