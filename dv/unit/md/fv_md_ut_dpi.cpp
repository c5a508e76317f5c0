// fv_md_ut_dpi: DPI-C glue of the mode-decision unit testbench. Encodes the test's frames with
// the reference model (fvm::ChannelEncoder: I frames as IDR, P from the last reference, B from
// the previous and the last reference, fixed QP per frame) from a procedural moving source,
// and gives, per MB of the coding order, what md's neighbours would deliver and what md must
// produce:
//  - the MB header fields (doc/interfaces.rst, MB command: AVL, DEPV, DEP, flags, BTOP from
//    the model's belt tops) and fme's handoff (FV_FMH and the nine FV_FMR entries from the
//    model's motion-search results, fractional or integer as FME_ON selects);
//  - the context response (doc/interfaces.rst, Neighbor context interface) from the
//    coding-final data of the MBs coded before it: fvm::predict_pskip, fvm::direct_spatial
//    with the L1 reference's colocated words, the Intra4x4 modes and the unfiltered
//    reconstruction of A, B, C and D;
//  - MVP responses (fvm::predict_mv with the query's own earlier partitions);
//  - the expected FV_MDR and FV_NWM fields of the model's decision (MbDecision::decided, the
//    syntax fields, the final motion) and the intra prediction of an intra winner
//    (fvm::predict_intra16 / predict_chroma / predict_intra4x4 on the reconstruction).
// Belt and chroma reads are served from the padded (clamped) reference pictures. The model's
// record of an MB that fell back to I_PCM no longer holds md's decision, so a frame with such
// an MB is reported (mdut_frame_get field 7) and the testbench refuses it. mdut_mb checks its
// own P_Skip and direct motion against the model's decision. Only int scalars cross the
// boundary; a bad argument returns kBad.
#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <exception>
#include <memory>
#include <vector>

#include "fvm_cavlc.h"
#include "fvm_enc.h"
#include "fvm_intra.h"
#include "fvm_md.h"
#include "fvm_mvpred.h"
#include "fvm_sched.h"
#include "fvm_types.h"

