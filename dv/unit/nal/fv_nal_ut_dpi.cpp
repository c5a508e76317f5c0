// fv_nal_ut_dpi: DPI-C glue of the NAL packer unit testbench. Expected bytes of one ring slice
// of the packer: SPS and PPS NAL units (when the slice carries them) and the slice NAL unit,
// written with the reference model library (dv/model, libfvm.a): its SPS, PPS and slice-header
// writers, its bit writer (ue(v), se(v), byte alignment, rbsp_trailing_bits) and its NAL writer
// (start code, header byte, emulation prevention). The rows of the slice are joined here as
// doc/algorithms-coding.rst (row staging and joining) and doc/formats.rst (row staging slots,
// joining rows) state it: skip runs merged across row ends, the carrier's mb_qp_delta at
// QPD_POS, zero bits to the byte boundary at each I_PCM point. Only int scalars cross the
// boundary: begin a slice, give its rows (fields, I_PCM points, body bytes), end it, then read
// the bytes one by one.
#include <algorithm>
#include <cstdint>
#include <vector>

#include "fvm_bits.h"
#include "fvm_headers.h"

namespace {

struct Slice {
  fvm::SliceHeader sh;
  bool sps_pps = false;
  int level = 40;
  int crop_w = 16;
  int crop_h = 16;
  int cqpo = 0;
  int pend = 0;
  int qp_prev = 26;
  fvm::BitWriter data;
};

struct Row {
  int lead = 0;
  int trail = 0;
  bool all_skip = false;
  int qp = 26;
  bool carrier = false;
  int qpd_pos = 0;
  int nbits = 0;
  std::vector<int> pcm;
  std::vector<uint8_t> body;
};

Slice g_slice;
Row g_row;
std::vector<uint8_t> g_out;

int body_bit(const Row& r, int n) { return (r.body[size_t(n / 8)] >> (7 - n % 8)) & 1; }

// One row of the slice, doc/formats.rst (joining rows) step 1 or 2.
void join_row(Slice& s, const Row& r) {
  if (r.all_skip) {
    s.pend += r.lead;
    return;
  }
  if (s.sh.type != fvm::SliceType::I) s.data.put_ue(uint32_t(s.pend + r.lead));
  // Segment ends: QPD_POS (carrier) and the I_PCM points, increasing; BITS ends the body.
  std::vector<int> pcm = r.pcm;
  std::sort(pcm.begin(), pcm.end());
  size_t ip = 0;
  for (int n = 0; n <= r.nbits; ++n) {
    if (r.carrier && n == r.qpd_pos) {
      s.data.put_se(r.qp - s.qp_prev);
      s.qp_prev = r.qp;
    }
    while (ip < pcm.size() && pcm[ip] == n) {
      s.data.align_zero();
      ++ip;
    }
    if (n < r.nbits) s.data.put_bits(1, uint32_t(body_bit(r, n)));
  }
  s.pend = r.trail;
}

}  // namespace

extern "C" {

// Starts a ring slice: the slice header fields (ft 0 I, 1 P, 2 B), and with sps_pps the SPS
// (level, visible size) and PPS (chroma_qp_index_offset) before it.
void nalut_slice_begin(int first_mb, int ft, int idr, int frame_num, int idr_pic_id, int poc,
                       int qp, int didc, int alpha, int beta, int sps_pps, int level, int crop_w,
                       int crop_h, int cqpo) {
  g_slice = Slice();
  fvm::SliceHeader& sh = g_slice.sh;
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
  g_slice.sps_pps = sps_pps != 0;
  g_slice.level = level;
  g_slice.crop_w = crop_w;
  g_slice.crop_h = crop_h;
  g_slice.cqpo = cqpo;
  g_slice.qp_prev = qp;
  fvm::write_slice_header(g_slice.data, sh);
}

// Starts a row of the slice (the row record's fields).
void nalut_row_begin(int lead, int trail, int all_skip, int qp, int carrier, int qpd_pos,
                     int nbits) {
  g_row = Row();
  g_row.lead = lead;
  g_row.trail = trail;
  g_row.all_skip = all_skip != 0;
  g_row.qp = qp;
  g_row.carrier = carrier != 0;
  g_row.qpd_pos = qpd_pos;
  g_row.nbits = nbits;
}
void nalut_row_pcm(int pos) { g_row.pcm.push_back(pos); }
void nalut_row_byte(int b) { g_row.body.push_back(uint8_t(b)); }
// Joins the row; returns -1 when fewer body bytes than ceil(NBITS / 8) were given.
int nalut_row_end() {
  if (g_row.body.size() * 8 < size_t(g_row.nbits)) return -1;
  join_row(g_slice, g_row);
  return 0;
}

// Ends the slice (final skip run, rbsp_slice_trailing_bits) and writes the ring slice's NAL
// units; returns the number of bytes.
int nalut_slice_end() {
  fvm::VectorSink sink;
  fvm::NalWriter w(sink);
  if (g_slice.sps_pps) {
    fvm::BitWriter sps;
    fvm::write_sps(sps, fvm::sps_for_size(g_slice.crop_w, g_slice.crop_h, g_slice.level));
    w.write(3, fvm::NAL_SPS, sps);
    fvm::BitWriter pps;
    fvm::PpsParams pp;
    pp.chroma_qp_index_offset = g_slice.cqpo;
    fvm::write_pps(pps, pp);
    w.write(3, fvm::NAL_PPS, pps);
  }
  if (g_slice.sh.type != fvm::SliceType::I && g_slice.pend > 0)
    g_slice.data.put_ue(uint32_t(g_slice.pend));
  g_slice.data.trailing_bits();
  w.write(g_slice.sh.nal_ref_idc, fvm::slice_nal_unit_type(g_slice.sh), g_slice.data);
  g_out = sink.data;
  return int(g_out.size());
}

int nalut_byte(int i) { return (i >= 0 && size_t(i) < g_out.size()) ? g_out[size_t(i)] : -1; }

}  // extern "C"
