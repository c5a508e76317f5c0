// Fulmar-VENC reference model: sequence parameter set, picture parameter set and slice
// header RBSPs with the fixed stream syntax of the team decisions.
#ifndef FVM_HEADERS_H
#define FVM_HEADERS_H

#include "fvm_bits.h"
#include "fvm_types.h"

namespace fvm {

struct SpsParams {
  int level_idc = 40;
  int width_mbs = 1;        // PicWidthInMbs
  int height_mbs = 1;       // PicHeightInMapUnits (frame_mbs_only)
  // frame_crop_*_offset in 2-sample units (4:2:0 frame); cropping is on when any is nonzero.
  int crop_left = 0;
  int crop_right = 0;
  int crop_top = 0;
  int crop_bottom = 0;
  int max_num_ref_frames = 2;  // doc/algorithms-coding.rst, SPS: past and future reference for B
};

// SPS for a display size: coded size rounded up to MBs, crop on the right and bottom.
SpsParams sps_for_size(int width, int height, int level_idc);

struct PpsParams {
  int chroma_qp_index_offset = 0;
};

struct SliceHeader {
  int first_mb_in_slice = 0;
  SliceType type = SliceType::I;
  bool idr = false;
  int nal_ref_idc = 3;      // 3 IDR, 2 P, 0 B (default_nal_ref_idc)
  int frame_num = 0;        // 8 bits
  int idr_pic_id = 0;
  int pic_order_cnt_lsb = 0;// 8 bits
  int slice_qp = 26;        // SliceQPY; slice_qp_delta = slice_qp - 26
  int disable_deblocking_filter_idc = 0;
  int slice_alpha_c0_offset_div2 = 0;
  int slice_beta_offset_div2 = 0;
};

constexpr int kLog2MaxFrameNum = 8;
constexpr int kLog2MaxPocLsb = 8;
constexpr int kPicInitQp = 26;

int default_nal_ref_idc(SliceType type, bool idr);
inline int slice_nal_unit_type(const SliceHeader& sh) { return sh.idr ? NAL_IDR : NAL_SLICE; }
// slice_type written (5..7: all slices of the picture have the same type)
int slice_type_code(SliceType type);

void write_sps(BitWriter& bw, const SpsParams& sps);   // complete RBSP with trailing bits
void write_pps(BitWriter& bw, const PpsParams& pps);   // complete RBSP with trailing bits
void write_slice_header(BitWriter& bw, const SliceHeader& sh);  // header only

}  // namespace fvm

#endif
