// Fulmar-VENC reference model: CAVLC residual coding, macroblock_layer syntax, slice data
// (mb_skip_run) and the nC context derivation.
#ifndef FVM_CAVLC_H
#define FVM_CAVLC_H

#include <cstdint>
#include <vector>

#include "fvm_bits.h"
#include "fvm_types.h"

namespace fvm {

// Macroblock kinds the coder writes (the mb_type code follows from kind, slice type and fields).
enum class MbKind {
  I4x4,
  I16x16,
  IPCM,
  PSkip,
  P16x16,
  P16x8,
  P8x16,
  P8x8,
  BSkip,
  BDirect16x16,
  B16x16,
  B16x8,
  B8x16,
  B8x8
};

// Partition / sub-macroblock prediction direction.
enum PredDir { PRED_L0 = 0, PRED_L1 = 1, PRED_BI = 2, PRED_DIRECT = 3 };

// P sub_mb_type (Table 7-17) and B sub_mb_type (Table 7-18) values.
enum PSubType { P_SUB_8x8 = 0, P_SUB_8x4 = 1, P_SUB_4x8 = 2, P_SUB_4x4 = 3 };
enum BSubType {
  B_SUB_DIRECT = 0, B_SUB_L0_8x8, B_SUB_L1_8x8, B_SUB_BI_8x8, B_SUB_L0_8x4, B_SUB_L0_4x8,
  B_SUB_L1_8x4, B_SUB_L1_4x8, B_SUB_BI_8x4, B_SUB_BI_4x8, B_SUB_L0_4x4, B_SUB_L1_4x4,
  B_SUB_BI_4x4
};

// Sub-macroblock shape: number of partitions, width and height in 4x4 blocks, direction.
struct SubMbInfo {
  int num_parts;
  int w4;
  int h4;
  int pred;   // PredDir
};
SubMbInfo sub_mb_info(SliceType st, int sub_mb_type);

// Everything macroblock_layer() writes for one MB.
struct MbSyntax {
  MbKind kind = MbKind::I16x16;
  // Intra
  int i16_pred_mode = 2;                 // Intra16x16PredMode 0..3
  int intra_chroma_pred_mode = 0;        // 0 DC, 1 horizontal, 2 vertical, 3 plane
  bool prev_intra4x4_pred_mode_flag[16] = {};
  int rem_intra4x4_pred_mode[16] = {};   // indexed by luma4x4BlkIdx
  // Inter
  int part_pred[2] = {PRED_L0, PRED_L0}; // B16x16 uses [0]; 16x8 and 8x16 use [0], [1]
  int sub_mb_type[4] = {};
  int num_ref_idx_active[2] = {1, 1};    // ref_idx is written only when this exceeds 1
  int ref_idx[2][4] = {};
  Mv mvd[2][16];                         // [list][partition] or [list][8x8 * 4 + sub]
  // Residual
  int cbp = 0;                           // bits 0..3 luma 8x8 blocks, bits 4..5 chroma
  int mb_qp_delta = 0;
  int luma_dc[16] = {};                  // Intra16x16DCLevel, scan order
  int luma[16][16] = {};                 // [luma4x4BlkIdx][scan]; Intra16x16 AC uses 1..15
  int chroma_dc[2][4] = {};              // [Cb/Cr][c]
  int chroma_ac[2][4][16] = {};          // [Cb/Cr][blk][scan], 1..15 used
  // I_PCM samples, raster order
  uint8_t pcm_y[256] = {};
  uint8_t pcm_cb[64] = {};
  uint8_t pcm_cr[64] = {};
};

// TotalCoeff(coeff_token) of every 4x4 block of an MB, raster order inside the MB (luma 4x4
// blocks x + 4y, chroma x + 2y). The nN values of the nC derivation: I_PCM gives 16, skipped
// MBs and blocks without coded residual give 0, Intra16x16 blocks count their AC levels.
struct NzCounts {
  uint8_t luma[16] = {};
  uint8_t cb[4] = {};
  uint8_t cr[4] = {};
};

// Neighbor counts at the MB's left (A) and top (B) edges, with availability.
struct NzNeighbors {
  bool avail_a = false;
  bool avail_b = false;
  uint8_t luma_a[4] = {};   // left MB, blocks (3, y)
  uint8_t luma_b[4] = {};   // top MB, blocks (x, 3)
  uint8_t cb_a[2] = {};
  uint8_t cb_b[2] = {};
  uint8_t cr_a[2] = {};
  uint8_t cr_b[2] = {};
};

// Per-picture store of NzCounts for neighbor look-up.
struct NzMap {
  int width_mbs = 0;
  int height_mbs = 0;
  std::vector<NzCounts> mb;
  NzMap() = default;
  NzMap(int w, int h) : width_mbs(w), height_mbs(h), mb(size_t(w) * h) {}
};
NzNeighbors gather_nz(const NzMap& map, int mbx, int mby, bool avail_a, bool avail_b);

// nC from the neighbor counts (availability given).
int nc_from_neighbors(bool avail_a, int n_a, bool avail_b, int n_b);

// residual_block_cavlc() for coeffs[0..max_num_coeff-1] in scan order; nC = -1 selects the
// chroma DC tables. Returns TotalCoeff; *ok becomes false when a level is outside what
// level_prefix <= 15 can express (the caller must choose another coding, e.g. I_PCM).
int write_residual_block(BitWriter& bw, const int* coeffs, int max_num_coeff, int nc,
                         bool* ok);

// mb_type codeNum for the slice type (Tables 7-11, 7-13, 7-14).
int mb_type_code(SliceType st, const MbSyntax& mb);

// coded_block_pattern to me(v) codeNum (Table 9-4), intra (Intra_4x4) or inter.
int cbp_to_code(int cbp, bool intra);
int code_to_cbp(int code, bool intra);

// Writes macroblock_layer() (mb_skip_run excluded). Skipped kinds are not accepted here.
// out (optional) receives the MB's counts. Returns false on a level escape overflow; the
// bit writer then holds a partial MB and must be rolled back by the caller.
bool write_macroblock(BitWriter& bw, SliceType st, const MbSyntax& mb, const NzNeighbors& nb,
                      NzCounts* out);

// Options for the row-staging form of an MB: the packer, not the coder, writes the
// pcm_alignment_zero_bits and the carrier's mb_qp_delta.
struct MbWriteOptions {
  bool pcm_align = true;       // write pcm_alignment_zero_bit (relative to bw's first bit)
  bool omit_qp_delta = false;  // leave mb_qp_delta out (carrier MB of a row)
};
// Where the omitted or written elements sit, as bit offsets in bw.
struct MbWriteInfo {
  bool has_qp_delta = false;
  size_t qp_delta_pos = 0;     // with has_qp_delta: offset where mb_qp_delta starts (omitted
                               // or not); the residual follows it
  bool is_pcm = false;
  size_t pcm_align_pos = 0;    // with is_pcm: offset right after the I_PCM mb_type
};
bool write_macroblock_ex(BitWriter& bw, SliceType st, const MbSyntax& mb, const NzNeighbors& nb,
                         NzCounts* out, const MbWriteOptions& opt, MbWriteInfo* info);

// Longest coeff_token over the four nC >= 0 columns of Table 9-5 (the I_PCM bound's CTmax).
int coeff_token_max_len(int total_coeff, int trailing_ones);

// Bits of macroblock_layer() for a candidate, without writing (for the size bound check).
// An I_PCM candidate's alignment is counted from the candidate's first bit, not its position
// in the slice.
size_t macroblock_bits(SliceType st, const MbSyntax& mb, const NzNeighbors& nb, bool* ok);

// Intra4x4PredMode prediction: mode_a/mode_b are the neighbors' Intra4x4PredMode, or -1 when
// the neighbor MB is available but not coded in Intra_4x4 (it then counts as DC, 2).
int predict_intra4x4_mode(bool avail_a, int mode_a, bool avail_b, int mode_b);
void encode_intra4x4_mode(int mode, int predicted, bool* prev_flag, int* rem);

// slice_data() in CAVLC: mb_skip_run before each coded MB (P and B slices) and at the end.
class SliceDataWriter {
 public:
  SliceDataWriter(BitWriter& bw, SliceType st) : bw_(bw), st_(st) {}
  void skip() { ++skip_run_; }
  bool mb(const MbSyntax& mb, const NzNeighbors& nb, NzCounts* out);
  void finish();    // trailing mb_skip_run and rbsp_slice_trailing_bits()

 private:
  BitWriter& bw_;
  SliceType st_;
  uint32_t skip_run_ = 0;
};

// Scan and block index helpers.
extern const int kZigzag4x4[16];         // scan position -> raster index (x + 4y)
inline int blk_x(int blk) { return ((blk & 1) | ((blk >> 1) & 2)) ; }   // luma4x4BlkIdx -> x4
inline int blk_y(int blk) { return (((blk >> 1) & 1) | ((blk >> 2) & 2)); }
inline int blk_index(int x4, int y4) {
  return (x4 & 1) | ((y4 & 1) << 1) | ((x4 & 2) << 1) | ((y4 & 2) << 2);
}

// Table access for self-checks: code length and value of each coeff_token entry.
// nc_class 0..3 for the luma tables, 4 for chroma DC; returns length 0 where no code exists.
void coeff_token_code(int nc_class, int total_coeff, int trailing_ones, int* len, int* bits);
void total_zeros_code(bool chroma_dc, int total_coeff, int total_zeros, int* len, int* bits);
void run_before_code(int zeros_left, int run_before, int* len, int* bits);

}  // namespace fvm

#endif