namespace {

using fvm::MbKind;
using fvm::Mv;

constexpr int kBad = -(1 << 30);

struct TestFrame {
  int type = 0;
  int wmb = 0;
  int hmb = 0;
  int slh = 2;
  int qp = 26;
  fvm::Frame src;
  fvm::EncodedFrame ef;
  int ref_id[2] = {-1, -1};        // frames whose deblocked reconstruction is L0, L1
  std::vector<fvm::MbOrder> order;
  // Incremental coding-final state: MBs of coding index < built are in it.
  int built = 0;
  fvm::MotionField cf;
  std::vector<int> i4mode;         // per 4x4 block (picture raster), -1 when not Intra4x4
  std::vector<int> coded;          // per MB (raster): 1 once in the state
};

struct State {
  fvm::EncConfig cfg = fvm::EncConfig::multicam();
  fvm::ChannelParams ch;
  std::unique_ptr<fvm::ChannelEncoder> enc;
  std::vector<TestFrame> frames;
  int last_ref = -1;
  int prev_ref = -1;
  int ncoded = 0;                  // frames encoded since the sequence start (time index)
  double vx = 1.25, vy = -0.5;     // pan of the moving region, pixels per frame
  uint32_t seed = 1;
  int cur[200];                    // fields of the selected MB
  int pred[384];
  int mvp[16];
  int q_ref[8];
  Mv q_mv[8];
};

State& st() {
  static State s;
  return s;
}

TestFrame* frame(int id) {
  State& s = st();
  if (id < 0 || id >= int(s.frames.size())) return nullptr;
  return &s.frames[size_t(id)];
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

uint32_t hash3(uint32_t a, uint32_t b, uint32_t c) {
  uint32_t h = a * 0x9E3779B1u ^ (b + 0x7F4A7C15u) * 0x85EBCA77u ^ (c + 0x165667B1u) * 0xC2B2AE3Du;
  h ^= h >> 15;
  h *= 0x2C1B3C6Du;
  h ^= h >> 12;
  return h;
}

// Procedural source at time t: a static left part (smooth gradient with light noise, where
// P_Skip and B_Skip can pass; every third MB row of it flat), static vertical stripes in every
// fourth MB column and horizontal stripes in every third MB row of the rest (Intra16x16
// vertical and horizontal candidates), a panning textured part, and a few MBs of fresh noise
// per frame (intra candidates). Plane p: 0 luma, 1 Cb, 2 Cr; (x, y) in that plane's samples.
int source_sample(int p, int x, int y, int t, int w) {
  State& s = st();
  const int sub = p == 0 ? 1 : 2;
  const double fx = double(x * sub);
  const double fy = double(y * sub);
  const uint32_t n = hash3(uint32_t(x + 4096 * p), uint32_t(y), s.seed);
  double v;
  const int mbc = x * sub / 16;
  const int mbr = y * sub / 16;
  if (x * sub >= w / 3 && mbc % 4 == 1) {
    // Static vertical stripes over a whole MB column (Intra16x16 vertical, skip)
    v = 128.0 + 60.0 * std::sin(0.9 * fx + p) + double(n % 3) - 1.0;
  } else if (x * sub >= w / 3 && mbr % 3 == 1) {
    // Static horizontal stripes over a whole MB row (Intra16x16 horizontal, skip)
    v = 128.0 + 60.0 * std::sin(0.8 * fy + p) + double(n % 3) - 1.0;
  } else if (x * sub < w / 3 && mbr % 3 == 2) {
    // Static flat MB rows with light noise (Intra16x16 DC)
    v = (p == 0 ? 70.0 : 140.0) + double(n % 3) - 1.0;
  } else if (x * sub < w / 3) {
    v = (p == 0 ? 40.0 : 100.0) + 1.2 * fx + 0.9 * fy + double(n % 3) - 1.0;
  } else {
    const double u = fx - s.vx * t;
    const double q = fy - s.vy * t;
    if (p == 0) {
      v = 128.0 + 55.0 * std::sin(0.23 * u + 0.6 * std::sin(0.11 * q)) +
          35.0 * std::cos(0.19 * q + 0.05 * u);
    } else {
      v = 128.0 + 30.0 * std::sin(0.13 * u + (p == 1 ? 0.0 : 1.7)) + 20.0 * std::cos(0.09 * q);
    }
    v += double(n % 5) - 2.0;
    // Fresh noise in one MB in seven (changes every frame)
    const uint32_t m = hash3(uint32_t(x * sub / 16), uint32_t(y * sub / 16), s.seed + 977u * t);
    if (m % 7 == 0) v = double(hash3(uint32_t(x), uint32_t(y), s.seed + 31u * t) & 255u);
  }
  return fvm::clip1(int(std::lround(v)));
}

// Coding-final motion of a decided MB as the model left it (per 4x4 block).
void state_add_mb(TestFrame& f, const fvm::MbDecision& d, int slice) {
  for (int l = 0; l < 2; ++l) {
    for (int b = 0; b < 16; ++b) {
      int r = d.ref[l][b];
      f.cf.fill(l, 4 * d.mbx + (b & 3), 4 * d.mby + (b >> 2), 1, 1, r, r >= 0 ? d.mv[l][b] : Mv());
    }
  }
  f.cf.slice(d.mbx, d.mby) = slice;
  for (int b = 0; b < 16; ++b) {
    int x4 = b & 3;
    int y4 = b >> 2;
    int mode = d.kind == MbKind::I4x4 ? d.i4_modes[fvm::blk_index(x4, y4)] : -1;
    f.i4mode[size_t(4 * d.mby + y4) * size_t(4 * f.wmb) + size_t(4 * d.mbx + x4)] = mode;
  }
  f.coded[size_t(d.mby) * f.wmb + d.mbx] = 1;
}

int slice_of(const TestFrame& f, int mby) {
  return fvm::slice_of_row(mby, f.slh, st().cfg.group_rows);
}

// Builds the coding-final state of the MBs before coding index i.
void ensure(TestFrame& f, int i) {
  if (i < f.built) {
    f.cf = fvm::MotionField(f.wmb, f.hmb);
    f.i4mode.assign(size_t(16) * f.wmb * f.hmb, -1);
    f.coded.assign(size_t(f.wmb) * f.hmb, 0);
    f.built = 0;
  }
  while (f.built < i) {
    const fvm::MbDecision& d = f.ef.mbs[size_t(f.built)];
    state_add_mb(f, d, slice_of(f, d.mby));
    ++f.built;
  }
}

// Scoped slice of the current MB in the field (the model's neighbor rule needs it).
class SliceScope {
 public:
  SliceScope(fvm::MotionField& mf, int x, int y, int s)
      : mf_(mf), x_(x), y_(y), old_(mf.slice(x, y)) {
    mf_.slice(x_, y_) = s;
  }
  ~SliceScope() { mf_.slice(x_, y_) = old_; }

 private:
  fvm::MotionField& mf_;
  int x_;
  int y_;
  int old_;
};

// Field numbers of mdut_get (fv_md_ut_defs_pkg.sv mirrors them).
enum Field {
  F_MBX = 0, F_MBY, F_POS, F_GROW, F_QP, F_AVL, F_DEPV, F_DEP, F_FLG, F_BTOP /* 2 */,
  F_LUSE = 11, F_TYP /* 2 */, F_PMVX = 14 /* 2 */, F_PMVY = 16 /* 2 */,
  F_FVLD = 18 /* 9 */, F_FPD = 27 /* 9 */, F_FMVX = 36 /* 18 */, F_FMVY = 54 /* 18 */,
  F_FCOST = 72 /* 9 */,
  F_SKMVX = 81, F_SKMVY, F_DREF /* 2 */, F_DMVX = 85 /* 8 */, F_DMVY = 93 /* 8 */,
  F_MBK = 101, F_PT, F_PD /* 4 */, F_SPT = 107 /* 4 */, F_REF = 111 /* 8 */,
  F_MVX = 119 /* 8 */, F_MVY = 127 /* 8 */, F_MVDX = 135 /* 8 */, F_MVDY = 143 /* 8 */,
  F_I16M = 151, F_CIM, F_INTRA, F_PCM, F_SKIPC, F_SKIPP, F_JI16, F_JI4, F_JINT /* 5 */,
  F_I4C = 164 /* 16 */, F_I4M = 180 /* 16 */, F_END = 196
};

void set(int f, int v) { st().cur[f] = v; }

}  // namespace

extern "C" {

// New sequence: configuration (0 multi-camera, 1 sensor-node), chroma QP offset, level_idc,
// source seed and pan (quarter pixels per frame). Drops earlier frames.
int mdut_seq(int sensor, int cqpo, int level_idc, int seed, int vx4, int vy4) {
  State& s = st();
  s.cfg = sensor ? fvm::EncConfig::sensor_node() : fvm::EncConfig::multicam();
  s.ch = fvm::ChannelParams();
  s.ch.cqpo = cqpo;
  s.ch.level_idc = level_idc;
  s.ch.rc.mode = fvm::RC_FIXED;
  s.enc.reset(new fvm::ChannelEncoder(s.cfg, s.ch));
  s.frames.clear();
  s.last_ref = -1;
  s.prev_ref = -1;
  s.ncoded = 0;
  s.seed = uint32_t(seed);
  s.vx = vx4 / 4.0;
  s.vy = vy4 / 4.0;
  return 0;
}

// Encodes the next frame of the sequence (type 0 I, 1 P, 2 B) of wmb x hmb MBs at QP qp with
// slice height code slh and FME_ON; returns its id, or a negative value (mdut_err prints why).
int mdut_frame(int type, int wmb, int hmb, int qp, int slh, int fme_on) {
  State& s = st();
  if (!s.enc || wmb < 1 || hmb < 1) return -1;
  if (type == 1 && s.last_ref < 0) return -2;
  if (type == 2 && s.prev_ref < 0) return -2;
  TestFrame f;
  f.type = type;
  f.wmb = wmb;
  f.hmb = hmb;
  f.slh = slh;
  f.qp = qp;
  f.src = fvm::Frame(16 * wmb, 16 * hmb);
  // B frames lie between their references in display time.
  int t = type == 2 ? 2 * s.ncoded - 1 : 2 * s.ncoded;
  fvm::Plane* pl[3] = {&f.src.y, &f.src.cb, &f.src.cr};
  for (int p = 0; p < 3; ++p) {
    for (int y = 0; y < pl[p]->height; ++y) {
      for (int x = 0; x < pl[p]->width; ++x) {
        pl[p]->at(x, y) = uint8_t(source_sample(p, x, y, t, 16 * wmb));
      }
    }
  }
  if (type == 1) f.ref_id[0] = s.last_ref;
  if (type == 2) {
    f.ref_id[0] = s.prev_ref;
    f.ref_id[1] = s.last_ref;
  }
  fvm::FrameParams p;
  p.type = type;
  p.idr = type == 0;
  p.sps_pps = type == 0;
  p.slice_h = slh;
  p.qp_ovr = true;
  p.qp = qp;
  p.fme_on = fme_on != 0;
  p.poc = 2 * s.ncoded;
  try {
    f.ef = s.enc->encode(f.src, p);
  } catch (const std::exception& e) {
    std::fprintf(stderr, "mdut_frame: %s\n", e.what());
    return -3;
  }
  f.order = fvm::coding_order(s.cfg, wmb, hmb);
  if (f.order.size() != f.ef.mbs.size()) return -4;
  for (size_t i = 0; i < f.order.size(); ++i) {
    if (f.order[i].mbx != f.ef.mbs[i].mbx || f.order[i].mby != f.ef.mbs[i].mby) return -4;
  }
  f.cf = fvm::MotionField(wmb, hmb);
  f.i4mode.assign(size_t(16) * wmb * hmb, -1);
  f.coded.assign(size_t(wmb) * hmb, 0);
  s.frames.push_back(std::move(f));
  int id = int(s.frames.size()) - 1;
  if (type != 2) {
    s.prev_ref = s.last_ref;
    s.last_ref = id;
  }
  ++s.ncoded;
  return id;
}

// Frame fields: 0 MBs, 1 wmb, 2 hmb, 3 type, 4 cqpo, 5 level_idc, 6 QP, 7 MBs coded as I_PCM.
int mdut_frame_get(int id, int field) {
  TestFrame* f = frame(id);
  if (!f) return kBad;
  switch (field) {
    case 0: return int(f->ef.mbs.size());
    case 1: return f->wmb;
    case 2: return f->hmb;
    case 3: return f->type;
    case 4: return st().ch.cqpo;
    case 5: return st().ch.level_idc;
    case 6: return f->qp;
    case 7: {
      int n = 0;
      for (const fvm::MbDecision& d : f->ef.mbs) n += d.pcm_fallback ? 1 : 0;
      return n;
    }
    default: return kBad;
  }
}

// Coding index of MB (mbx, mby); kBad outside the frame.
int mdut_index(int id, int mbx, int mby) {
  TestFrame* f = frame(id);
  if (!f || mbx < 0 || mby < 0 || mbx >= f->wmb || mby >= f->hmb) return kBad;
  return f->ef.mb_index[size_t(mby) * f->wmb + mbx];
}

// Source sample of plane p (0 Y, 1 Cb, 2 Cr).
int mdut_src(int id, int p, int x, int y) {
  TestFrame* f = frame(id);
  if (!f || p < 0 || p > 2) return kBad;
  const fvm::Plane& pl = p == 0 ? f->src.y : (p == 1 ? f->src.cb : f->src.cr);
  if (x < 0 || y < 0 || x >= pl.width || y >= pl.height) return kBad;
  return pl.at(x, y);
}

// Padded luma reference sample of list l (coordinates clamped into the picture).
int mdut_luma(int id, int l, int x, int y) {
  TestFrame* f = frame(id);
  if (!f || l < 0 || l > 1) return kBad;
  TestFrame* r = frame(f->ref_id[l]);
  if (!r) return kBad;
  return r->ef.recon.y.clamped(x, y);
}

// Padded chroma reference sample of list l, component c (0 Cb, 1 Cr).
int mdut_chroma(int id, int l, int c, int x, int y) {
  TestFrame* f = frame(id);
  if (!f || l < 0 || l > 1) return kBad;
  TestFrame* r = frame(f->ref_id[l]);
  if (!r) return kBad;
  return (c == 0 ? r->ef.recon.cb : r->ef.recon.cr).clamped(x, y);
}

// Selects MB i of the coding order and computes every field of mdut_get, mdut_ctx and
// mdut_pred; returns 0, or -1 for a bad argument, -2 when the glue's own context disagrees
// with the model's decision (a glue defect).
int mdut_mb(int id, int i) {
  State& s = st();
  TestFrame* fp = frame(id);
  if (!fp || i < 0 || i >= int(fp->ef.mbs.size())) return -1;
  TestFrame& f = *fp;
  ensure(f, i);
  const fvm::MbDecision& d = f.ef.mbs[size_t(i)];
  const fvm::MbOrder& o = f.order[size_t(i)];
  for (int& v : s.cur) v = 0;
  for (int& v : s.pred) v = 0;
  const int x = d.mbx;
  const int y = d.mby;
  const int slice = slice_of(f, y);
  const bool sl0 = fvm::row_starts_slice(y, f.slh, s.cfg.group_rows);
  // MB header
  bool av_a = x > 0;
  bool av_b = !sl0;
  bool av_c = av_b && x < f.wmb - 1;
  bool av_d = av_b && x > 0;
  set(F_MBX, x);
  set(F_MBY, y);
  set(F_POS, d.pos);
  set(F_GROW, o.grow);
  set(F_QP, d.qp);
  set(F_AVL, (av_a ? 1 : 0) | (av_b ? 2 : 0) | (av_c ? 4 : 0) | (av_d ? 8 : 0));
  int dep = -1;
  auto pos_of = [&](int xx, int yy) {
    return f.ef.mbs[size_t(f.ef.mb_index[size_t(yy) * f.wmb + xx])].pos;
  };
  if (av_a) dep = pos_of(x - 1, y);
  if (av_c) {
    dep = std::max(dep, pos_of(x + 1, y - 1));
  } else if (av_b) {
    dep = std::max(dep, pos_of(x, y - 1));
  }
  set(F_DEPV, dep >= 0 ? 1 : 0);
  set(F_DEP, dep >= 0 ? dep : 0);
  int n = int(f.ef.mbs.size());
  int flg = 0;
  if (d.pos == 0) flg |= 1 << 0;
  if (i == n - 1) flg |= (1 << 1) | (1 << 3);
  if (i == 0) flg |= 1 << 2;
  bool gfirst = i == 0 || f.order[size_t(i - 1)].group != o.group;
  bool glast = i == n - 1 || f.order[size_t(i + 1)].group != o.group;
  if (gfirst) flg |= 1 << 4;
  if (glast) flg |= 1 << 5;
  if (x == 0) flg |= 1 << 6;
  if (x == f.wmb - 1) flg |= 1 << 7;
  if (x == 0 && sl0) flg |= 1 << 8;
  bool slast = true;
  for (int j = i + 1; j < n; ++j) {
    if (slice_of(f, f.ef.mbs[size_t(j)].mby) == slice) slast = false;
  }
  if (slast) flg |= 1 << 9;
  if (sl0) flg |= 1 << 10;
  if (x == 0 && !sl0) flg |= 1 << 11;
  set(F_FLG, flg);
  for (int l = 0; l < 2; ++l) {
    bool used = (l == 0 && f.type != 0) || (l == 1 && f.type == 2);
    set(F_BTOP + l, used ? f.ef.row_bt[l][size_t(y)] / 16 : 0);
  }
  // fme's handoff
  set(F_LUSE, f.type == 0 ? 0 : (f.type == 1 ? 1 : 3));
  set(F_TYP, f.type == 0 ? 0 : d.me.types[0]);
  set(F_TYP + 1, f.type == 0 ? 1 : d.me.types[1]);
  for (int l = 0; l < 2; ++l) {
    set(F_PMVX + l, f.type == 0 ? 0 : d.pmv[l].x);
    set(F_PMVY + l, f.type == 0 ? 0 : d.pmv[l].y);
  }
  for (int p = 0; p < 9; ++p) {
    const fvm::MePart& mp = d.me.part[p];
    bool vld = f.type != 0 && mp.valid;
    set(F_FVLD + p, vld ? 1 : 0);
    if (!vld) continue;
    int pd = f.type == 1 ? 0 : mp.pd;
    set(F_FPD + p, pd);
    for (int l = 0; l < 2; ++l) {
      bool u = (l == 0 && pd != 1) || (l == 1 && pd != 0 && f.type == 2);
      set(F_FMVX + 2 * p + l, u ? mp.mv[l].x : 0);
      set(F_FMVY + 2 * p + l, u ? mp.mv[l].y : 0);
    }
    set(F_FCOST + p, mp.cost > fvm::kCostMax ? fvm::kCostMax : mp.cost);
  }
  // Context response
  SliceScope sc(f.cf, x, y, slice);
  if (f.type == 1) {
    Mv sk = fvm::predict_pskip(f.cf, x, y);
    set(F_SKMVX, sk.x);
    set(F_SKMVY, sk.y);
    if (sk != d.skip_mv) return -2;
  }
  set(F_DREF, -1);
  set(F_DREF + 1, -1);
  if (f.type == 2) {
    TestFrame* r1 = frame(f.ref_id[1]);
    if (!r1) return -1;
    uint32_t w[4];
    size_t m = size_t(y) * f.wmb + x;
    for (int q = 0; q < 4; ++q) w[q] = r1->ef.col[4 * m + size_t(q)];
    fvm::ColocatedMb col = fvm::colocated_from_words(w);
    fvm::DirectMotion dm = fvm::direct_spatial(f.cf, x, y, col);
    for (int l = 0; l < 2; ++l) {
      set(F_DREF + l, dm.ref_idx[l]);
      for (int q = 0; q < 4; ++q) {
        Mv v = dm.ref_idx[l] >= 0 ? dm.mv[l][q] : Mv();
        set(F_DMVX + 2 * q + l, v.x);
        set(F_DMVY + 2 * q + l, v.y);
      }
    }
    // A direct or skip decision must carry exactly this motion
    if (d.decided == MbKind::BSkip || d.decided == MbKind::BDirect16x16) {
      static const int corner[4] = {0, 2, 8, 10};
      for (int l = 0; l < 2; ++l) {
        for (int q = 0; q < 4; ++q) {
          int b = corner[q];
          if (d.ref[l][b] != dm.ref_idx[l]) return -2;
          if (dm.ref_idx[l] >= 0 && d.mv[l][b] != dm.mv[l][q]) return -2;
        }
      }
    }
  }
  // Expected decision
  const MbKind k = d.decided;
  const bool intra = k == MbKind::I4x4 || k == MbKind::I16x16;
  const bool skip = k == MbKind::PSkip || k == MbKind::BSkip;
  const bool direct = k == MbKind::BDirect16x16;
  set(F_MBK, mbk_code(k));
  set(F_PT, pt_code(k));
  set(F_PCM, d.pcm_fallback ? 1 : 0);
  set(F_SKIPC, d.skip_candidate ? 1 : 0);
  set(F_SKIPP, d.skip_pass ? 1 : 0);
  set(F_JI16, d.j_i16);
  set(F_JI4, d.j_i4);
  for (int j = 0; j < 5; ++j) set(F_JINT + j, d.j_inter[j]);
  static const int corner[4] = {0, 2, 8, 10};
  for (int q = 0; q < 4; ++q) {
    for (int l = 0; l < 2; ++l) {
      int b = corner[q];
      int r = intra ? -1 : d.ref[l][b];
      set(F_REF + 2 * q + l, r);
      set(F_MVX + 2 * q + l, r >= 0 ? d.mv[l][b].x : 0);
      set(F_MVY + 2 * q + l, r >= 0 ? d.mv[l][b].y : 0);
    }
  }
  if (!intra && !skip && !direct) {
    int pt = pt_code(k);
    int np = pt == 0 ? 1 : (pt == 3 ? 4 : 2);
    bool b8 = k == MbKind::B8x8 || k == MbKind::P8x8;
    for (int p = 0; p < np; ++p) {
      int pd = 0;
      if (k == MbKind::B8x8) {
        int sm = d.syn.sub_mb_type[p];
        pd = sm == 0 ? 3 : sm - 1;
      } else if (f.type == 2 && p < 2) {
        pd = d.syn.part_pred[p];
      }
      set(F_PD + p, pd);
      for (int l = 0; l < 2; ++l) {
        const Mv& v = d.syn.mvd[l][b8 ? 4 * p : p];
        set(F_MVDX + 2 * p + l, v.x);
        set(F_MVDY + 2 * p + l, v.y);
      }
    }
  }
  if (k == MbKind::PSkip) {
    Mv mvp = fvm::predict_mv(f.cf, x, y, 0, 0, 4, 4, 0, 0, 0);
    set(F_MVDX, d.skip_mv.x - mvp.x);
    set(F_MVDY, d.skip_mv.y - mvp.y);
  }
  if (k == MbKind::I16x16) set(F_I16M, d.i16_mode);
  if (intra) set(F_CIM, d.chroma_mode);
  set(F_INTRA, intra ? 1 : 0);
  for (int b = 0; b < 16; ++b) {
    set(F_I4M + b, k == MbKind::I4x4 ? d.i4_modes[b] : 2);
    if (k == MbKind::I4x4) {
      set(F_I4C + b,
          (d.syn.prev_intra4x4_pred_mode_flag[b] ? 8 : 0) | d.syn.rem_intra4x4_pred_mode[b]);
    }
  }
  // Intra prediction of an intra winner, from the reconstruction (the neighbors' unfiltered
  // reconstruction; for Intra4x4 also the MB's own, which is the loop's when the MB kept its
  // kind)
  if (intra) {
    const fvm::Frame& rec = f.ef.recon_unfiltered;
    if (k == MbKind::I16x16) {
      fvm::Intra16Nbr n16 = fvm::gather_intra16(rec.y, 16 * x, 16 * y, av_a, av_b, av_d);
      uint8_t pr[256];
      fvm::predict_intra16(d.i16_mode, n16, pr);
      for (int j = 0; j < 256; ++j) s.pred[j] = pr[j];
    } else {
      for (int blk = 0; blk < 16; ++blk) {
        int bx = fvm::blk_x(blk);
        int by = fvm::blk_y(blk);
        bool l, t, tl, tr;
        fvm::intra4x4_block_avail(blk, av_a, av_b, av_c, av_d, &l, &t, &tl, &tr);
        fvm::Intra4x4Nbr nb =
            fvm::gather_intra4x4(rec.y, 16 * x + 4 * bx, 16 * y + 4 * by, l, t, tl, tr);
        uint8_t pr[16];
        fvm::predict_intra4x4(d.i4_modes[blk], nb, pr);
        for (int j = 0; j < 4; ++j) {
          for (int ii = 0; ii < 4; ++ii) s.pred[16 * (4 * by + j) + 4 * bx + ii] = pr[4 * j + ii];
        }
      }
    }
    fvm::ChromaNbr ncb = fvm::gather_chroma(rec.cb, 8 * x, 8 * y, av_a, av_b, av_d);
    fvm::ChromaNbr ncr = fvm::gather_chroma(rec.cr, 8 * x, 8 * y, av_a, av_b, av_d);
    uint8_t pb[64];
    uint8_t pc[64];
    fvm::predict_chroma(d.chroma_mode, ncb, pb);
    fvm::predict_chroma(d.chroma_mode, ncr, pc);
    for (int j = 0; j < 64; ++j) {
      s.pred[256 + j] = pb[j];
      s.pred[320 + j] = pc[j];
    }
  }
  return 0;
}

// Field f (+ element) of the selected MB.
int mdut_get(int field) {
  if (field < 0 || field >= F_END) return kBad;
  return st().cur[field];
}

// Context response of the selected MB: field 0 I4A, 1 I4B (element e), 2 TOP, 3 TRT, 4 TLY,
// 5 LFT, 6 TCB, 7 TCR, 8 LCB, 9 LCR, 10 TLCB, 11 TLCR; zero where the neighbor is unavailable.
int mdut_ctx(int id, int i, int field, int e) {
  TestFrame* fp = frame(id);
  if (!fp || i < 0 || i >= int(fp->ef.mbs.size())) return kBad;
  TestFrame& f = *fp;
  const fvm::MbDecision& d = f.ef.mbs[size_t(i)];
  const int x = d.mbx;
  const int y = d.mby;
  const bool sl0 = fvm::row_starts_slice(y, f.slh, st().cfg.group_rows);
  const bool av_a = x > 0;
  const bool av_b = !sl0;
  const bool av_c = av_b && x < f.wmb - 1;
  const bool av_d = av_b && x > 0;
  const fvm::Frame& rec = f.ef.recon_unfiltered;
  auto i4 = [&](int bx, int by) {
    // Coding-final kind of a neighbor: the model's final kind of that MB.
    const fvm::MbDecision& nd = f.ef.mbs[size_t(f.ef.mb_index[size_t(by / 4) * f.wmb + bx / 4])];
    if (nd.kind != MbKind::I4x4) return 2;
    return nd.i4_modes[fvm::blk_index(bx & 3, by & 3)];
  };
  switch (field) {
    case 0: return av_a ? i4(4 * x - 1, 4 * y + (e & 3)) : 0;
    case 1: return av_b ? i4(4 * x + (e & 3), 4 * y - 1) : 0;
    case 2: return av_b ? rec.y.at(16 * x + (e & 15), 16 * y - 1) : 0;
    case 3: return av_c ? rec.y.at(16 * x + 16 + (e & 3), 16 * y - 1) : 0;
    case 4: return av_d ? rec.y.at(16 * x - 1, 16 * y - 1) : 0;
    case 5: return av_a ? rec.y.at(16 * x - 1, 16 * y + (e & 15)) : 0;
    case 6: return av_b ? rec.cb.at(8 * x + (e & 7), 8 * y - 1) : 0;
    case 7: return av_b ? rec.cr.at(8 * x + (e & 7), 8 * y - 1) : 0;
    case 8: return av_a ? rec.cb.at(8 * x - 1, 8 * y + (e & 7)) : 0;
    case 9: return av_a ? rec.cr.at(8 * x - 1, 8 * y + (e & 7)) : 0;
    case 10: return av_d ? rec.cb.at(8 * x - 1, 8 * y - 1) : 0;
    case 11: return av_d ? rec.cr.at(8 * x - 1, 8 * y - 1) : 0;
    default: return kBad;
  }
}

// Sample j of the selected MB's expected intra prediction (Y raster 0..255, Cb 256..319, Cr
// 320..383); zero for an MB that is not an intra winner.
int mdut_pred(int j) {
  if (j < 0 || j >= 384) return kBad;
  return st().pred[j];
}

// Motion of element e = 2q + l of an MVP query; ref -1: list unused.
int mdut_mvp_cur(int e, int ref, int mvx, int mvy) {
  if (e < 0 || e >= 8) return -1;
  st().q_ref[e] = ref;
  st().q_mv[e] = Mv(mvx, mvy);
  return 0;
}

// MVP query of partition type pt for MB (mbx, mby) of frame id with the current query motion
// as the MB's own partitions; the results (mdut_mvp_get(2 (2k + l) + 0/1)) use the
// coding-final motion of the MBs coded before it. Returns 0 or -1.
int mdut_mvp(int id, int mbx, int mby, int pt) {
  struct Part {
    int x4, y4, w4, h4, q;
    uint16_t done;
  };
  static const Part kParts[4][4] = {
      {{0, 0, 4, 4, 0, 0x0000}, {0, 0, 0, 0, 0, 0}, {0, 0, 0, 0, 0, 0}, {0, 0, 0, 0, 0, 0}},
      {{0, 0, 4, 2, 0, 0x0000}, {0, 2, 4, 2, 2, 0x00ff}, {0, 0, 0, 0, 0, 0}, {0, 0, 0, 0, 0, 0}},
      {{0, 0, 2, 4, 0, 0x0000}, {2, 0, 2, 4, 1, 0x3333}, {0, 0, 0, 0, 0, 0}, {0, 0, 0, 0, 0, 0}},
      {{0, 0, 2, 2, 0, 0x0000},
       {2, 0, 2, 2, 1, 0x0033},
       {0, 2, 2, 2, 2, 0x00ff},
       {2, 2, 2, 2, 3, 0x33ff}}};
  static const int kNparts[4] = {1, 2, 2, 4};
  State& s = st();
  int i = mdut_index(id, mbx, mby);
  if (i == kBad || pt < 0 || pt > 3) return -1;
  TestFrame& f = *frame(id);
  ensure(f, i);
  for (int& v : s.mvp) v = 0;
  fvm::MotionField mf = f.cf;
  for (int q = 0; q < 4; ++q) {
    for (int l = 0; l < 2; ++l) {
      int r = s.q_ref[2 * q + l];
      mf.fill(l, 4 * mbx + 2 * (q & 1), 4 * mby + 2 * (q >> 1), 2, 2, r,
              r >= 0 ? s.q_mv[2 * q + l] : Mv());
    }
  }
  mf.slice(mbx, mby) = slice_of(f, mby);
  for (int k = 0; k < kNparts[pt]; ++k) {
    const Part& p = kParts[pt][k];
    for (int l = 0; l < 2; ++l) {
      int r = s.q_ref[2 * p.q + l];
      Mv v;
      if (r >= 0) v = fvm::predict_mv(mf, mbx, mby, p.x4, p.y4, p.w4, p.h4, l, r, p.done);
      s.mvp[2 * (2 * k + l)] = v.x;
      s.mvp[2 * (2 * k + l) + 1] = v.y;
    }
  }
  return 0;
}

int mdut_mvp_get(int j) { return (j >= 0 && j < 16) ? st().mvp[j] : kBad; }

}  // extern "C"
