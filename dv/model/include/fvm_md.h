// Fulmar-VENC reference model: mode decision and reconstruction of one MB
// (doc/algorithms-coding.rst): SATD costs, Intra16x16, the serial Intra4x4 loop, chroma intra,
// P_Skip and B spatial direct with the MC-reachable rule, inter candidates with exact MVPs,
// the final decision with its tie-breaks, transform and quantization, reconstruction, the
// row carrier conversion and the I_PCM bound.
#ifndef FVM_MD_H
#define FVM_MD_H

#include <cstdint>
#include <vector>

#include "fvm_bits.h"
#include "fvm_cavlc.h"
#include "fvm_me.h"
#include "fvm_mvpred.h"
#include "fvm_sched.h"
#include "fvm_types.h"

namespace fvm {

constexpr int kMbBitsMax = 3200;   // 128 + RawMbBits (Main profile)

// Picture-level state shared by the MBs of one frame.
struct FrameState {
  const EncConfig* cfg = nullptr;
  SliceType st = SliceType::I;
  int wmb = 0, hmb = 0;
  int cqpo = 0;                     // chroma_qp_index_offset
  int level_idc = 40;
  bool fme_on = true;
  const Frame* src = nullptr;       // coded-size source (edge-replicated)
  Frame* rec = nullptr;             // unfiltered reconstruction in progress
  const Frame* ref[2] = {nullptr, nullptr};   // deblocked references L0, L1
  const SubPlane* ref6[2] = {nullptr, nullptr};
  MotionField mf_me;                // ME-final motion (mode decision's choice)
  MotionField mf_cf;                // coding-final motion (after I_PCM fallback)
  NzMap nz;                         // coding-final total_coeff counts
  std::vector<int8_t> i4mode;       // per picture 4x4 block: Intra4x4PredMode or -1
  std::vector<int> mb_slice;        // slice index per MB (raster)
  std::vector<ColocatedMb> col;     // B: colocated motion of the L1 reference, per MB
  std::vector<int> row_bt[2];       // belt top per MB row and list (P, B frames)
};

// Per-MB record of every decision (the model's per-MB output).
struct MbDecision {
  int mbx = 0, mby = 0, pos = 0;
  int qp = 26;                      // QP_row
  MbKind decided = MbKind::I16x16;  // mode decision's choice
  MbKind kind = MbKind::I16x16;     // final coded kind (carrier conversion, I_PCM)
  bool carrier = false;             // holds the row's mb_qp_delta
  bool pcm_fallback = false;
  MbSyntax syn;                     // syntax of the coded MB
  int mb_type = 0;                  // mb_type code (-1 for skipped MBs)
  int bound_bits = 0;               // I_PCM bound BITS
  int size_bits = 0;                // coded size for rate control
  NzCounts nzc;                     // total_coeff per 4x4 block as coded
  // Final motion per 4x4 block (raster x4 + 4 y4) and list; ref -1 for unused or intra.
  int ref[2][16];
  Mv mv[2][16];
  // Mode-decision costs (kCostMax + 1 when not a candidate), for inspection.
  int j_inter[5] = {};              // by partition type 0..3; B: [4] B_Direct_16x16
  int j_i16 = 0, j_i4 = 0;
  bool skip_candidate = false;
  bool skip_pass = false;
  Mv skip_mv;
  int i16_mode = 0, chroma_mode = 0;
  int i4_modes[16] = {};
  MeResult me;                      // motion search results (P, B)
  Mv pmv[2];                        // 16x16 predictors used by motion search
  BitWriter bits;                   // macroblock_layer as staged (no carrier mb_qp_delta,
                                    // no pcm_alignment_zero_bit)
  MbWriteInfo winfo;                // insertion points in bits
};

// SATD of one 4x4 block of differences (raster), (sum |H d H^T| + 1) >> 1.
int satd4(const int d[16]);
// SATD of a w x h area (multiples of 4) of src - pred, both with stride 16.
int satd_area(const uint8_t* src, const uint8_t* pred, int x, int y, int w, int h);

// Is the quarter-pel MV MC-reachable for the MB (doc/algorithms-me.rst)?
bool mc_reachable(const FrameState& fs, int list, int mbx, int mby, Mv mv);

// Availability of neighbor MBs A, B, C, D (same slice, inside the picture).
struct MbAvail {
  bool a = false, b = false, c = false, d = false;
};
MbAvail mb_avail(const FrameState& fs, int mbx, int mby);

// Mode decision, reconstruction (into fs.rec) and coded syntax of one MB. carrier: this MB is
// the row's carrier candidate (the first MB of a later row of the slice not yet replaced by
// an earlier carrier); the conversion and the I_PCM bound are applied here.
// Updates fs (motion fields, counts, intra modes) with the MB's final data.
MbDecision code_mb(FrameState& fs, int mbx, int mby, int pos, int qp, bool carrier);

// The I_PCM bound BITS of an MB's macroblock_layer (doc/algorithms-coding.rst).
int mb_bound_bits(SliceType st, const MbSyntax& mb, bool carrier);

// Transform and quantization of one 4x4 residual block (raster) into levels (raster) and
// the reconstructed residual.
void tq4x4(const int res[16], int qp, bool intra, int level[16], int recon_res[16]);

}  // namespace fvm

#endif
