// Fulmar-VENC reference model: DPI-C entry points for the SystemVerilog scoreboard and the
// unit testbenches (import package dv/model/fvm_dpi_pkg.sv). Only C types cross the
// boundary: int, const char*, and packed bit vectors as arrays of 32-bit words
// (svBitVecVal, word 0 holding bits 31:0), so the file builds without svdpi.h.
//
// Frame-level use (per channel): fvm_dpi_init, fvm_dpi_channel, fvm_dpi_src_begin /
// fvm_dpi_src_byte (raw source planes as in memory) or fvm_dpi_src_file, fvm_dpi_encode, then
// the getters (stream bytes, ring bytes, reconstruction, per-MB fields, rows, slices).
// Function-level use: SATD, TQ of a 4x4 block, CAVLC of one block, LPT-DCT, the MV cost, and
// motion search of one MB against a reference loaded with fvm_dpi_me_ref_*.
#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <exception>
#include <memory>
#include <string>
#include <vector>

#include "fvm_cavlc.h"
#include "fvm_enc.h"
#include "fvm_me.h"
#include "fvm_transform.h"

namespace {

using fvm::MbKind;

constexpr int kNone = -(1 << 30);   // returned for a field that does not exist

struct Channel {
  fvm::ChannelParams params;
  std::unique_ptr<fvm::ChannelEncoder> enc;
  // Raw source as in memory.
  std::vector<uint8_t> plane[3];
  int y_stride = 0, c_stride = 0;
  bool nv12 = false;
  int crop_x = 0, crop_y = 0, crop_w = 0, crop_h = 0;
  fvm::EncodedFrame last;
  bool have_last = false;
  std::vector<uint8_t> ring;
  size_t ring_wp = 0;
  bool same_ref = false;   // the next frame's L0 and L1 name one picture
};

struct State {
  fvm::EncConfig cfg = fvm::EncConfig::multicam();
  std::vector<Channel> ch;
  std::string err;
  // Motion-search scratch.
  fvm::Plane me_ref[2];
  uint8_t me_cur[256] = {};
  fvm::MeResult me_res;
  bool me_have = false;
};

State& st() {
  static State s;
  return s;
}

Channel* chan(int c) {
  State& s = st();
  if (c < 0 || c >= int(s.ch.size())) return nullptr;
  return &s.ch[size_t(c)];
}

int mbk_code(MbKind k) {
  switch (k) {
    case MbKind::I4x4: return 0;
    case MbKind::I16x16: return 1;
    case MbKind::IPCM: return 2;
    case MbKind::PSkip: return 3;
    case MbKind::P16x16:
    case MbKind::P16x8:
    case MbKind::P8x16:
    case MbKind::P8x8: return 4;
    case MbKind::BSkip: return 5;
    case MbKind::BDirect16x16: return 6;
    default: return 7;
  }
}

int pt_code(MbKind k) {
  switch (k) {
    case MbKind::P16x8:
    case MbKind::B16x8: return 1;
    case MbKind::P8x16:
    case MbKind::B8x16: return 2;
    case MbKind::P8x8:
    case MbKind::B8x8: return 3;
    default: return 0;
  }
}

uint32_t get_bits(const uint32_t* v, int lsb, int w) {
  uint32_t r = 0;
  for (int i = 0; i < w; ++i) {
    int b = lsb + i;
    r |= ((v[b >> 5] >> (b & 31)) & 1u) << i;
  }
  return r;
}

void put_bits(uint32_t* v, int lsb, int w, uint32_t x) {
  for (int i = 0; i < w; ++i) {
    int b = lsb + i;
    uint32_t m = 1u << (b & 31);
    if ((x >> i) & 1u) {
      v[b >> 5] |= m;
    } else {
      v[b >> 5] &= ~m;
    }
  }
}

int sext(uint32_t v, int w) { return (v & (1u << (w - 1))) ? int(v) - (1 << w) : int(v); }

}  // namespace

