// fv_ec_ut_dpi: DPI-C glue of the CAVLC unit testbenches. Expected bits of one
// residual_block_cavlc (doc/algorithms-coding.rst, residual_block_cavlc), of a bit string
// written with the model's bit writer, and of a NAL unit's Annex B bytes (start code, header
// byte, RBSP with rbsp_trailing_bits, emulation prevention) written with the model's NAL
// writer, for a bit string or for the model's SPS, PPS and slice header (with slice data),
// from the reference model library (dv/model, libfvm.a). Only int scalars cross the boundary:
// set the inputs, run, read bit by bit or byte by byte.
#include <cstdint>
#include <vector>

#include "fvm_bits.h"
#include "fvm_cavlc.h"
#include "fvm_headers.h"

namespace {

int g_coef[16] = {};
fvm::BitWriter g_bw;
fvm::BitWriter g_str;
fvm::BitWriter g_rbsp;
std::vector<uint8_t> g_nal;

// A complete RBSP through the NAL writer into g_nal; returns the number of bytes.
int nal_out(int nal_ref_idc, int nal_unit_type, const fvm::BitWriter& rbsp) {
  fvm::VectorSink sink;
  fvm::NalWriter w(sink);
  w.write(nal_ref_idc, nal_unit_type, rbsp);
  g_nal = sink.data;
  return int(g_nal.size());
}

}  // namespace

extern "C" {

// Level of coded coefficient i (scan order within the block's coded range).
void ecut_blk_set(int i, int level) {
  if (i >= 0 && i < 16) g_coef[i] = level;
}

// Codes the block (max_num 16, 15 or 4; nc -1 for chroma DC). Returns the number of bits,
// or -1 when a level cannot be coded with level_prefix <= 15.
int ecut_blk_run(int max_num, int nc) {
  bool ok = true;
  g_bw.clear();
  fvm::write_residual_block(g_bw, g_coef, max_num, nc, &ok);
  for (int i = 0; i < 16; ++i) g_coef[i] = 0;
  return ok ? int(g_bw.bit_count()) : -1;
}

int ecut_blk_bit(int i) {
  return (i >= 0 && size_t(i) < g_bw.bit_count()) ? g_bw.bit(size_t(i)) : -1;
}

// Free-form bit string through the model's bit writer (the packer's reference).
void ecut_str_clear() { g_str.clear(); }
void ecut_str_put(int n, int value) { g_str.put_bits(n, uint32_t(value)); }
int ecut_str_bits() { return int(g_str.bit_count()); }
int ecut_str_bit(int i) {
  return (i >= 0 && size_t(i) < g_str.bit_count()) ? g_str.bit(size_t(i)) : -1;
}

// NAL unit: RBSP bits without the trailing bits, then the whole unit through the NAL writer.
void ecut_nal_clear() { g_rbsp.clear(); }
void ecut_nal_put(int n, int value) { g_rbsp.put_bits(n, uint32_t(value)); }
// Appends rbsp_trailing_bits and writes 00 00 00 01, the header byte and the escaped RBSP;
// returns the number of bytes.
int ecut_nal_write(int nal_ref_idc, int nal_unit_type) {
  fvm::BitWriter r = g_rbsp;
  r.trailing_bits();
  return nal_out(nal_ref_idc, nal_unit_type, r);
}
// SPS and PPS NAL units of the model's header writer for a visible size and level, and for
// chroma_qp_index_offset.
int ecut_nal_sps(int level_idc, int width, int height) {
  fvm::BitWriter r;
  fvm::write_sps(r, fvm::sps_for_size(width, height, level_idc));
  return nal_out(3, fvm::NAL_SPS, r);
}
int ecut_nal_pps(int cqpo) {
  fvm::BitWriter r;
  fvm::PpsParams p;
  p.chroma_qp_index_offset = cqpo;
  fvm::write_pps(r, p);
  return nal_out(3, fvm::NAL_PPS, r);
}
// Slice NAL unit: the model's slice header (ft 0 I, 1 P, 2 B), then the slice data bits put
// with ecut_nal_put, then rbsp_slice_trailing_bits.
int ecut_nal_slice(int first_mb, int ft, int idr, int frame_num, int idr_pic_id, int poc, int qp,
                   int didc, int alpha, int beta) {
  fvm::SliceHeader sh;
  sh.first_mb_in_slice = first_mb;
  sh.type = ft == 0 ? fvm::SliceType::I : (ft == 1 ? fvm::SliceType::P : fvm::SliceType::B);
  sh.idr = idr != 0;
  sh.nal_ref_idc = fvm::default_nal_ref_idc(sh.type, sh.idr);
  sh.frame_num = frame_num;
  sh.idr_pic_id = idr_pic_id;
  sh.pic_order_cnt_lsb = poc;
  sh.slice_qp = qp;
  sh.disable_deblocking_filter_idc = didc;
  sh.slice_alpha_c0_offset_div2 = alpha;
  sh.slice_beta_offset_div2 = beta;
  fvm::BitWriter r;
  fvm::write_slice_header(r, sh);
  r.append(g_rbsp);
  r.trailing_bits();
  return nal_out(sh.nal_ref_idc, fvm::slice_nal_unit_type(sh), r);
}
int ecut_nal_byte(int i) { return (i >= 0 && size_t(i) < g_nal.size()) ? g_nal[size_t(i)] : -1; }

}  // extern "C"
