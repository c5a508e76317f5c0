// Fulmar-VENC reference model: the frame encoder of one channel. Source fetch (NV12 or
// I420, stride, crop, edge replication), the MB coding order with per-row QP from rate
// control, belt positions per group, mode decision and reconstruction per MB, CAVLC into row
// staging records, row joining per slice (skip-run merging, carrier mb_qp_delta, I_PCM
// alignment), slice headers, parameter sets, emulation prevention, deblocking, colocated
// motion data and the bitstream ring (doc/architecture.rst, doc/formats.rst,
// doc/algorithms-coding.rst, doc/belt.rst).
#ifndef FVM_ENC_H
#define FVM_ENC_H

#include <cstdint>
#include <memory>
#include <vector>

#include "fvm_bits.h"
#include "fvm_md.h"
#include "fvm_rc.h"
#include "fvm_sched.h"
#include "fvm_types.h"

namespace fvm {

// Source fetch (doc/formats.rst, source picture): coded frame of ceil(crop / 16) MBs, pixels
// beyond the crop copied from the last column and row. cb/cr planes: NV12 uses cb as the
// interleaved plane and ignores cr.
Frame source_fetch(const uint8_t* y, const uint8_t* cb, const uint8_t* cr, int y_stride,
                   int c_stride, bool nv12, int crop_x, int crop_y, int crop_w, int crop_h);

// Per-channel settings that are not per frame.
struct ChannelParams {
  int level_idc = 40;
  int cqpo = 0;                 // chroma_qp_index_offset (-12..12)
  RcSettings rc;
  // max_num_ref_frames of the SPS: 2 (doc/algorithms-coding.rst, SPS), so that the decoder's
  // DPB keeps both reference pictures a B frame's lists name (L0 and L1 may name one picture).
  int max_num_ref_frames = 2;
};

// Per-frame parameters (the descriptor's fields the model uses).
struct FrameParams {
  int type = 0;                 // 0 I, 1 P, 2 B
  bool idr = false;             // every I frame of this release is coded as IDR
  bool sps_pps = false;         // SPS and PPS before the frame (always when idr)
  int crop_w = 0, crop_h = 0;   // visible size (frame cropping in the SPS)
  int slice_h = 2;              // 0 one row, 1 one group, 2 whole frame
  int dbf_idc = 0;
  int alpha = 0, beta = 0;      // slice_alpha_c0_offset_div2, slice_beta_offset_div2
  int frame_num = 0;            // 8 bits
  int poc = 0;                  // pic_order_cnt_lsb = poc mod 256
  int idr_pic_id = 0;
  bool qp_ovr = false;          // code the frame at qp (descriptor QP_OVR)
  int qp = 26;
  bool fme_on = true;           // FME_ON = CFG_FME_EN and CTRL.FME_EN
  // B frame whose L0 and L1 name one picture (descriptor L0_Y equal to L1_Y): both lists
  // hold the last reference, and deblocking compares pictures, not lists.
  bool same_ref = false;
};

// A reference picture: deblocked reconstruction and colocated motion data (I, P frames).
struct RefPicture {
  Frame rec;
  std::vector<uint32_t> col;    // four words per MB, raster (doc/formats.rst)
};

// One row staging record (doc/algorithms-coding.rst, row staging and joining).
struct RowStage {
  enum Action { END = 0, QPD = 1, ALIGN = 2 };
  struct Segment {
    BitWriter bits;
    int action = END;
  };
  int mby = 0;
  int lead = 0;
  int trail = 0;
  bool all_skip = true;
  int qp = 26;
  bool has_carrier = false;
  bool first_of_slice = false;
  bool last_of_slice = false;
  int end_qp = 26;              // QPY after the row's last MB as a decoder derives it
  int pcm_points = 0;
  std::vector<Segment> segs;
  int body_bits() const;
  int qpd_pos() const;          // body bit offset of the carrier's mb_qp_delta (0 if none)
  // Byte image of the row's staging slot (doc/formats.rst, row staging slots): the 32-byte
  // header (frame tag and row sequence number from the caller) and the body, zero-padded to
  // a whole byte. The slot layout has no field for I_PCM alignment points.
  std::vector<uint8_t> slot_image(int mb_count, int tag, int seq) const;
};

struct SliceRecord {
  int first_mb = 0;
  int num_mbs = 0;
  int qp = 26;
  size_t offset = 0;            // byte offset of the slice's first start code in the frame
  size_t length = 0;            // bytes, start codes and emulation prevention included
  bool sps_pps = false;
};

struct EncodedFrame {
  int type = 0;
  int wmb = 0, hmb = 0;
  std::vector<uint8_t> bytes;         // Annex B byte stream of the frame
  Frame recon;                        // deblocked reconstruction, coded size
  Frame recon_unfiltered;
  std::vector<MbDecision> mbs;        // in coding order
  std::vector<int> mb_index;          // raster MB address -> index in mbs
  std::vector<int> row_qp;
  std::vector<int> d16[2];            // belt offset per group and list
  std::vector<int> row_bt[2];         // belt top per MB row and list
  std::vector<uint32_t> col;          // colocated words (I, P frames)
  std::vector<RowStage> rows;
  std::vector<SliceRecord> slices;
};

// Encoder of one channel: keeps the rate-control state, frame_num and the references.
class ChannelEncoder {
 public:
  ChannelEncoder(const EncConfig& cfg, const ChannelParams& ch);
  // Encode one frame. P frames use the last reference (L0); B frames the previous (L0) and
  // the last (L1) reference in coding order, or the last reference in both lists when
  // p.same_ref is set. frame_num is taken from p when
  // auto_frame_num() is false.
  EncodedFrame encode(const Frame& src, FrameParams p);
  void set_auto_frame_num(bool on) { auto_frame_num_ = on; }
  const RateControl& rc() const { return rc_; }
  const RefPicture* last_ref() const { return last_.get(); }

 private:
  EncConfig cfg_;
  ChannelParams ch_;
  RateControl rc_;
  bool auto_frame_num_ = true;
  int frame_num_ = 0;
  std::shared_ptr<RefPicture> last_;
  std::shared_ptr<RefPicture> prev_;
};

// Places a byte stream into a ring of ring_size bytes starting at offset start (the ring's
// write pointer); returns the new write pointer. Bytes beyond the ring wrap to offset 0.
size_t ring_place(std::vector<uint8_t>& ring, size_t start, const std::vector<uint8_t>& bytes);

}  // namespace fvm

#endif
