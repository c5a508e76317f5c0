// Fulmar-VENC reference model: per-channel rate control (doc/algorithms-coding.rst, rate
// control): fixed QP, CBR and VBR with a virtual buffer in 1/16 bit, one QP per MB row, the
// K-position rule (a row's QP sees exactly the sizes of MBs at least K coding-order positions
// earlier since the last reset), row-to-row and slice QP clamps.
#ifndef FVM_RC_H
#define FVM_RC_H

#include <cstddef>
#include <cstdint>
#include <vector>

namespace fvm {

constexpr int kRcK = 32;

enum RcMode { RC_FIXED = 0, RC_CBR = 1, RC_VBR = 2 };

// The channel's rate-control registers (sampled per frame).
struct RcSettings {
  int mode = RC_FIXED;          // 3 (reserved) is treated as fixed
  int qp[3] = {26, 28, 30};     // RC_QP_I, RC_QP_P, RC_QP_B
  int qp_min = 0;
  int qp_max = 51;
  int dqp_row = 2;              // 0..12
  uint32_t tgt[3] = {0, 0, 0};  // RC_TGT_MB_I/P/B, 1/16 bit per MB (24 bits)
  uint32_t gain = 0;            // 2^-32 QP per 1/16 bit (24 bits)
};

// Software's register values for a bit rate (doc/algorithms-coding.rst, state and units).
RcSettings rc_settings_for_rate(int mode, double bitrate, double fps, int mbs_per_frame,
                                int n_i, int n_p, int n_b, double buffer_bits, int qp_i,
                                int qp_p, int qp_b, int qp_min, int qp_max, int dqp_row);

class RateControl {
 public:
  // IDR reset: VBUF 0, indices 0, pending sizes discarded.
  void reset();
  // Start of a frame (FIRST = 1).
  void frame_start() { first_ = true; }
  // QP of the row whose first MB is the next MB to dispatch (index = sizes recorded so far).
  // qp_ovr codes the frame at ovr_qp (descriptor override).
  int row_qp(const RcSettings& s, int ftype, bool first_row_of_slice, bool qp_ovr, int ovr_qp);
  // Coded size of the next MB in coding order. counted = false for frames whose bits rate
  // control does not count (fixed QP, descriptor override).
  void add_size(int bits, int ftype, const RcSettings& s, bool counted);

  int64_t vbuf() const { return vbuf_; }
  uint64_t index() const { return sizes_.size(); }

 private:
  struct Size {
    int bits;
    int ftype;
    int mode;
    uint32_t tgt;
    bool counted;
  };
  void count_until(int64_t last);
  std::vector<Size> sizes_;
  size_t n_done_ = 0;
  int64_t vbuf_ = 0;
  int qp_prev_ = 26;
  int qp_slice_ = 26;
  bool first_ = true;
};

}  // namespace fvm

#endif
