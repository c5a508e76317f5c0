// fv_nbr_ut_dpi: DPI-C glue of the neighbor-context testbench. Gives the reference model's MB
// coding order of a frame (fvm::coding_order) and keeps, per frame tag, the two motion fields of
// the model (fvm::MotionField): the ME-final field, written at every ME-final write-back with
// the MB's decided motion, and the coding-final field, written at every coding-final write-back
// with the same motion or, for an MB coded as I_PCM, as intra (doc/interfaces.rst, ME-final
// versus coding-final). The expected responses come from the model's functions on these fields:
// the 16x16 predictor PMV (fvm::predict_mv on the ME-final field), P_Skip
// (fvm::predict_pskip), B spatial direct (fvm::direct_spatial with the colocated words read from
// memory), the MVPs of the partitions of an MVP query (fvm::predict_mv with the query's own
// earlier partitions), and the colocated record of an I or P MB (fvm::colocated_from_field,
// fvm::colocated_to_words). Only int scalars cross the boundary; results are read back with
// nbrut_get. A call with a bad tag or coordinates returns -1.
#include <cstdint>
#include <vector>

#include "fvm_mvpred.h"
#include "fvm_sched.h"
#include "fvm_types.h"

namespace {

constexpr int kTags = 4;
constexpr int kResults = 32;

struct TagState {
  bool valid = false;
  int wmb = 0;
  int hmb = 0;
  fvm::MotionField me;
  fvm::MotionField cf;
  // The ME-final motion of every MB (element 2q + l), kept for its coding-final write-back.
  std::vector<int> ref;
  std::vector<fvm::Mv> mv;
};

fvm::EncConfig g_cfg = fvm::EncConfig::multicam();
std::vector<fvm::MbOrder> g_order;
TagState g_tag[kTags];
int g_cur_ref[8];
fvm::Mv g_cur_mv[8];
int g_res[kResults];

TagState* tag_state(int tag, int mbx, int mby) {
  if (tag < 0 || tag >= kTags || !g_tag[tag].valid) return nullptr;
  TagState* t = &g_tag[tag];
  if (mbx < 0 || mby < 0 || mbx >= t->wmb || mby >= t->hmb) return nullptr;
  return t;
}

size_t mb_index(const TagState& t, int mbx, int mby) { return size_t(mby) * t.wmb + mbx; }

// Writes the motion of quadrant q (element 2q + l of ref, mv) into the MB's 4x4 blocks.
void fill_mb(fvm::MotionField& mf, int mbx, int mby, const int* ref, const fvm::Mv* mv,
             bool intra) {
  for (int q = 0; q < 4; ++q) {
    for (int l = 0; l < 2; ++l) {
      int r = intra ? -1 : ref[2 * q + l];
      fvm::Mv v = (r >= 0) ? mv[2 * q + l] : fvm::Mv();
      mf.fill(l, 4 * mbx + 2 * (q & 1), 4 * mby + 2 * (q >> 1), 2, 2, r, v);
    }
  }
}

// Sets the current MB's slice for a prediction and restores it afterwards: the model's
// neighbor rule needs the current MB's slice, while a field entry of -1 marks an MB whose
// write-back has not been applied.
class SliceScope {
 public:
  SliceScope(fvm::MotionField& mf, int mbx, int mby, int slice)
      : mf_(mf), x_(mbx), y_(mby), old_(mf.slice(mbx, mby)) {
    mf_.slice(x_, y_) = slice;
  }
  ~SliceScope() { mf_.slice(x_, y_) = old_; }

 private:
  fvm::MotionField& mf_;
  int x_;
  int y_;
  int old_;
};

void put_mv(int i, const fvm::Mv& v) {
  g_res[2 * i] = v.x;
  g_res[2 * i + 1] = v.y;
}

}  // namespace

