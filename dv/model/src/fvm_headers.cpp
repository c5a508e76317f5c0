// Fulmar-VENC reference model: SPS, PPS and slice header writers.
#include "fvm_headers.h"

namespace fvm {

SpsParams sps_for_size(int width, int height, int level_idc) {
  SpsParams s;
  s.level_idc = level_idc;
  s.width_mbs = (width + 15) / 16;
  s.height_mbs = (height + 15) / 16;
  s.crop_right = (s.width_mbs * 16 - width) / 2;
  s.crop_bottom = (s.height_mbs * 16 - height) / 2;
  return s;
}

int default_nal_ref_idc(SliceType type, bool idr) {
  if (idr) return 3;
  switch (type) {
    case SliceType::B: return 0;
    default: return 2;
  }
}

int slice_type_code(SliceType type) { return int(type) + 5; }

void write_sps(BitWriter& bw, const SpsParams& sps) {
  bw.put_bits(8, 77);          // profile_idc: Main
  bw.put_flag(false);          // constraint_set0_flag
  bw.put_flag(true);           // constraint_set1_flag
  bw.put_flag(false);          // constraint_set2_flag
  bw.put_flag(false);          // constraint_set3_flag
  bw.put_flag(false);          // constraint_set4_flag
  bw.put_flag(false);          // constraint_set5_flag
  bw.put_bits(2, 0);           // reserved_zero_2bits
  bw.put_bits(8, uint32_t(sps.level_idc));
  bw.put_ue(0);                // seq_parameter_set_id
  bw.put_ue(kLog2MaxFrameNum - 4);
  bw.put_ue(0);                // pic_order_cnt_type
  bw.put_ue(kLog2MaxPocLsb - 4);
  bw.put_ue(uint32_t(sps.max_num_ref_frames));
  bw.put_flag(false);          // gaps_in_frame_num_value_allowed_flag
  bw.put_ue(uint32_t(sps.width_mbs - 1));
  bw.put_ue(uint32_t(sps.height_mbs - 1));
  bw.put_flag(true);           // frame_mbs_only_flag
  bw.put_flag(true);           // direct_8x8_inference_flag
  bool crop = sps.crop_left || sps.crop_right || sps.crop_top || sps.crop_bottom;
  bw.put_flag(crop);           // frame_cropping_flag
  if (crop) {
    bw.put_ue(uint32_t(sps.crop_left));
    bw.put_ue(uint32_t(sps.crop_right));
    bw.put_ue(uint32_t(sps.crop_top));
    bw.put_ue(uint32_t(sps.crop_bottom));
  }
  bw.put_flag(false);          // vui_parameters_present_flag
  bw.trailing_bits();
}

void write_pps(BitWriter& bw, const PpsParams& pps) {
  bw.put_ue(0);                // pic_parameter_set_id
  bw.put_ue(0);                // seq_parameter_set_id
  bw.put_flag(false);          // entropy_coding_mode_flag: CAVLC
  bw.put_flag(false);          // bottom_field_pic_order_in_frame_present_flag
  bw.put_ue(0);                // num_slice_groups_minus1
  bw.put_ue(0);                // num_ref_idx_l0_default_active_minus1
  bw.put_ue(0);                // num_ref_idx_l1_default_active_minus1
  bw.put_flag(false);          // weighted_pred_flag
  bw.put_bits(2, 0);           // weighted_bipred_idc
  bw.put_se(kPicInitQp - 26);  // pic_init_qp_minus26
  bw.put_se(0);                // pic_init_qs_minus26
  bw.put_se(pps.chroma_qp_index_offset);
  bw.put_flag(true);           // deblocking_filter_control_present_flag
  bw.put_flag(false);          // constrained_intra_pred_flag
  bw.put_flag(false);          // redundant_pic_cnt_present_flag
  bw.trailing_bits();
}

void write_slice_header(BitWriter& bw, const SliceHeader& sh) {
  bw.put_ue(uint32_t(sh.first_mb_in_slice));
  bw.put_ue(uint32_t(slice_type_code(sh.type)));
  bw.put_ue(0);                // pic_parameter_set_id
  bw.put_bits(kLog2MaxFrameNum, uint32_t(sh.frame_num) & ((1u << kLog2MaxFrameNum) - 1));
  if (sh.idr) bw.put_ue(uint32_t(sh.idr_pic_id));
  bw.put_bits(kLog2MaxPocLsb, uint32_t(sh.pic_order_cnt_lsb) & ((1u << kLog2MaxPocLsb) - 1));
  if (sh.type == SliceType::B) bw.put_flag(true);    // direct_spatial_mv_pred_flag
  if (sh.type != SliceType::I) bw.put_flag(false);   // num_ref_idx_active_override_flag
  if (sh.type != SliceType::I) bw.put_flag(false);   // ref_pic_list_modification_flag_l0
  if (sh.type == SliceType::B) bw.put_flag(false);   // ref_pic_list_modification_flag_l1
  if (sh.nal_ref_idc != 0) {
    if (sh.idr) {
      bw.put_flag(false);      // no_output_of_prior_pics_flag
      bw.put_flag(false);      // long_term_reference_flag
    } else {
      bw.put_flag(false);      // adaptive_ref_pic_marking_mode_flag
    }
  }
  bw.put_se(sh.slice_qp - kPicInitQp);                // slice_qp_delta
  bw.put_ue(uint32_t(sh.disable_deblocking_filter_idc));
  if (sh.disable_deblocking_filter_idc != 1) {
    bw.put_se(sh.slice_alpha_c0_offset_div2);
    bw.put_se(sh.slice_beta_offset_div2);
  }
}

}  // namespace fvm
