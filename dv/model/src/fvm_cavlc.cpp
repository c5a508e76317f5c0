// Fulmar-VENC reference model: CAVLC tables (coeff_token, total_zeros, run_before), level
// coding, macroblock_layer() and slice_data() writers.
#include "fvm_cavlc.h"

#include <cstdlib>
#include <stdexcept>

namespace fvm {

const int kZigzag4x4[16] = {0, 1, 4, 8, 5, 2, 3, 6, 9, 12, 13, 10, 7, 11, 14, 15};

namespace {

// coeff_token (Table 9-5), [nC class][TotalCoeff * 4 + TrailingOnes]; classes
// 0 <= nC < 2, 2 <= nC < 4, 4 <= nC < 8, 8 <= nC.
const uint8_t kCoeffTokenLen[4][4 * 17] = {
  { 1, 0, 0, 0,
    6, 2, 0, 0,     8, 6, 3, 0,     9, 8, 7, 5,    10, 9, 8, 6,
   11,10, 9, 7,    13,11,10, 8,    13,13,11, 9,    13,13,13,10,
   14,14,13,11,    14,14,14,13,    15,15,14,14,    15,15,15,14,
   16,15,15,15,    16,16,16,15,    16,16,16,16,    16,16,16,16 },
  { 2, 0, 0, 0,
    6, 2, 0, 0,     6, 5, 3, 0,     7, 6, 6, 4,     8, 6, 6, 4,
    8, 7, 7, 5,     9, 8, 8, 6,    11, 9, 9, 6,    11,11,11, 7,
   12,11,11, 9,    12,12,12,11,    12,12,12,11,    13,13,13,12,
   13,13,13,13,    13,14,13,13,    14,14,14,13,    14,14,14,14 },
  { 4, 0, 0, 0,
    6, 4, 0, 0,     6, 5, 4, 0,     6, 5, 5, 4,     7, 5, 5, 4,
    7, 5, 5, 4,     7, 6, 6, 4,     7, 6, 6, 4,     8, 7, 7, 5,
    8, 8, 7, 6,     9, 8, 8, 7,     9, 9, 8, 8,     9, 9, 9, 8,
   10, 9, 9, 9,    10,10,10,10,    10,10,10,10,    10,10,10,10 },
  { 6, 0, 0, 0,
    6, 6, 0, 0,     6, 6, 6, 0,     6, 6, 6, 6,     6, 6, 6, 6,
    6, 6, 6, 6,     6, 6, 6, 6,     6, 6, 6, 6,     6, 6, 6, 6,
    6, 6, 6, 6,     6, 6, 6, 6,     6, 6, 6, 6,     6, 6, 6, 6,
    6, 6, 6, 6,     6, 6, 6, 6,     6, 6, 6, 6,     6, 6, 6, 6 },
};

const uint8_t kCoeffTokenBits[4][4 * 17] = {
  { 1, 0, 0, 0,
    5, 1, 0, 0,     7, 4, 1, 0,     7, 6, 5, 3,     7, 6, 5, 3,
    7, 6, 5, 4,    15, 6, 5, 4,    11,14, 5, 4,     8,10,13, 4,
   15,14, 9, 4,    11,10,13,12,    15,14, 9,12,    11,10,13, 8,
   15, 1, 9,12,    11,14,13, 8,     7,10, 9,12,     4, 6, 5, 8 },
  { 3, 0, 0, 0,
   11, 2, 0, 0,     7, 7, 3, 0,     7,10, 9, 5,     7, 6, 5, 4,
    4, 6, 5, 6,     7, 6, 5, 8,    15, 6, 5, 4,    11,14,13, 4,
   15,10, 9, 4,    11,14,13,12,     8,10, 9, 8,    15,14,13,12,
   11,10, 9,12,     7,11, 6, 8,     9, 8,10, 1,     7, 6, 5, 4 },
  {15, 0, 0, 0,
   15,14, 0, 0,    11,15,13, 0,     8,12,14,12,    15,10,11,11,
   11, 8, 9,10,     9,14,13, 9,     8,10, 9, 8,    15,14,13,13,
   11,14,10,12,    15,10,13,12,    11,14, 9,12,     8,10,13, 8,
   13, 7, 9,12,     9,12,11,10,     5, 8, 7, 6,     1, 4, 3, 2 },
  { 3, 0, 0, 0,
    0, 1, 0, 0,     4, 5, 6, 0,     8, 9,10,11,    12,13,14,15,
   16,17,18,19,    20,21,22,23,    24,25,26,27,    28,29,30,31,
   32,33,34,35,    36,37,38,39,    40,41,42,43,    44,45,46,47,
   48,49,50,51,    52,53,54,55,    56,57,58,59,    60,61,62,63 },
};

// coeff_token for chroma DC, nC == -1 (Table 9-5, 4:2:0 column), TotalCoeff 0..4.
const uint8_t kChromaDcCoeffTokenLen[4 * 5] = {
  2, 0, 0, 0,
  6, 1, 0, 0,
  6, 6, 3, 0,
  6, 7, 7, 6,
  6, 8, 8, 7,
};
const uint8_t kChromaDcCoeffTokenBits[4 * 5] = {
  1, 0, 0, 0,
  7, 1, 0, 0,
  4, 6, 1, 0,
  3, 3, 2, 5,
  2, 3, 2, 0,
};

// total_zeros for 4x4 blocks (Tables 9-7, 9-8), [TotalCoeff - 1][total_zeros].
const uint8_t kTotalZerosLen[15][16] = {
  {1, 3, 3, 4, 4, 5, 5, 6, 6, 7, 7, 8, 8, 9, 9, 9},
  {3, 3, 3, 3, 3, 4, 4, 4, 4, 5, 5, 6, 6, 6, 6},
  {4, 3, 3, 3, 4, 4, 3, 3, 4, 5, 5, 6, 5, 6},
  {5, 3, 4, 4, 3, 3, 3, 4, 3, 4, 5, 5, 5},
  {4, 4, 4, 3, 3, 3, 3, 3, 4, 5, 4, 5},
  {6, 5, 3, 3, 3, 3, 3, 3, 4, 3, 6},
  {6, 5, 3, 3, 3, 2, 3, 4, 3, 6},
  {6, 4, 5, 3, 2, 2, 3, 3, 6},
  {6, 6, 4, 2, 2, 3, 2, 5},
  {5, 5, 3, 2, 2, 2, 4},
  {4, 4, 3, 3, 1, 3},
  {4, 4, 2, 1, 3},
  {3, 3, 1, 2},
  {2, 2, 1},
  {1, 1},
};
const uint8_t kTotalZerosBits[15][16] = {
  {1, 3, 2, 3, 2, 3, 2, 3, 2, 3, 2, 3, 2, 3, 2, 1},
  {7, 6, 5, 4, 3, 5, 4, 3, 2, 3, 2, 3, 2, 1, 0},
  {5, 7, 6, 5, 4, 3, 4, 3, 2, 3, 2, 1, 1, 0},
  {3, 7, 5, 4, 6, 5, 4, 3, 3, 2, 2, 1, 0},
  {5, 4, 3, 7, 6, 5, 4, 3, 2, 1, 1, 0},
  {1, 1, 7, 6, 5, 4, 3, 2, 1, 1, 0},
  {1, 1, 5, 4, 3, 3, 2, 1, 1, 0},
  {1, 1, 1, 3, 3, 2, 2, 1, 0},
  {1, 0, 1, 3, 2, 1, 1, 1},
  {1, 0, 1, 3, 2, 1, 1},
  {0, 1, 1, 2, 1, 3},
  {0, 1, 1, 1, 1},
  {0, 1, 1, 1},
  {0, 1, 1},
  {0, 1},
};

// total_zeros for 4:2:0 chroma DC (Table 9-9, part a), [TotalCoeff - 1][total_zeros].
const uint8_t kChromaDcTotalZerosLen[3][4] = {
  {1, 2, 3, 3},
  {1, 2, 2, 0},
  {1, 1, 0, 0},
};
const uint8_t kChromaDcTotalZerosBits[3][4] = {
  {1, 1, 1, 0},
  {1, 1, 0, 0},
  {1, 0, 0, 0},
};

// run_before (Table 9-10), [min(zerosLeft, 7) - 1][run_before].
const uint8_t kRunBeforeLen[7][15] = {
  {1, 1},
  {1, 2, 2},
  {2, 2, 2, 2},
  {2, 2, 2, 3, 3},
  {2, 2, 3, 3, 3, 3},
  {2, 3, 3, 3, 3, 3, 3},
  {3, 3, 3, 3, 3, 3, 3, 4, 5, 6, 7, 8, 9, 10, 11},
};
const uint8_t kRunBeforeBits[7][15] = {
  {1, 0},
  {1, 1, 0},
  {3, 2, 1, 0},
  {3, 2, 1, 1, 0},
  {3, 2, 3, 2, 1, 0},
  {3, 0, 1, 3, 2, 5, 4},
  {7, 6, 5, 4, 3, 2, 1, 1, 1, 1, 1, 1, 1, 1, 1},
};

// me(v) mapping (Table 9-4, ChromaArrayType 1): codeNum -> coded_block_pattern.
const uint8_t kCodeToCbpIntra[48] = {
  47, 31, 15,  0, 23, 27, 29, 30,  7, 11, 13, 14, 39, 43, 45, 46,
  16,  3,  5, 10, 12, 19, 21, 26, 28, 35, 37, 42, 44,  1,  2,  4,
   8, 17, 18, 20, 24,  6,  9, 22, 25, 32, 33, 34, 36, 40, 38, 41,
};
const uint8_t kCodeToCbpInter[48] = {
   0, 16,  1,  2,  4,  8, 32,  3,  5, 10, 12, 15, 47,  7, 11, 13,
  14,  6,  9, 31, 35, 37, 42, 44, 33, 34, 36, 40, 39, 43, 45, 46,
  17, 18, 20, 24, 19, 21, 26, 28, 23, 27, 29, 30, 22, 25, 38, 41,
};

int nc_class(int nc) {
  if (nc < 2) return 0;
  if (nc < 4) return 1;
  if (nc < 8) return 2;
  return 3;
}

// One level with the current suffixLength. Returns false when it cannot be coded.
bool write_level_code(BitWriter& bw, int level_code, int suffix_length) {
  if (suffix_length == 0) {
    if (level_code < 14) {
      bw.put_bits(level_code, 0);
      bw.put_bits(1, 1);
      return true;
    }
    if (level_code < 30) {
      bw.put_bits(14, 0);
      bw.put_bits(1, 1);
      bw.put_bits(4, uint32_t(level_code - 14));
      return true;
    }
    int suffix = level_code - 30;
    if (suffix >= 4096) return false;
    bw.put_bits(15, 0);
    bw.put_bits(1, 1);
    bw.put_bits(12, uint32_t(suffix));
    return true;
  }
  if (level_code < (15 << suffix_length)) {
    int prefix = level_code >> suffix_length;
    bw.put_bits(prefix, 0);
    bw.put_bits(1, 1);
    bw.put_bits(suffix_length, uint32_t(level_code & ((1 << suffix_length) - 1)));
    return true;
  }
  int suffix = level_code - (15 << suffix_length);
  if (suffix >= 4096) return false;
  bw.put_bits(15, 0);
  bw.put_bits(1, 1);
  bw.put_bits(12, uint32_t(suffix));
  return true;
}

}  // namespace

void coeff_token_code(int cls, int tc, int t1, int* len, int* bits) {
  *len = 0;
  *bits = 0;
  if (t1 > tc || t1 > 3 || tc < 0) return;
  if (cls == 4) {
    if (tc > 4) return;
    *len = kChromaDcCoeffTokenLen[tc * 4 + t1];
    *bits = kChromaDcCoeffTokenBits[tc * 4 + t1];
    return;
  }
  if (tc > 16) return;
  *len = kCoeffTokenLen[cls][tc * 4 + t1];
  *bits = kCoeffTokenBits[cls][tc * 4 + t1];
}

void total_zeros_code(bool chroma_dc, int tc, int tz, int* len, int* bits) {
  *len = 0;
  *bits = 0;
  if (chroma_dc) {
    if (tc < 1 || tc > 3 || tz < 0 || tz > 4 - tc) return;
    *len = kChromaDcTotalZerosLen[tc - 1][tz];
    *bits = kChromaDcTotalZerosBits[tc - 1][tz];
    return;
  }
  if (tc < 1 || tc > 15 || tz < 0 || tz > 16 - tc) return;
  *len = kTotalZerosLen[tc - 1][tz];
  *bits = kTotalZerosBits[tc - 1][tz];
}

void run_before_code(int zeros_left, int run, int* len, int* bits) {
  *len = 0;
  *bits = 0;
  if (zeros_left < 1 || run < 0 || run > zeros_left || run > 14) return;
  int t = (zeros_left > 7 ? 7 : zeros_left) - 1;
  *len = kRunBeforeLen[t][run];
  *bits = kRunBeforeBits[t][run];
}

int nc_from_neighbors(bool avail_a, int n_a, bool avail_b, int n_b) {
  if (avail_a && avail_b) return (n_a + n_b + 1) >> 1;
  if (avail_a) return n_a;
  if (avail_b) return n_b;
  return 0;
}

int write_residual_block(BitWriter& bw, const int* coeffs, int max_num_coeff, int nc,
                         bool* ok) {
  // Nonzero levels in reverse scan order with their scan positions.
  int level[16];
  int pos[16];
  int total = 0;
  for (int i = max_num_coeff - 1; i >= 0; --i) {
    if (coeffs[i] != 0) {
      level[total] = coeffs[i];
      pos[total] = i;
      ++total;
    }
  }
  int trailing_ones = 0;
  while (trailing_ones < total && trailing_ones < 3 && std::abs(level[trailing_ones]) == 1) {
    ++trailing_ones;
  }
  bool chroma_dc = (nc == -1);
  int len;
  int bits;
  coeff_token_code(chroma_dc ? 4 : nc_class(nc), total, trailing_ones, &len, &bits);
  if (len == 0) throw std::logic_error("coeff_token: no code");
  bw.put_bits(len, uint32_t(bits));
  if (total == 0) return 0;

  for (int i = 0; i < trailing_ones; ++i) bw.put_flag(level[i] < 0);  // trailing_ones_sign

  int suffix_length = (total > 10 && trailing_ones < 3) ? 1 : 0;
  for (int i = trailing_ones; i < total; ++i) {
    int v = level[i];
    int level_code = v > 0 ? 2 * v - 2 : -2 * v - 1;
    if (i == trailing_ones && trailing_ones < 3) level_code -= 2;
    if (!write_level_code(bw, level_code, suffix_length)) {
      if (ok) *ok = false;
    }
    if (suffix_length == 0) suffix_length = 1;
    if (std::abs(v) > (3 << (suffix_length - 1)) && suffix_length < 6) ++suffix_length;
  }

  int total_zeros = pos[0] + 1 - total;
  if (total < max_num_coeff) {
    total_zeros_code(chroma_dc, total, total_zeros, &len, &bits);
    if (len == 0) throw std::logic_error("total_zeros: no code");
    bw.put_bits(len, uint32_t(bits));
  }
  int zeros_left = total_zeros;
  for (int i = 0; i < total - 1 && zeros_left > 0; ++i) {
    int run = pos[i] - pos[i + 1] - 1;
    run_before_code(zeros_left, run, &len, &bits);
    if (len == 0) throw std::logic_error("run_before: no code");
    bw.put_bits(len, uint32_t(bits));
    zeros_left -= run;
  }
  return total;
}

SubMbInfo sub_mb_info(SliceType st, int t) {
  if (st == SliceType::P) {
    static const SubMbInfo p[4] = {{1, 2, 2, PRED_L0}, {2, 2, 1, PRED_L0}, {2, 1, 2, PRED_L0},
                                   {4, 1, 1, PRED_L0}};
    if (t < 0 || t > 3) throw std::invalid_argument("P sub_mb_type");
    return p[t];
  }
  static const SubMbInfo b[13] = {
    {4, 1, 1, PRED_DIRECT}, {1, 2, 2, PRED_L0}, {1, 2, 2, PRED_L1}, {1, 2, 2, PRED_BI},
    {2, 2, 1, PRED_L0},     {2, 1, 2, PRED_L0}, {2, 2, 1, PRED_L1}, {2, 1, 2, PRED_L1},
    {2, 2, 1, PRED_BI},     {2, 1, 2, PRED_BI}, {4, 1, 1, PRED_L0}, {4, 1, 1, PRED_L1},
    {4, 1, 1, PRED_BI}};
  if (t < 0 || t > 12) throw std::invalid_argument("B sub_mb_type");
  return b[t];
}

int cbp_to_code(int cbp, bool intra) {
  const uint8_t* t = intra ? kCodeToCbpIntra : kCodeToCbpInter;
  for (int i = 0; i < 48; ++i) {
    if (t[i] == cbp) return i;
  }
  throw std::invalid_argument("coded_block_pattern out of range");
}

int code_to_cbp(int code, bool intra) {
  if (code < 0 || code > 47) throw std::invalid_argument("cbp codeNum out of range");
  return intra ? kCodeToCbpIntra[code] : kCodeToCbpInter[code];
}

namespace {

bool is_intra(MbKind k) { return k == MbKind::I4x4 || k == MbKind::I16x16 || k == MbKind::IPCM; }

int intra_mb_type(const MbSyntax& mb) {
  switch (mb.kind) {
    case MbKind::I4x4: return 0;
    case MbKind::IPCM: return 25;
    case MbKind::I16x16: {
      int luma = mb.cbp & 15;
      int chroma = (mb.cbp >> 4) & 3;
      if (luma != 0 && luma != 15) throw std::invalid_argument("I16x16 luma cbp must be 0 or 15");
      return 1 + mb.i16_pred_mode + 4 * chroma + (luma ? 12 : 0);
    }
    default: throw std::invalid_argument("not an intra MB");
  }
}

// Index of a (pred0, pred1) pair in the B 16x8 / 8x16 rows of Table 7-14.
int b_pair_index(int p0, int p1) {
  static const int idx[3][3] = {
    {0, 2, 4},   // L0_L0, L0_L1, L0_Bi
    {3, 1, 5},   // L1_L0, L1_L1, L1_Bi
    {6, 7, 8},   // Bi_L0, Bi_L1, Bi_Bi
  };
  if (p0 < 0 || p0 > 2 || p1 < 0 || p1 > 2) throw std::invalid_argument("B partition pred");
  return idx[p0][p1];
}

}  // namespace

int mb_type_code(SliceType st, const MbSyntax& mb) {
  if (is_intra(mb.kind)) {
    int t = intra_mb_type(mb);
    if (st == SliceType::P) return 5 + t;
    if (st == SliceType::B) return 23 + t;
    return t;
  }
  if (st == SliceType::P) {
    switch (mb.kind) {
      case MbKind::P16x16: return 0;
      case MbKind::P16x8: return 1;
      case MbKind::P8x16: return 2;
      case MbKind::P8x8: return 3;
      default: break;
    }
  } else if (st == SliceType::B) {
    switch (mb.kind) {
      case MbKind::BDirect16x16: return 0;
      case MbKind::B16x16:
        if (mb.part_pred[0] < 0 || mb.part_pred[0] > 2) throw std::invalid_argument("B16x16");
        return 1 + mb.part_pred[0];
      case MbKind::B16x8: return 4 + 2 * b_pair_index(mb.part_pred[0], mb.part_pred[1]);
      case MbKind::B8x16: return 5 + 2 * b_pair_index(mb.part_pred[0], mb.part_pred[1]);
      case MbKind::B8x8: return 22;
      default: break;
    }
  }
  throw std::invalid_argument("mb kind not allowed in this slice type");
}

int predict_intra4x4_mode(bool avail_a, int mode_a, bool avail_b, int mode_b) {
  if (!avail_a || !avail_b) return 2;
  int a = mode_a < 0 ? 2 : mode_a;
  int b = mode_b < 0 ? 2 : mode_b;
  return a < b ? a : b;
}

void encode_intra4x4_mode(int mode, int predicted, bool* prev_flag, int* rem) {
  if (mode == predicted) {
    *prev_flag = true;
    *rem = 0;
  } else {
    *prev_flag = false;
    *rem = mode < predicted ? mode : mode - 1;
  }
}

NzNeighbors gather_nz(const NzMap& map, int mbx, int mby, bool avail_a, bool avail_b) {
  NzNeighbors nb;
  nb.avail_a = avail_a;
  nb.avail_b = avail_b;
  if (avail_a) {
    const NzCounts& a = map.mb[size_t(mby) * map.width_mbs + (mbx - 1)];
    for (int i = 0; i < 4; ++i) nb.luma_a[i] = a.luma[3 + 4 * i];
    for (int i = 0; i < 2; ++i) {
      nb.cb_a[i] = a.cb[1 + 2 * i];
      nb.cr_a[i] = a.cr[1 + 2 * i];
    }
  }
  if (avail_b) {
    const NzCounts& b = map.mb[size_t(mby - 1) * map.width_mbs + mbx];
    for (int i = 0; i < 4; ++i) nb.luma_b[i] = b.luma[12 + i];
    for (int i = 0; i < 2; ++i) {
      nb.cb_b[i] = b.cb[2 + i];
      nb.cr_b[i] = b.cr[2 + i];
    }
  }
  return nb;
}

namespace {

int luma_nc(const NzCounts& cur, const NzNeighbors& nb, int x4, int y4) {
  bool aa = x4 > 0 || nb.avail_a;
  bool ab = y4 > 0 || nb.avail_b;
  int na = x4 > 0 ? cur.luma[x4 - 1 + 4 * y4] : nb.luma_a[y4];
  int nbv = y4 > 0 ? cur.luma[x4 + 4 * (y4 - 1)] : nb.luma_b[x4];
  return nc_from_neighbors(aa, na, ab, nbv);
}

int chroma_nc(const uint8_t* cur, const uint8_t* na_edge, const uint8_t* nb_edge,
              const NzNeighbors& nb, int x, int y) {
  bool aa = x > 0 || nb.avail_a;
  bool ab = y > 0 || nb.avail_b;
  int na = x > 0 ? cur[x - 1 + 2 * y] : na_edge[y];
  int nbv = y > 0 ? cur[x + 2 * (y - 1)] : nb_edge[x];
  return nc_from_neighbors(aa, na, ab, nbv);
}

void write_mvd(BitWriter& bw, const Mv& m) {
  bw.put_se(m.x);
  bw.put_se(m.y);
}

void write_ref_idx(BitWriter& bw, const MbSyntax& mb, int list, int part) {
  if (mb.num_ref_idx_active[list] > 1) {
    bw.put_te(uint32_t(mb.ref_idx[list][part]), uint32_t(mb.num_ref_idx_active[list] - 1));
  }
}

bool uses_list(int pred, int list) {
  if (pred == PRED_DIRECT) return false;
  return pred == PRED_BI || pred == list;
}

void write_mb_pred_inter(BitWriter& bw, SliceType st, const MbSyntax& mb) {
  int nparts = 1;
  int pred[2] = {PRED_L0, PRED_L0};
  switch (mb.kind) {
    case MbKind::P16x16: nparts = 1; break;
    case MbKind::P16x8:
    case MbKind::P8x16: nparts = 2; break;
    case MbKind::B16x16: nparts = 1; pred[0] = mb.part_pred[0]; break;
    case MbKind::B16x8:
    case MbKind::B8x16:
      nparts = 2;
      pred[0] = mb.part_pred[0];
      pred[1] = mb.part_pred[1];
      break;
    case MbKind::BDirect16x16: return;
    default: throw std::invalid_argument("write_mb_pred_inter: kind");
  }
  (void)st;
  for (int list = 0; list < 2; ++list) {
    for (int p = 0; p < nparts; ++p) {
      if (uses_list(pred[p], list)) write_ref_idx(bw, mb, list, p);
    }
  }
  for (int list = 0; list < 2; ++list) {
    for (int p = 0; p < nparts; ++p) {
      if (uses_list(pred[p], list)) write_mvd(bw, mb.mvd[list][p]);
    }
  }
}

void write_sub_mb_pred(BitWriter& bw, SliceType st, const MbSyntax& mb) {
  SubMbInfo info[4];
  for (int i = 0; i < 4; ++i) {
    info[i] = sub_mb_info(st, mb.sub_mb_type[i]);
    bw.put_ue(uint32_t(mb.sub_mb_type[i]));
  }
  for (int list = 0; list < 2; ++list) {
    for (int i = 0; i < 4; ++i) {
      if (uses_list(info[i].pred, list)) write_ref_idx(bw, mb, list, i);
    }
  }
  for (int list = 0; list < 2; ++list) {
    for (int i = 0; i < 4; ++i) {
      if (!uses_list(info[i].pred, list)) continue;
      for (int s = 0; s < info[i].num_parts; ++s) write_mvd(bw, mb.mvd[list][i * 4 + s]);
    }
  }
}

}  // namespace

int coeff_token_max_len(int tc, int t1) {
  int m = 0;
  for (int cls = 0; cls < 4; ++cls) {
    int len;
    int bits;
    coeff_token_code(cls, tc, t1, &len, &bits);
    if (len > m) m = len;
  }
  return m;
}

bool write_macroblock(BitWriter& bw, SliceType st, const MbSyntax& mb, const NzNeighbors& nb,
                      NzCounts* out) {
  return write_macroblock_ex(bw, st, mb, nb, out, MbWriteOptions(), nullptr);
}

bool write_macroblock_ex(BitWriter& bw, SliceType st, const MbSyntax& mb, const NzNeighbors& nb,
                         NzCounts* out, const MbWriteOptions& opt, MbWriteInfo* info) {
  MbWriteInfo inf;
  if (mb.kind == MbKind::PSkip || mb.kind == MbKind::BSkip) {
    throw std::invalid_argument("write_macroblock: skipped MBs go through mb_skip_run");
  }
  if (st == SliceType::I && !is_intra(mb.kind)) {
    throw std::invalid_argument("write_macroblock: inter MB in I slice");
  }
  NzCounts cnt;
  bool ok = true;
  bw.put_ue(uint32_t(mb_type_code(st, mb)));

  if (mb.kind == MbKind::IPCM) {
    inf.is_pcm = true;
    inf.pcm_align_pos = bw.bit_count();
    if (info) *info = inf;
    if (opt.pcm_align) bw.align_zero();   // pcm_alignment_zero_bit
    for (int i = 0; i < 256; ++i) bw.put_bits(8, mb.pcm_y[i]);
    for (int i = 0; i < 64; ++i) bw.put_bits(8, mb.pcm_cb[i]);
    for (int i = 0; i < 64; ++i) bw.put_bits(8, mb.pcm_cr[i]);
    for (int i = 0; i < 16; ++i) cnt.luma[i] = 16;
    for (int i = 0; i < 4; ++i) {
      cnt.cb[i] = 16;
      cnt.cr[i] = 16;
    }
    if (out) *out = cnt;
    return true;
  }

  bool intra = is_intra(mb.kind);
  if (mb.kind == MbKind::P8x8 || mb.kind == MbKind::B8x8) {
    write_sub_mb_pred(bw, st, mb);
  } else if (intra) {
    if (mb.kind == MbKind::I4x4) {
      for (int b = 0; b < 16; ++b) {
        bw.put_flag(mb.prev_intra4x4_pred_mode_flag[b]);
        if (!mb.prev_intra4x4_pred_mode_flag[b]) {
          bw.put_bits(3, uint32_t(mb.rem_intra4x4_pred_mode[b]));
        }
      }
    }
    bw.put_ue(uint32_t(mb.intra_chroma_pred_mode));
  } else {
    write_mb_pred_inter(bw, st, mb);
  }

  bool i16 = mb.kind == MbKind::I16x16;
  if (!i16) bw.put_ue(uint32_t(cbp_to_code(mb.cbp, intra)));
  int cbp_luma = mb.cbp & 15;
  int cbp_chroma = (mb.cbp >> 4) & 3;
  if (cbp_chroma > 2) throw std::invalid_argument("chroma cbp > 2");
  if (cbp_luma == 0 && cbp_chroma == 0 && !i16) {
    if (out) *out = cnt;
    if (info) *info = inf;
    return true;
  }
  if (mb.mb_qp_delta < -26 || mb.mb_qp_delta > 25) throw std::invalid_argument("mb_qp_delta");
  inf.has_qp_delta = true;
  inf.qp_delta_pos = bw.bit_count();
  if (info) *info = inf;
  if (!opt.omit_qp_delta) bw.put_se(mb.mb_qp_delta);

  // residual_luma()
  if (i16) write_residual_block(bw, mb.luma_dc, 16, luma_nc(cnt, nb, 0, 0), &ok);
  for (int blk = 0; blk < 16; ++blk) {
    int x4 = blk_x(blk);
    int y4 = blk_y(blk);
    int tc = 0;
    if (cbp_luma & (1 << (blk >> 2))) {
      int nc = luma_nc(cnt, nb, x4, y4);
      if (i16) {
        tc = write_residual_block(bw, &mb.luma[blk][1], 15, nc, &ok);
      } else {
        tc = write_residual_block(bw, mb.luma[blk], 16, nc, &ok);
      }
    }
    cnt.luma[x4 + 4 * y4] = uint8_t(tc);
  }
  // Chroma DC then AC
  if (cbp_chroma & 3) {
    for (int c = 0; c < 2; ++c) write_residual_block(bw, mb.chroma_dc[c], 4, -1, &ok);
  }
  if (cbp_chroma & 2) {
    for (int c = 0; c < 2; ++c) {
      uint8_t* cur = c == 0 ? cnt.cb : cnt.cr;
      const uint8_t* ea = c == 0 ? nb.cb_a : nb.cr_a;
      const uint8_t* eb = c == 0 ? nb.cb_b : nb.cr_b;
      for (int b = 0; b < 4; ++b) {
        int nc = chroma_nc(cur, ea, eb, nb, b & 1, b >> 1);
        cur[b] = uint8_t(write_residual_block(bw, &mb.chroma_ac[c][b][1], 15, nc, &ok));
      }
    }
  }
  if (out) *out = cnt;
  return ok;
}

size_t macroblock_bits(SliceType st, const MbSyntax& mb, const NzNeighbors& nb, bool* ok) {
  BitWriter tmp;
  bool r = write_macroblock(tmp, st, mb, nb, nullptr);
  if (ok) *ok = r;
  return tmp.bit_count();
}

bool SliceDataWriter::mb(const MbSyntax& m, const NzNeighbors& nb, NzCounts* out) {
  if (st_ != SliceType::I) bw_.put_ue(skip_run_);
  skip_run_ = 0;
  return write_macroblock(bw_, st_, m, nb, out);
}

void SliceDataWriter::finish() {
  if (st_ != SliceType::I && skip_run_ > 0) bw_.put_ue(skip_run_);
  skip_run_ = 0;
  bw_.trailing_bits();
}

}  // namespace fvm
