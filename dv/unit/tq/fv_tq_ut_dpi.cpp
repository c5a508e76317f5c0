// fv_tq_ut_dpi: DPI-C glue of the tq unit testbench. Expected values of one 4x4 block and of
// one whole MB (levels, total_coeff, coded_block_pattern, reconstruction, I_PCM bound) from
// the reference model library (dv/model, libfvm.a), composed as doc/algorithms-coding.rst
// (Transform and quantization; Scan, coded_block_pattern and total_coeff; The carrier; The
// I_PCM bound) states, and the macroblock_layer bits of the same MB in the row-staging form
// (fvm::write_macroblock_ex: no pcm_alignment_zero_bit, the carrier's mb_qp_delta left out)
// for the CAVLC coder's testbench. Only int scalars cross the boundary: the testbench loads the
// inputs with the setters, runs one computation, then reads the results with the getters.
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <exception>

#include "fvm_cavlc.h"
#include "fvm_md.h"
#include "fvm_transform.h"

namespace {

using fvm::MbKind;
using fvm::SliceType;

// FV_MBK_*, FV_FTYPE_*, FV_PT_*, FV_PD_* encodings (rtl/include/fv_defs.vh)
enum { MBK_I4 = 0, MBK_I16, MBK_IPCM, MBK_P_SKIP, MBK_P_INTER, MBK_B_SKIP, MBK_B_DIRECT,
       MBK_B_INTER };
enum { FT_I = 0, FT_P = 1, FT_B = 2 };
enum { PT_16X16 = 0, PT_16X8, PT_8X16, PT_8X8 };
enum { PD_L0 = 0, PD_L1, PD_BI, PD_DIRECT };
// FV_CBLK_* block numbers
enum { CB_Y0 = 0, CB_YDC = 16, CB_CBDC = 17, CB_CRDC = 18, CB_CB0 = 19, CB_CR0 = 23,
       NCBLK = 27 };
// Field numbers of tqut_mb_set / tqut_mb_get (the SV side names the same values)
enum {
  F_MBK = 0, F_PT, F_FT, F_QP, F_CQPO, F_I16M, F_CIM, F_CARRIER, F_PD, F_I4C, F_MVDX, F_MVDY,
  F_MBK_OUT = 20, F_PT_OUT, F_CBP, F_BOUND, F_PCM, F_NNZ, F_QPC
};

struct Blk4 {
  int res[16] = {};
  int pred[16] = {};
  int lvl[16] = {};
  int rec[16] = {};
};

struct Mb {
  // Inputs
  uint8_t src[384] = {};     // Y raster 16x16 at 0, Cb raster 8x8 at 256, Cr at 320
  uint8_t pred[384] = {};
  int mbk = 0, pt = 0, ft = 0, qp = 26, cqpo = 0, i16m = 0, cim = 0;
  bool carrier = false;
  int pd[4] = {};
  int i4c[16] = {};
  int mvd[8][2] = {};        // element 2k + l, x and y
  // Outputs
  int mbk_out = 0, pt_out = 0, cbp = 0, bound = 0, qpc = 0;
  bool pcm = false;
  int lvl[NCBLK][16] = {};   // scan order, as the reconstruction-to-CAVLC buffer holds them
  int nnz[NCBLK] = {};
  uint8_t rec[384] = {};
  fvm::MbSyntax syn;         // coded syntax (after the carrier conversion or the I_PCM fallback)
  // Row-staging bits of macroblock_layer (tqut_mb_code)
  int na[8] = {}, nb[8] = {};
  fvm::BitWriter bits;
  fvm::MbWriteInfo winfo;
};

Blk4 g_blk;
Mb g_mb;

int count_nz(const int* v, int n) {
  int c = 0;
  for (int i = 0; i < n; ++i) c += v[i] != 0 ? 1 : 0;
  return c;
}

SliceType slice_type(int ft) {
  return ft == FT_P ? SliceType::P : (ft == FT_B ? SliceType::B : SliceType::I);
}

// Luma of one MB: Intra16x16 (DC Hadamard) or 16 blocks with all positions.
void code_luma(Mb& m, bool intra, bool i16, int raster[16][16], int dc_raster[16]) {
  int cbpl = 0;
  int w[16][16];
  int dc[16];
  for (int blk = 0; blk < 16; ++blk) {
    int bx4 = fvm::blk_x(blk);
    int by4 = fvm::blk_y(blk);
    int res[16];
    for (int j = 0; j < 4; ++j) {
      for (int i = 0; i < 4; ++i) {
        int o = 16 * (4 * by4 + j) + 4 * bx4 + i;
        res[4 * j + i] = int(m.src[o]) - int(m.pred[o]);
      }
    }
    fvm::forward4x4(res, w[blk]);
    dc[bx4 + 4 * by4] = w[blk][0];
    fvm::quant4x4(w[blk], raster[blk], m.qp, intra);
    if (i16) raster[blk][0] = 0;
    if (count_nz(raster[blk], 16) != 0) cbpl |= 1 << (blk >> 2);
  }
  int dcy[16] = {};
  if (i16) {
    int yd[16];
    fvm::forward_luma_dc(dc, yd);
    fvm::quant_luma_dc(yd, dc_raster, m.qp, true);
    fvm::inverse_luma_dc(dc_raster, dcy, m.qp);
    cbpl = cbpl != 0 ? 15 : 0;
  }
  for (int blk = 0; blk < 16; ++blk) {
    int bx4 = fvm::blk_x(blk);
    int by4 = fvm::blk_y(blk);
    int d[16];
    int r[16];
    fvm::dequant4x4(raster[blk], d, m.qp);
    if (i16) d[0] = dcy[bx4 + 4 * by4];
    fvm::inverse4x4(d, r);
    int o = 16 * 4 * by4 + 4 * bx4;
    fvm::recon4x4(m.pred + o, 16, r, m.rec + o, 16);
  }
  m.cbp = (m.cbp & 0x30) | cbpl;
}

// Chroma of one MB: DC 2x2 Hadamard and AC blocks per component, QPc.
void code_chroma(Mb& m, bool intra, int cdc[2][4], int cac[2][4][16]) {
  bool ac = false;
  bool dcn = false;
  for (int comp = 0; comp < 2; ++comp) {
    const int base = 256 + 64 * comp;
    int w[4][16];
    int dc[4];
    for (int b = 0; b < 4; ++b) {
      int bx = 4 * (b & 1);
      int by = 4 * (b >> 1);
      int res[16];
      for (int j = 0; j < 4; ++j) {
        for (int i = 0; i < 4; ++i) {
          int o = base + 8 * (by + j) + bx + i;
          res[4 * j + i] = int(m.src[o]) - int(m.pred[o]);
        }
      }
      fvm::forward4x4(res, w[b]);
      dc[b] = w[b][0];
      fvm::quant4x4(w[b], cac[comp][b], m.qpc, intra);
      cac[comp][b][0] = 0;
      if (count_nz(cac[comp][b], 16) != 0) ac = true;
    }
    int t[4];
    fvm::forward_chroma_dc(dc, t);
    fvm::quant_chroma_dc(t, cdc[comp], m.qpc, intra);
    if (count_nz(cdc[comp], 4) != 0) dcn = true;
    int dcc[4];
    fvm::inverse_chroma_dc(cdc[comp], dcc, m.qpc);
    for (int b = 0; b < 4; ++b) {
      int bx = 4 * (b & 1);
      int by = 4 * (b >> 1);
      int d[16];
      int r[16];
      fvm::dequant4x4(cac[comp][b], d, m.qpc);
      d[0] = dcc[b];
      fvm::inverse4x4(d, r);
      fvm::recon4x4(m.pred + base + 8 * by + bx, 8, r, m.rec + base + 8 * by + bx, 8);
    }
  }
  m.cbp = (m.cbp & 15) | ((ac ? 2 : (dcn ? 1 : 0)) << 4);
}

MbKind model_kind(int mbk, int pt) {
  switch (mbk) {
    case MBK_I4: return MbKind::I4x4;
    case MBK_I16: return MbKind::I16x16;
    case MBK_IPCM: return MbKind::IPCM;
    case MBK_P_SKIP: return MbKind::PSkip;
    case MBK_B_SKIP: return MbKind::BSkip;
    case MBK_B_DIRECT: return MbKind::BDirect16x16;
    case MBK_P_INTER:
      return pt == PT_16X16 ? MbKind::P16x16
             : pt == PT_16X8 ? MbKind::P16x8
             : pt == PT_8X16 ? MbKind::P8x16 : MbKind::P8x8;
    default:
      return pt == PT_16X16 ? MbKind::B16x16
             : pt == PT_16X8 ? MbKind::B16x8
             : pt == PT_8X16 ? MbKind::B8x16 : MbKind::B8x8;
  }
}

void compute_mb() {
  Mb& m = g_mb;
  const bool intra = m.mbk == MBK_I4 || m.mbk == MBK_I16;
  const bool i16 = m.mbk == MBK_I16;
  const bool skip = m.mbk == MBK_P_SKIP || m.mbk == MBK_B_SKIP;
  int raster[16][16] = {};
  int dc_raster[16] = {};
  int cdc[2][4] = {};
  int cac[2][4][16] = {};
  m.qpc = fvm::chroma_qp(m.qp, m.cqpo);
  m.cbp = 0;
  if (skip) {
    std::memcpy(m.rec, m.pred, sizeof(m.rec));
  } else {
    code_luma(m, intra, i16, raster, dc_raster);
    code_chroma(m, intra, cdc, cac);
  }
  // Carrier conversion (before the bound)
  m.mbk_out = m.mbk;
  m.pt_out = m.pt;
  if (m.carrier) {
    if (m.mbk == MBK_P_SKIP) {
      m.mbk_out = MBK_P_INTER;
      m.pt_out = PT_16X16;
      m.cbp = 16;
    } else if (m.mbk == MBK_B_SKIP) {
      m.mbk_out = MBK_B_DIRECT;
      m.cbp = 16;
    } else if (!i16 && m.cbp == 0) {
      m.cbp = 16;
    }
  }
  // Coded syntax for the bound
  fvm::MbSyntax syn;
  syn.kind = model_kind(m.mbk_out, m.pt_out);
  syn.i16_pred_mode = m.i16m;
  syn.intra_chroma_pred_mode = m.cim;
  for (int b = 0; b < 16; ++b) {
    syn.prev_intra4x4_pred_mode_flag[b] = ((m.i4c[b] >> 3) & 1) != 0;
    syn.rem_intra4x4_pred_mode[b] = m.i4c[b] & 7;
  }
  syn.part_pred[0] = m.pd[0];
  syn.part_pred[1] = m.pd[1];
  const bool p8 = syn.kind == MbKind::P8x8 || syn.kind == MbKind::B8x8;
  for (int q = 0; q < 4; ++q) {
    if (syn.kind == MbKind::P8x8) {
      syn.sub_mb_type[q] = fvm::P_SUB_8x8;
    } else if (syn.kind == MbKind::B8x8) {
      syn.sub_mb_type[q] = m.pd[q] == PD_DIRECT ? fvm::B_SUB_DIRECT
                           : m.pd[q] == PD_L0   ? fvm::B_SUB_L0_8x8
                           : m.pd[q] == PD_L1   ? fvm::B_SUB_L1_8x8 : fvm::B_SUB_BI_8x8;
    }
  }
  for (int k = 0; k < 4; ++k) {
    for (int l = 0; l < 2; ++l) {
      int e = p8 ? 4 * k : k;
      syn.mvd[l][e] = fvm::Mv(m.mvd[2 * k + l][0], m.mvd[2 * k + l][1]);
    }
  }
  for (int blk = 0; blk < 16; ++blk) fvm::scan4x4(raster[blk], syn.luma[blk]);
  if (i16) {
    fvm::scan4x4(dc_raster, syn.luma_dc);
    for (int blk = 0; blk < 16; ++blk) syn.luma[blk][0] = 0;
  }
  for (int c = 0; c < 2; ++c) {
    for (int i = 0; i < 4; ++i) syn.chroma_dc[c][i] = cdc[c][i];
    for (int b = 0; b < 4; ++b) {
      fvm::scan4x4(cac[c][b], syn.chroma_ac[c][b]);
      syn.chroma_ac[c][b][0] = 0;
    }
  }
  syn.cbp = m.cbp;
  m.bound = fvm::mb_bound_bits(slice_type(m.ft), syn, m.carrier);
  m.pcm = m.bound > fvm::kMbBitsMax;
  // Levels in scan order per coefficient block, and total_coeff
  std::memset(m.lvl, 0, sizeof(m.lvl));
  std::memset(m.nnz, 0, sizeof(m.nnz));
  m.syn = syn;
  if (m.pcm) {
    m.mbk_out = MBK_IPCM;
    m.syn = fvm::MbSyntax();
    m.syn.kind = MbKind::IPCM;
    std::memcpy(m.syn.pcm_y, m.src, 256);
    std::memcpy(m.syn.pcm_cb, m.src + 256, 64);
    std::memcpy(m.syn.pcm_cr, m.src + 320, 64);
    std::memcpy(m.rec, m.src, sizeof(m.rec));
    for (int b = 0; b < NCBLK; ++b) m.nnz[b] = 16;
    return;
  }
  for (int blk = 0; blk < 16; ++blk) {
    for (int i = 0; i < 16; ++i) m.lvl[CB_Y0 + blk][i] = syn.luma[blk][i];
    m.nnz[CB_Y0 + blk] = count_nz(syn.luma[blk], 16);
  }
  if (i16) {
    for (int i = 0; i < 16; ++i) m.lvl[CB_YDC][i] = syn.luma_dc[i];
    m.nnz[CB_YDC] = count_nz(syn.luma_dc, 16);
  }
  for (int c = 0; c < 2; ++c) {
    for (int i = 0; i < 4; ++i) m.lvl[CB_CBDC + c][i] = syn.chroma_dc[c][i];
    m.nnz[CB_CBDC + c] = count_nz(syn.chroma_dc[c], 4);
    for (int b = 0; b < 4; ++b) {
      int cb = (c ? CB_CR0 : CB_CB0) + b;
      for (int i = 0; i < 16; ++i) m.lvl[cb][i] = syn.chroma_ac[c][b][i];
      m.nnz[cb] = count_nz(syn.chroma_ac[c][b], 16);
    }
  }
}

}  // namespace