extern "C" {

// Selects the configuration: 0 multi-camera, 1 sensor-node.
int nbrut_cfg(int sensor) {
  g_cfg = sensor ? fvm::EncConfig::sensor_node() : fvm::EncConfig::multicam();
  return 0;
}

// Coding order of a frame of wmb x hmb MBs; returns the number of MBs.
int nbrut_order(int wmb, int hmb) {
  if (wmb <= 0 || hmb <= 0) return -1;
  g_order = fvm::coding_order(g_cfg, wmb, hmb);
  return int(g_order.size());
}

// Field of the i-th MB of the order: 0 mbx, 1 mby, 2 position, 3 group, 4 row in the group.
int nbrut_order_get(int i, int field) {
  if (i < 0 || i >= int(g_order.size())) return -1;
  const fvm::MbOrder& m = g_order[size_t(i)];
  switch (field) {
    case 0: return m.mbx;
    case 1: return m.mby;
    case 2: return m.pos;
    case 3: return m.group;
    case 4: return m.grow;
    default: return -1;
  }
}

// Starts a run on a tag: empty motion fields for a frame of wmb x hmb MBs.
int nbrut_run(int tag, int wmb, int hmb) {
  if (tag < 0 || tag >= kTags || wmb <= 0 || hmb <= 0) return -1;
  TagState& t = g_tag[tag];
  t.valid = true;
  t.wmb = wmb;
  t.hmb = hmb;
  t.me = fvm::MotionField(wmb, hmb);
  t.cf = fvm::MotionField(wmb, hmb);
  t.ref.assign(size_t(wmb) * hmb * 8, -1);
  t.mv.assign(size_t(wmb) * hmb * 8, fvm::Mv());
  return 0;
}

// Motion of element e = 2q + l of the current MB (write-back or MVP query); ref -1: unused.
int nbrut_cur(int e, int ref, int mvx, int mvy) {
  if (e < 0 || e >= 8) return -1;
  g_cur_ref[e] = ref;
  g_cur_mv[e] = fvm::Mv(mvx, mvy);
  return 0;
}

// ME-final write-back of the MB with the current motion.
int nbrut_wm(int tag, int mbx, int mby, int slice) {
  TagState* t = tag_state(tag, mbx, mby);
  if (!t) return -1;
  size_t m = mb_index(*t, mbx, mby);
  for (int e = 0; e < 8; ++e) {
    t->ref[8 * m + size_t(e)] = g_cur_ref[e];
    t->mv[8 * m + size_t(e)] = g_cur_mv[e];
  }
  fill_mb(t->me, mbx, mby, g_cur_ref, g_cur_mv, false);
  t->me.slice(mbx, mby) = slice;
  return 0;
}

// Coding-final write-back of the MB: its ME-final motion, or intra when coded as I_PCM.
int nbrut_wc(int tag, int mbx, int mby, int slice, int pcm) {
  TagState* t = tag_state(tag, mbx, mby);
  if (!t) return -1;
  size_t m = mb_index(*t, mbx, mby);
  fill_mb(t->cf, mbx, mby, &t->ref[8 * m], &t->mv[8 * m], pcm != 0);
  t->cf.slice(mbx, mby) = slice;
  return 0;
}

// 16x16 predictor query: results 0..3 = PMV L0 (x, y), PMV L1 (x, y), refIdx 0, ME-final field.
int nbrut_pr(int tag, int mbx, int mby, int slice) {
  TagState* t = tag_state(tag, mbx, mby);
  if (!t) return -1;
  SliceScope sc(t->me, mbx, mby, slice);
  for (int l = 0; l < 2; ++l) put_mv(l, fvm::predict_mv(t->me, mbx, mby, 0, 0, 4, 4, l, 0, 0));
  return 0;
}

// Context query: results 0..1 the P_Skip MV; 2..3 refIdxL0, refIdxL1 of spatial direct; 4..19
// the direct MVs of element 2q + l (x, y); from the coding-final field and the colocated words
// w0..w3 of the MB. Only the fields of the frame type are meaningful (ft 1: P, 2: B).
int nbrut_cr(int tag, int mbx, int mby, int slice, int ft, int w0, int w1, int w2, int w3) {
  TagState* t = tag_state(tag, mbx, mby);
  if (!t) return -1;
  SliceScope sc(t->cf, mbx, mby, slice);
  for (int i = 0; i < kResults; ++i) g_res[i] = 0;
  if (ft == 1) put_mv(0, fvm::predict_pskip(t->cf, mbx, mby));
  if (ft == 2) {
    uint32_t w[4] = {uint32_t(w0), uint32_t(w1), uint32_t(w2), uint32_t(w3)};
    fvm::ColocatedMb col = fvm::colocated_from_words(w);
    fvm::DirectMotion d = fvm::direct_spatial(t->cf, mbx, mby, col);
    g_res[2] = d.ref_idx[0];
    g_res[3] = d.ref_idx[1];
    for (int q = 0; q < 4; ++q) {
      for (int l = 0; l < 2; ++l) {
        fvm::Mv v = d.ref_idx[l] >= 0 ? d.mv[l][q] : fvm::Mv();
        g_res[4 + 2 * (2 * q + l)] = v.x;
        g_res[4 + 2 * (2 * q + l) + 1] = v.y;
      }
    }
  }
  return 0;
}

// MVP query of partition type pt (0 16x16, 1 16x8, 2 8x16, 3 8x8) with the current motion as
// the MB's own partitions: results 2 (2k + l) + 0/1 = MVP of partition k, list l (x, y), with
// target refIdx the current ref of the partition's first quadrant (MVP 0 when it is -1);
// coding-final field. Elements of partitions pt does not have are 0.
int nbrut_mr(int tag, int mbx, int mby, int slice, int pt) {
  // Partition geometry (x4, y4, w4, h4), first quadrant and the 4x4 blocks decoded before it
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
  TagState* t = tag_state(tag, mbx, mby);
  if (!t || pt < 0 || pt > 3) return -1;
  for (int i = 0; i < kResults; ++i) g_res[i] = 0;
  // The current MB's blocks hold the query's motion during the prediction; they are restored
  // (to the not-yet-written state, or what a write-back left there) afterwards.
  int saved_ref[2][16];
  fvm::Mv saved_mv[2][16];
  for (int l = 0; l < 2; ++l) {
    for (int b = 0; b < 16; ++b) {
      saved_ref[l][b] = t->cf.ref(l, 4 * mbx + (b & 3), 4 * mby + (b >> 2));
      saved_mv[l][b] = t->cf.mv(l, 4 * mbx + (b & 3), 4 * mby + (b >> 2));
    }
  }
  fill_mb(t->cf, mbx, mby, g_cur_ref, g_cur_mv, false);
  {
    SliceScope sc(t->cf, mbx, mby, slice);
    for (int k = 0; k < kNparts[pt]; ++k) {
      const Part& p = kParts[pt][k];
      for (int l = 0; l < 2; ++l) {
        int r = g_cur_ref[2 * p.q + l];
        fvm::Mv v;
        if (r >= 0) v = fvm::predict_mv(t->cf, mbx, mby, p.x4, p.y4, p.w4, p.h4, l, r, p.done);
        put_mv(2 * k + l, v);
      }
    }
  }
  for (int l = 0; l < 2; ++l) {
    for (int b = 0; b < 16; ++b) {
      t->cf.ref(l, 4 * mbx + (b & 3), 4 * mby + (b >> 2)) = saved_ref[l][b];
      t->cf.mv(l, 4 * mbx + (b & 3), 4 * mby + (b >> 2)) = saved_mv[l][b];
    }
  }
  return 0;
}

// Word c of the colocated record of an I or P MB after its coding-final write-back.
int nbrut_col(int tag, int mbx, int mby, int c) {
  TagState* t = tag_state(tag, mbx, mby);
  if (!t || c < 0 || c > 3) return -1;
  uint32_t w[4];
  fvm::colocated_to_words(fvm::colocated_from_field(t->cf, mbx, mby), w);
  return int(w[c]);
}

// Result i of the last query computation.
int nbrut_get(int i) { return (i >= 0 && i < kResults) ? g_res[i] : 0; }

}  // extern "C"