extern "C" {

// ---- Set-up ---------------------------------------------------------------------------

// config 0 multi-camera, 1 sensor-node; num_ch channels. Returns 0.
int fvm_dpi_init(int config, int num_ch) {
  State& s = st();
  s.cfg = config ? fvm::EncConfig::sensor_node() : fvm::EncConfig::multicam();
  s.ch.clear();
  s.ch.resize(size_t(num_ch < 1 ? 1 : num_ch));
  for (Channel& c : s.ch) c.enc.reset(new fvm::ChannelEncoder(s.cfg, c.params));
  s.err.clear();
  return 0;
}

// Channel registers (level, chroma QP offset, rate control); resets the channel's state.
int fvm_dpi_channel(int ch, int level_idc, int cqpo, int rc_mode, int qp_i, int qp_p, int qp_b,
                    int qp_min, int qp_max, int dqp_row, int tgt_i, int tgt_p, int tgt_b,
                    int gain, int max_num_ref_frames) {
  Channel* c = chan(ch);
  if (!c) return -1;
  c->params.level_idc = level_idc;
  c->params.cqpo = cqpo;
  c->params.rc.mode = rc_mode;
  c->params.rc.qp[0] = qp_i;
  c->params.rc.qp[1] = qp_p;
  c->params.rc.qp[2] = qp_b;
  c->params.rc.qp_min = qp_min;
  c->params.rc.qp_max = qp_max;
  c->params.rc.dqp_row = dqp_row;
  c->params.rc.tgt[0] = uint32_t(tgt_i) & 0xffffffu;
  c->params.rc.tgt[1] = uint32_t(tgt_p) & 0xffffffu;
  c->params.rc.tgt[2] = uint32_t(tgt_b) & 0xffffffu;
  c->params.rc.gain = uint32_t(gain) & 0xffffffu;
  c->params.max_num_ref_frames = max_num_ref_frames < 1 ? 1 : max_num_ref_frames;
  c->enc.reset(new fvm::ChannelEncoder(st().cfg, c->params));
  c->have_last = false;
  return 0;
}

// Bitstream ring of the channel: size bytes, write pointer start.
int fvm_dpi_ring(int ch, int size, int start) {
  Channel* c = chan(ch);
  if (!c || size <= 0 || start < 0 || start >= size) return -1;
  c->ring.assign(size_t(size), 0);
  c->ring_wp = size_t(start);
  return 0;
}

// ---- Source ---------------------------------------------------------------------------

// Raw source planes as in memory: plane 0 luma (y_stride x rows), plane 1 CbCr (NV12) or Cb,
// plane 2 Cr (I420), chroma planes c_stride x rows / 2. rows covers crop_y + crop_h.
int fvm_dpi_src_begin(int ch, int y_stride, int c_stride, int nv12, int crop_x, int crop_y,
                      int crop_w, int crop_h) {
  Channel* c = chan(ch);
  if (!c || crop_w <= 0 || crop_h <= 0) return -1;
  c->y_stride = y_stride;
  c->c_stride = c_stride;
  c->nv12 = nv12 != 0;
  c->crop_x = crop_x;
  c->crop_y = crop_y;
  c->crop_w = crop_w;
  c->crop_h = crop_h;
  int rows = crop_y + crop_h;
  c->plane[0].assign(size_t(y_stride) * rows, 0);
  c->plane[1].assign(size_t(c_stride) * (rows / 2 + 1), 0);
  c->plane[2].assign(nv12 ? 0 : size_t(c_stride) * (rows / 2 + 1), 0);
  return 0;
}

int fvm_dpi_src_byte(int ch, int plane, int offset, int value) {
  Channel* c = chan(ch);
  if (!c || plane < 0 || plane > 2 || offset < 0 || size_t(offset) >= c->plane[plane].size()) {
    return -1;
  }
  c->plane[plane][size_t(offset)] = uint8_t(value);
  return 0;
}

// Frame index of a raw yuv420p (I420) or NV12 file of width x height, stride = width.
int fvm_dpi_src_file(int ch, const char* path, int width, int height, int nv12, int index,
                     int crop_x, int crop_y, int crop_w, int crop_h) {
  Channel* c = chan(ch);
  if (!c) return -1;
  FILE* f = std::fopen(path, "rb");
  if (!f) return -2;
  size_t fsz = size_t(width) * height * 3 / 2;
  std::vector<uint8_t> b(fsz);
  bool ok = std::fseek(f, long(fsz) * index, SEEK_SET) == 0 &&
            std::fread(b.data(), 1, fsz, f) == fsz;
  std::fclose(f);
  if (!ok) return -3;
  fvm_dpi_src_begin(ch, width, nv12 ? width : width / 2, nv12, crop_x, crop_y, crop_w, crop_h);
  size_t ys = size_t(width) * height;
  // fvm_dpi_src_begin sizes the planes for the crop's rows; the file frame has all rows.
  c->plane[0].resize(std::max(c->plane[0].size(), ys));
  c->plane[1].resize(std::max(c->plane[1].size(), nv12 ? ys / 2 : ys / 4));
  if (!nv12) c->plane[2].resize(std::max(c->plane[2].size(), ys / 4));
  std::memcpy(c->plane[0].data(), b.data(), ys);
  if (nv12) {
    std::memcpy(c->plane[1].data(), b.data() + ys, ys / 2);
  } else {
    std::memcpy(c->plane[1].data(), b.data() + ys, ys / 4);
    std::memcpy(c->plane[2].data(), b.data() + ys + ys / 4, ys / 4);
  }
  return 0;
}

// ---- Frame encode ---------------------------------------------------------------------

// The next fvm_dpi_encode of the channel codes a B frame whose L0 and L1 name one picture
// (same 1: the descriptor's L0_Y equals its L1_Y, doc/formats.rst); it applies to that one
// frame. Returns 0.
int fvm_dpi_same_ref(int ch, int same) {
  Channel* c = chan(ch);
  if (!c) return -1;
  c->same_ref = same != 0;
  return 0;
}

// Codes the channel's loaded source. type 0 I, 1 P, 2 B. Returns 0, or a negative value on an
// error (fvm_dpi_error gives the message).
int fvm_dpi_encode(int ch, int type, int idr, int sps_pps, int slice_h, int dbf_idc, int alpha,
                   int beta, int poc, int idr_pic_id, int qp_ovr, int qp, int fme_on) {
  Channel* c = chan(ch);
  if (!c) return -1;
  try {
    fvm::Frame src = fvm::source_fetch(c->plane[0].data(), c->plane[1].data(),
                                       c->nv12 ? nullptr : c->plane[2].data(), c->y_stride,
                                       c->c_stride, c->nv12, c->crop_x, c->crop_y, c->crop_w,
                                       c->crop_h);
    fvm::FrameParams p;
    p.type = type;
    p.idr = idr != 0;
    p.sps_pps = sps_pps != 0;
    p.crop_w = c->crop_w;
    p.crop_h = c->crop_h;
    p.slice_h = slice_h;
    p.dbf_idc = dbf_idc;
    p.alpha = alpha;
    p.beta = beta;
    p.poc = poc;
    p.idr_pic_id = idr_pic_id;
    p.qp_ovr = qp_ovr != 0;
    p.qp = qp;
    p.fme_on = fme_on != 0;
    p.same_ref = type == 2 && c->same_ref;
    c->same_ref = false;
    c->last = c->enc->encode(src, p);
    c->have_last = true;
    if (!c->ring.empty()) c->ring_wp = fvm::ring_place(c->ring, c->ring_wp, c->last.bytes);
  } catch (const std::exception& e) {
    st().err = e.what();
    c->have_last = false;
    return -2;
  }
  return 0;
}

const char* fvm_dpi_error() { return st().err.c_str(); }

// ---- Frame results --------------------------------------------------------------------

int fvm_dpi_stream_size(int ch) {
  Channel* c = chan(ch);
  return c && c->have_last ? int(c->last.bytes.size()) : -1;
}

int fvm_dpi_stream_byte(int ch, int i) {
  Channel* c = chan(ch);
  if (!c || !c->have_last || i < 0 || size_t(i) >= c->last.bytes.size()) return -1;
  return c->last.bytes[size_t(i)];
}

int fvm_dpi_ring_byte(int ch, int offset) {
  Channel* c = chan(ch);
  if (!c || offset < 0 || size_t(offset) >= c->ring.size()) return -1;
  return c->ring[size_t(offset)];
}

int fvm_dpi_ring_wp(int ch) {
  Channel* c = chan(ch);
  return c ? int(c->ring_wp) : -1;
}

// Deblocked reconstruction sample (plane 0 Y, 1 Cb, 2 Cr) at coded coordinates; filtered 0
// returns the unfiltered reconstruction.
int fvm_dpi_recon(int ch, int plane, int x, int y, int filtered) {
  Channel* c = chan(ch);
  if (!c || !c->have_last) return -1;
  const fvm::Frame& f = filtered ? c->last.recon : c->last.recon_unfiltered;
  const fvm::Plane& p = plane == 0 ? f.y : (plane == 1 ? f.cb : f.cr);
  if (x < 0 || y < 0 || x >= p.width || y >= p.height) return -1;
  return p.at(x, y);
}

// Colocated word c (0..3) of raster MB a (I and P frames).
int fvm_dpi_col_word(int ch, int a, int w) {
  Channel* c = chan(ch);
  if (!c || !c->have_last || a < 0 || w < 0 || w > 3 || size_t(4 * a + w) >= c->last.col.size()) {
    return -1;
  }
  return int(c->last.col[size_t(4 * a + w)]);
}

int fvm_dpi_frame_mbs(int ch) {
  Channel* c = chan(ch);
  return c && c->have_last ? int(c->last.mbs.size()) : -1;
}

// MB fields: raster MB address a; FVM_MBF_* numbers of fvm_dpi_pkg.sv; idx selects an element.
int fvm_dpi_mb(int ch, int a, int field, int idx) {
  Channel* c = chan(ch);
  if (!c || !c->have_last || a < 0 || size_t(a) >= c->last.mb_index.size()) return kNone;
  const fvm::MbDecision& d = c->last.mbs[size_t(c->last.mb_index[size_t(a)])];
  static const int corner[4] = {0, 3, 12, 15};
  int q = idx >> 1;
  int l = idx & 1;
  switch (field) {
    case 0: return d.pos;
    case 1: return d.qp;
    case 2: return mbk_code(d.kind);
    case 3: return mbk_code(d.decided);
    case 4: return pt_code(d.kind);
    case 5: return d.mb_type;
    case 6: return d.syn.cbp;
    case 7: return d.size_bits;
    case 8: return d.bound_bits;
    case 9: return d.pcm_fallback ? 1 : 0;
    case 10: return d.carrier ? 1 : 0;
    case 11: return d.syn.i16_pred_mode;
    case 12: return d.syn.intra_chroma_pred_mode;
    case 13: return d.i4_modes[idx & 15];
    case 14: return d.ref[l][corner[q & 3]];
    case 15: return d.mv[l][corner[q & 3]].x;
    case 16: return d.mv[l][corner[q & 3]].y;
    case 17: return d.syn.part_pred[idx & 1];
    case 18: return d.syn.sub_mb_type[idx & 3];
    case 19: {
      bool sub = d.kind == MbKind::P8x8 || d.kind == MbKind::B8x8;
      return d.syn.mvd[l][sub ? 4 * (q & 3) : (q & 3)].x;
    }
    case 20: {
      bool sub = d.kind == MbKind::P8x8 || d.kind == MbKind::B8x8;
      return d.syn.mvd[l][sub ? 4 * (q & 3) : (q & 3)].y;
    }
    case 21: {   // total_coeff by luma4x4BlkIdx 0..15, Cb 16..19, Cr 20..23
      if (idx < 16) return d.nzc.luma[fvm::blk_x(idx) + 4 * fvm::blk_y(idx)];
      if (idx < 20) return d.nzc.cb[idx - 16];
      return d.nzc.cr[(idx - 20) & 3];
    }
    case 22: return d.pmv[idx & 1].x;
    case 23: return d.pmv[idx & 1].y;
    case 24: return d.skip_mv.x;
    case 25: return d.skip_mv.y;
    case 26: return d.me.types[idx & 1];
    case 27: return d.j_inter[idx < 0 || idx > 4 ? 0 : idx];
    case 28: return d.j_i16;
    case 29: return d.j_i4;
    case 30: {
      int b = idx & 15;
      return (d.syn.prev_intra4x4_pred_mode_flag[b] ? 8 : 0) | d.syn.rem_intra4x4_pred_mode[b];
    }
    case 31: return d.me.coarse[idx & 1].gx;
    case 32: return d.me.coarse[idx & 1].gy;
    default: return kNone;
  }
}

// Row fields: FVM_ROW_* (LEAD, TRAIL, ALL_SKIP, QP, CARRIER, BITS, QPD_POS, PCMN, FIRST).
int fvm_dpi_row(int ch, int row, int field) {
  Channel* c = chan(ch);
  if (!c || !c->have_last || row < 0 || size_t(row) >= c->last.rows.size()) return -1;
  const fvm::RowStage& r = c->last.rows[size_t(row)];
  switch (field) {
    case 0: return r.lead;
    case 1: return r.trail;
    case 2: return r.all_skip ? 1 : 0;
    case 3: return r.qp;
    case 4: return r.has_carrier ? 1 : 0;
    case 5: return r.body_bits();
    case 6: return r.qpd_pos();
    case 7: return r.pcm_points;
    case 8: return r.first_of_slice ? 1 : 0;
    default: return -1;
  }
}

// Bit n of a row's staged body (segments concatenated).
int fvm_dpi_row_bit(int ch, int row, int n) {
  Channel* c = chan(ch);
  if (!c || !c->have_last || row < 0 || size_t(row) >= c->last.rows.size() || n < 0) return -1;
  for (const fvm::RowStage::Segment& s : c->last.rows[size_t(row)].segs) {
    if (size_t(n) < s.bits.bit_count()) return s.bits.bit(size_t(n));
    n -= int(s.bits.bit_count());
  }
  return -1;
}

// Byte of the row's staging slot image (header and body) for frame tag tag and row sequence
// number seq; -1 beyond the image.
int fvm_dpi_row_slot_byte(int ch, int row, int offset, int tag, int seq) {
  Channel* c = chan(ch);
  if (!c || !c->have_last || row < 0 || size_t(row) >= c->last.rows.size() || offset < 0) {
    return -1;
  }
  std::vector<uint8_t> img = c->last.rows[size_t(row)].slot_image(c->last.wmb, tag, seq);
  return size_t(offset) < img.size() ? img[size_t(offset)] : -1;
}

int fvm_dpi_slices(int ch) {
  Channel* c = chan(ch);
  return c && c->have_last ? int(c->last.slices.size()) : -1;
}

// Slice fields: 0 first_mb, 1 MBs, 2 QP, 3 byte offset in the frame's stream, 4 length,
// 5 SPS and PPS precede it.
int fvm_dpi_slice(int ch, int k, int field) {
  Channel* c = chan(ch);
  if (!c || !c->have_last || k < 0 || size_t(k) >= c->last.slices.size()) return -1;
  const fvm::SliceRecord& s = c->last.slices[size_t(k)];
  switch (field) {
    case 0: return s.first_mb;
    case 1: return s.num_mbs;
    case 2: return s.qp;
    case 3: return int(s.offset);
    case 4: return int(s.length);
    case 5: return s.sps_pps ? 1 : 0;
    default: return -1;
  }
}

// Belt top (luma rows) of MB row r and list l, and the group offsets d16.
int fvm_dpi_belt_top(int ch, int list, int row) {
  Channel* c = chan(ch);
  if (!c || !c->have_last || row < 0 || size_t(row) >= c->last.row_bt[list & 1].size()) {
    return kNone;
  }
  return c->last.row_bt[list & 1][size_t(row)];
}

int fvm_dpi_d16(int ch, int list, int group) {
  Channel* c = chan(ch);
  if (!c || !c->have_last || group < 0 || size_t(group) >= c->last.d16[list & 1].size()) {
    return kNone;
  }
  return c->last.d16[list & 1][size_t(group)];
}

// Coding-order position of MB (x, r) in a group (doc/architecture.rst formula).
int fvm_dpi_group_pos(int x, int r, int rows, int width, int skew) {
  return fvm::group_position(x, r, rows, width, skew);
}

// ---- Function-level entries -----------------------------------------------------------

int fvm_dpi_lambda(int qp) { return (qp >= 0 && qp <= 51) ? fvm::kLambda[qp] : -1; }

int fvm_dpi_mv_cost(int qp, int mvx, int mvy, int pmvx, int pmvy) {
  return fvm::mv_cost(qp, fvm::Mv(mvx, mvy), fvm::Mv(pmvx, pmvy));
}

// 16 pixels of 8 bits (pixel i at bits 8i+7..8i) -> 6-bit average.
int fvm_dpi_sub6(const uint32_t* px) {
  uint8_t b[16];
  for (int i = 0; i < 16; ++i) b[i] = uint8_t(get_bits(px, 8 * i, 8));
  return fvm::sub6(b, 4);
}

// SATD of a 4x4 block: src and pred as 16 pixels of 8 bits, raster.
int fvm_dpi_satd4(const uint32_t* src, const uint32_t* pred) {
  int d[16];
  for (int i = 0; i < 16; ++i) d[i] = int(get_bits(src, 8 * i, 8)) - int(get_bits(pred, 8 * i, 8));
  return fvm::satd4(d);
}

// Transform, quantization and reconstruction of one 4x4 block: levels out as 16 x 16-bit
// two's complement (raster), reconstructed pixels as 16 x 8 bits.
void fvm_dpi_tq4x4(const uint32_t* src, const uint32_t* pred, int qp, int intra, uint32_t* levels,
                   uint32_t* recon) {
  int res[16];
  uint8_t p[16];
  for (int i = 0; i < 16; ++i) {
    p[i] = uint8_t(get_bits(pred, 8 * i, 8));
    res[i] = int(get_bits(src, 8 * i, 8)) - int(p[i]);
  }
  int lev[16];
  int rr[16];
  fvm::tq4x4(res, qp, intra != 0, lev, rr);
  uint8_t out[16];
  fvm::recon4x4(p, 4, rr, out, 4);
  for (int i = 0; i < 16; ++i) {
    put_bits(levels, 16 * i, 16, uint32_t(lev[i]) & 0xffffu);
    put_bits(recon, 8 * i, 8, out[i]);
  }
}

// residual_block_cavlc of max_num coefficients (16 x 16-bit, scan order) with nC (-1 chroma
// DC). The bits go to out (1024 bits: stream bit k at vector bit 1023 - k); returns the
// number of bits, total_coeff in *tc.
int fvm_dpi_cavlc_block(const uint32_t* coeffs, int max_num, int nc, uint32_t* out, int* tc) {
  int c[16] = {};
  for (int i = 0; i < max_num && i < 16; ++i) c[i] = sext(get_bits(coeffs, 16 * i, 16), 16);
  fvm::BitWriter bw;
  bool ok = true;
  *tc = fvm::write_residual_block(bw, c, max_num, nc, &ok);
  for (int w = 0; w < 32; ++w) out[w] = 0;
  int n = int(bw.bit_count());
  for (int k = 0; k < n && k < 1024; ++k) put_bits(out, 1023 - k, 1, uint32_t(bw.bit(size_t(k))));
  return ok ? n : -n;
}

// LPT-DCT of one 8x8 residual (64 x 16-bit signed, raster): 16 coefficients of 16 bits.
void fvm_dpi_lpt_dct8(const uint32_t* res, uint32_t* coef) {
  int r[64];
  for (int i = 0; i < 64; ++i) r[i] = sext(get_bits(res, 16 * i, 16), 16);
  int f[16];
  fvm::lpt_dct8(r, f);
  for (int i = 0; i < 16; ++i) put_bits(coef, 16 * i, 16, uint32_t(f[i]) & 0xffffu);
}

// Motion search of one MB. Load the reference picture(s) (coded size) and the current MB,
// then run; the results are read with fvm_dpi_me_get.
int fvm_dpi_me_ref_size(int list, int width, int height) {
  if (list < 0 || list > 1 || width <= 0 || height <= 0) return -1;
  st().me_ref[list] = fvm::Plane(width, height);
  return 0;
}

int fvm_dpi_me_ref_pixel(int list, int x, int y, int v) {
  fvm::Plane& p = st().me_ref[list & 1];
  if (x < 0 || y < 0 || x >= p.width || y >= p.height) return -1;
  p.at(x, y) = uint8_t(v);
  return 0;
}

int fvm_dpi_me_cur_pixel(int x, int y, int v) {
  if (x < 0 || y < 0 || x > 15 || y > 15) return -1;
  st().me_cur[16 * y + x] = uint8_t(v);
  return 0;
}

int fvm_dpi_me_run(int bframe, int mbx, int mby, int qp, int level_idc, int pmv0x, int pmv0y,
                   int pmv1x, int pmv1y, int bt0, int bt1, int fme_on) {
  State& s = st();
  fvm::SubPlane sub0(s.me_ref[0]);
  fvm::SubPlane sub1(bframe ? s.me_ref[1] : s.me_ref[0]);
  fvm::MeInput in;
  in.cfg = &s.cfg;
  in.bframe = bframe != 0;
  in.mbx = mbx;
  in.mby = mby;
  in.width = s.me_ref[0].width;
  in.height = s.me_ref[0].height;
  in.qp = qp;
  in.level_idc = level_idc;
  in.cur = s.me_cur;
  in.ref[0] = &s.me_ref[0];
  in.ref[1] = bframe ? &s.me_ref[1] : nullptr;
  in.ref6[0] = &sub0;
  in.ref6[1] = bframe ? &sub1 : nullptr;
  in.pmv[0] = fvm::Mv(pmv0x, pmv0y);
  in.pmv[1] = fvm::Mv(pmv1x, pmv1y);
  in.bt[0] = bt0;
  in.bt[1] = bt1;
  in.fme_on = fme_on != 0;
  try {
    s.me_res = fvm::motion_search(in);
  } catch (const std::exception& e) {
    s.err = e.what();
    s.me_have = false;
    return -1;
  }
  s.me_have = true;
  return 0;
}

// Motion-search results: FVM_ME_* field numbers of fvm_dpi_pkg.sv; list l, pidx p, k index.
int fvm_dpi_me_get(int field, int l, int p, int k) {
  State& s = st();
  if (!s.me_have) return kNone;
  const fvm::MeResult& r = s.me_res;
  l &= 1;
  if (p < 0 || p > 8) p = 0;
  static const int nc_ex[8] = {-1, 0, 1, -1, 1, -1, 0, 1};
  static const int nc_ey[8] = {-1, -1, -1, 0, 0, 1, 1, 1};
  switch (field) {
    case 0: return r.coarse[l].gx;
    case 1: return r.coarse[l].gy;
    case 2: return r.coarse[l].best[k & 1].x;
    case 3: return r.coarse[l].best[k & 1].y;
    case 4: return r.coarse[l].cost[k & 1];
    case 5: return r.refine[l][p].mi.x * 4;
    case 6: return r.refine[l][p].mi.y * 4;
    case 7: return r.refine[l][p].ci;
    case 8: return r.refine[l][p].n;
    case 9: {
      int e = k & 7;
      return r.refine[l][p].nc[nc_ey[e] + 1][nc_ex[e] + 1];
    }
    case 10: return r.types[k & 1];
    case 11: return r.frac[l][p].mv.x;
    case 12: return r.frac[l][p].mv.y;
    case 13: return r.frac[l][p].cost;
    case 14: return r.part[p].valid ? 1 : 0;
    case 15: return r.part[p].pd;
    case 16: return r.part[p].mv[l].x;
    case 17: return r.part[p].mv[l].y;
    case 18: return r.part[p].cost;
    case 19: return r.bi_cost[p];
    case 20: return r.ncand[l];
    case 21: return r.cand[k & 3].x * 4;
    case 22: return r.cand[k & 3].y * 4;
    default: return kNone;
  }
}

}  // extern "C"