extern "C" {

// One 4x4 block of fv_tq_blk4: residual (raster), prediction, then levels and reconstruction.
void tqut_blk4_set(int i, int res, int pred) {
  if (i < 0 || i >= 16) return;
  g_blk.res[i] = res;
  g_blk.pred[i] = pred;
}

void tqut_blk4_run(int qp, int intra) {
  int w[16];
  int d[16];
  int r[16];
  fvm::forward4x4(g_blk.res, w);
  fvm::quant4x4(w, g_blk.lvl, qp, intra != 0);
  fvm::dequant4x4(g_blk.lvl, d, qp);
  fvm::inverse4x4(d, r);
  for (int i = 0; i < 16; ++i) g_blk.rec[i] = fvm::clip1(g_blk.pred[i] + r[i]);
}

int tqut_blk4_lvl(int i) { return (i >= 0 && i < 16) ? g_blk.lvl[i] : 0; }
int tqut_blk4_rec(int i) { return (i >= 0 && i < 16) ? g_blk.rec[i] : 0; }

// One MB: samples 0..255 luma raster, 256..319 Cb, 320..383 Cr.
void tqut_mb_clear() { g_mb = Mb(); }
void tqut_mb_src(int i, int v) {
  if (i >= 0 && i < 384) g_mb.src[i] = uint8_t(v);
}
void tqut_mb_pred(int i, int v) {
  if (i >= 0 && i < 384) g_mb.pred[i] = uint8_t(v);
}

void tqut_mb_set(int field, int idx, int v) {
  Mb& m = g_mb;
  switch (field) {
    case F_MBK: m.mbk = v; break;
    case F_PT: m.pt = v; break;
    case F_FT: m.ft = v; break;
    case F_QP: m.qp = v; break;
    case F_CQPO: m.cqpo = v; break;
    case F_I16M: m.i16m = v; break;
    case F_CIM: m.cim = v; break;
    case F_CARRIER: m.carrier = v != 0; break;
    case F_PD: if (idx >= 0 && idx < 4) m.pd[idx] = v; break;
    case F_I4C: if (idx >= 0 && idx < 16) m.i4c[idx] = v; break;
    case F_MVDX: if (idx >= 0 && idx < 8) m.mvd[idx][0] = v; break;
    case F_MVDY: if (idx >= 0 && idx < 8) m.mvd[idx][1] = v; break;
    default: break;
  }
}

// Returns 0, or -1 when the model refuses the MB (a combination the slice type forbids).
int tqut_mb_run() {
  try {
    compute_mb();
  } catch (const std::exception& e) {
    std::printf("tqut_mb_run: model error: %s\n", e.what());
    return -1;
  }
  return 0;
}

int tqut_mb_get(int field, int idx) {
  const Mb& m = g_mb;
  switch (field) {
    case F_MBK_OUT: return m.mbk_out;
    case F_PT_OUT: return m.pt_out;
    case F_CBP: return m.cbp;
    case F_BOUND: return m.bound;
    case F_PCM: return m.pcm ? 1 : 0;
    case F_NNZ: return (idx >= 0 && idx < NCBLK) ? m.nnz[idx] : 0;
    case F_QPC: return m.qpc;
    default: return 0;
  }
}

int tqut_mb_lvl(int blk, int i) {
  return (blk >= 0 && blk < NCBLK && i >= 0 && i < 16) ? g_mb.lvl[blk][i] : 0;
}
int tqut_mb_rec(int i) { return (i >= 0 && i < 384) ? g_mb.rec[i] : 0; }

// Neighbor total_coeff of the MB last run (FV_NNR order: luma rows 0..3, Cb 0..1, Cr 0..1).
void tqut_mb_nbr(int i, int na, int nb) {
  if (i >= 0 && i < 8) {
    g_mb.na[i] = na;
    g_mb.nb[i] = nb;
  }
}

// macroblock_layer of the MB last run, row-staging form, with the neighbors' counts; carrier:
// the MB is its row's actual carrier (mb_qp_delta left out). Returns the number of bits, 0 for
// a skipped MB, -1 when the model cannot code it.
int tqut_mb_code(int ft, int avail_a, int avail_b, int carrier) {
  Mb& m = g_mb;
  m.bits.clear();
  m.winfo = fvm::MbWriteInfo();
  if (m.syn.kind == MbKind::PSkip || m.syn.kind == MbKind::BSkip) return 0;
  fvm::NzNeighbors nb;
  nb.avail_a = avail_a != 0;
  nb.avail_b = avail_b != 0;
  for (int i = 0; i < 4; ++i) {
    nb.luma_a[i] = uint8_t(m.na[i]);
    nb.luma_b[i] = uint8_t(m.nb[i]);
  }
  for (int i = 0; i < 2; ++i) {
    nb.cb_a[i] = uint8_t(m.na[4 + i]);
    nb.cr_a[i] = uint8_t(m.na[6 + i]);
    nb.cb_b[i] = uint8_t(m.nb[4 + i]);
    nb.cr_b[i] = uint8_t(m.nb[6 + i]);
  }
  fvm::MbWriteOptions opt;
  opt.pcm_align = false;
  opt.omit_qp_delta = carrier != 0;
  fvm::NzCounts out;
  try {
    if (!fvm::write_macroblock_ex(m.bits, slice_type(ft), m.syn, nb, &out, opt, &m.winfo)) {
      return -1;
    }
  } catch (const std::exception& e) {
    std::printf("tqut_mb_code: model error: %s\n", e.what());
    return -1;
  }
  return int(m.bits.bit_count());
}

int tqut_mb_code_bit(int i) {
  return (i >= 0 && size_t(i) < g_mb.bits.bit_count()) ? g_mb.bits.bit(size_t(i)) : -1;
}

// Insertion points of the coded MB: 0 mb_qp_delta offset (-1 without mb_qp_delta), 1 I_PCM
// alignment point (-1 for other kinds).
int tqut_mb_code_info(int what) {
  const fvm::MbWriteInfo& w = g_mb.winfo;
  if (what == 0) return w.has_qp_delta ? int(w.qp_delta_pos) : -1;
  if (what == 1) return w.is_pcm ? int(w.pcm_align_pos) : -1;
  return -1;
}

}  // extern "C"
