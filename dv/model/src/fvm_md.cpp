// Fulmar-VENC reference model: mode decision, transform and quantization, reconstruction,
// carrier conversion and the I_PCM bound of one MB (doc/algorithms-coding.rst).
#include "fvm_md.h"

#include <cstdlib>
#include <cstring>
#include <stdexcept>

#include "fvm_intra.h"
#include "fvm_mc.h"
#include "fvm_transform.h"

namespace fvm {

namespace {

constexpr int kNotCand = kCostMax + 1;

struct MbPixels {
  uint8_t y[256];
  uint8_t cb[64];
  uint8_t cr[64];
};

void fetch_src(const FrameState& fs, int mbx, int mby, MbPixels& s) {
  for (int j = 0; j < 16; ++j) {
    for (int i = 0; i < 16; ++i) s.y[16 * j + i] = fs.src->y.at(16 * mbx + i, 16 * mby + j);
  }
  for (int j = 0; j < 8; ++j) {
    for (int i = 0; i < 8; ++i) {
      s.cb[8 * j + i] = fs.src->cb.at(8 * mbx + i, 8 * mby + j);
      s.cr[8 * j + i] = fs.src->cr.at(8 * mbx + i, 8 * mby + j);
    }
  }
}

// Motion of a candidate per 4x4 block (raster x4 + 4 y4) and list.
struct Motion {
  int ref[2][16];
  Mv mv[2][16];
  Motion() {
    for (int l = 0; l < 2; ++l) {
      for (int b = 0; b < 16; ++b) {
        ref[l][b] = -1;
        mv[l][b] = Mv();
      }
    }
  }
  void set(int px4, int py4, int w4, int h4, int list, int r, Mv m) {
    for (int y = py4; y < py4 + h4; ++y) {
      for (int x = px4; x < px4 + w4; ++x) {
        ref[list][x + 4 * y] = r;
        mv[list][x + 4 * y] = r >= 0 ? m : Mv();
      }
    }
  }
};

// Inter prediction of the MB from per-quadrant motion (all motion is at 8x8 granularity).
void predict_inter(const FrameState& fs, int mbx, int mby, const Motion& m, MbPixels& p) {
  for (int q = 0; q < 4; ++q) {
    int b = 2 * (q & 1) + 4 * 2 * (q >> 1);
    bool use[2] = {m.ref[0][b] >= 0, m.ref[1][b] >= 0};
    if (!use[0] && !use[1]) continue;   // quadrant without motion: left unpredicted
    Mv mv[2] = {m.mv[0][b], m.mv[1][b]};
    mc_partition(fs.ref[0], fs.ref[1], use, mv, 16 * mbx + 8 * (q & 1), 16 * mby + 8 * (q >> 1),
                 8, 8, p.y, p.cb, p.cr);
  }
}

// One partition of a candidate, in mbPartIdx order.
struct CandPart {
  int px4, py4, w4, h4;
  bool use[2];
  Mv mv[2];
  bool direct;      // derived motion: no mvd
  int ref[2];       // reference indices of derived motion (-1 unused)
};

// MVPs and mvds of a candidate's partitions in order, using its own earlier partitions.
// Fills fs.mf_cf for the current MB as it goes. Returns the total se(v) bits of the mvds.
int candidate_mvds(FrameState& fs, int mbx, int mby, const CandPart* parts, int n,
                   Mv mvd[2][4], Motion* motion) {
  uint16_t done = 0;
  int bits = 0;
  for (int k = 0; k < n; ++k) {
    const CandPart& cp = parts[k];
    for (int l = 0; l < 2; ++l) {
      mvd[l][k] = Mv();
      if (cp.direct || !cp.use[l]) continue;
      Mv mvp = predict_mv(fs.mf_cf, mbx, mby, cp.px4, cp.py4, cp.w4, cp.h4, l, 0, done);
      mvd[l][k] = Mv(cp.mv[l].x - mvp.x, cp.mv[l].y - mvp.y);
      bits += len_se(mvd[l][k].x) + len_se(mvd[l][k].y);
    }
    for (int l = 0; l < 2; ++l) {
      int r = cp.direct ? cp.ref[l] : (cp.use[l] ? 0 : -1);
      fs.mf_cf.fill(l, 4 * mbx + cp.px4, 4 * mby + cp.py4, cp.w4, cp.h4, r,
                    r >= 0 ? cp.mv[l] : Mv());
      if (motion) motion->set(cp.px4, cp.py4, cp.w4, cp.h4, l, r, cp.mv[l]);
    }
    for (int y = cp.py4; y < cp.py4 + cp.h4; ++y) {
      for (int x = cp.px4; x < cp.px4 + cp.w4; ++x) done = uint16_t(done | (1u << (x + 4 * y)));
    }
  }
  return bits;
}

// Residual coding of a whole MB.
struct Coded {
  int luma[16][16];        // [luma4x4BlkIdx][raster]
  int dc[16];              // Intra16x16 DC levels, raster bx + 4 by
  int cdc[2][4];           // chroma DC levels, raster
  int cac[2][4][16];       // chroma AC levels [c][blk][raster], position 0 zero
  MbPixels rec;
  int cbp = 0;
};

bool any_nz(const int* v, int n, int from = 0) {
  for (int i = from; i < n; ++i) {
    if (v[i]) return true;
  }
  return false;
}

void code_chroma(const MbPixels& src, const MbPixels& pred, int qpc, bool intra, Coded& c) {
  for (int comp = 0; comp < 2; ++comp) {
    const uint8_t* s = comp ? src.cr : src.cb;
    const uint8_t* p = comp ? pred.cr : pred.cb;
    uint8_t* o = comp ? c.rec.cr : c.rec.cb;
    int w[4][16];
    int dc[4];
    for (int b = 0; b < 4; ++b) {
      int bx = 4 * (b & 1);
      int by = 4 * (b >> 1);
      int res[16];
      for (int j = 0; j < 4; ++j) {
        for (int i = 0; i < 4; ++i) {
          res[4 * j + i] = int(s[8 * (by + j) + bx + i]) - int(p[8 * (by + j) + bx + i]);
        }
      }
      forward4x4(res, w[b]);
      dc[b] = w[b][0];
      quant4x4(w[b], c.cac[comp][b], qpc, intra);
      c.cac[comp][b][0] = 0;
    }
    int t[4];
    forward_chroma_dc(dc, t);
    quant_chroma_dc(t, c.cdc[comp], qpc, intra);
    int dcc[4];
    inverse_chroma_dc(c.cdc[comp], dcc, qpc);
    for (int b = 0; b < 4; ++b) {
      int bx = 4 * (b & 1);
      int by = 4 * (b >> 1);
      int d[16];
      int r[16];
      dequant4x4(c.cac[comp][b], d, qpc);
      d[0] = dcc[b];
      inverse4x4(d, r);
      recon4x4(p + 8 * by + bx, 8, r, o + 8 * by + bx, 8);
    }
  }
  bool ac = false;
  bool dcn = false;
  for (int comp = 0; comp < 2; ++comp) {
    if (any_nz(c.cdc[comp], 4)) dcn = true;
    for (int b = 0; b < 4; ++b) {
      if (any_nz(c.cac[comp][b], 16, 1)) ac = true;
    }
  }
  c.cbp = (c.cbp & 15) | ((ac ? 2 : (dcn ? 1 : 0)) << 4);
}

// Luma of an inter MB (or the skip test): 16 blocks, all positions, inter rounding.
void code_luma4x4_all(const MbPixels& src, const MbPixels& pred, int qp, bool intra, Coded& c) {
  int cbpl = 0;
  for (int blk = 0; blk < 16; ++blk) {
    int bx = 4 * blk_x(blk);
    int by = 4 * blk_y(blk);
    int res[16];
    for (int j = 0; j < 4; ++j) {
      for (int i = 0; i < 4; ++i) {
        res[4 * j + i] = int(src.y[16 * (by + j) + bx + i]) - int(pred.y[16 * (by + j) + bx + i]);
      }
    }
    int rr[16];
    tq4x4(res, qp, intra, c.luma[blk], rr);
    recon4x4(pred.y + 16 * by + bx, 16, rr, c.rec.y + 16 * by + bx, 16);
    if (any_nz(c.luma[blk], 16)) cbpl |= 1 << (blk >> 2);
  }
  c.cbp = (c.cbp & 0x30) | cbpl;
}

void code_i16(const MbPixels& src, const MbPixels& pred, int qp, Coded& c) {
  int w[16][16];
  int dc[16];
  bool ac = false;
  for (int blk = 0; blk < 16; ++blk) {
    int bx4 = blk_x(blk);
    int by4 = blk_y(blk);
    int res[16];
    for (int j = 0; j < 4; ++j) {
      for (int i = 0; i < 4; ++i) {
        int o = 16 * (4 * by4 + j) + 4 * bx4 + i;
        res[4 * j + i] = int(src.y[o]) - int(pred.y[o]);
      }
    }
    forward4x4(res, w[blk]);
    dc[bx4 + 4 * by4] = w[blk][0];
    quant4x4(w[blk], c.luma[blk], qp, true);
    c.luma[blk][0] = 0;
    if (any_nz(c.luma[blk], 16, 1)) ac = true;
  }
  int yd[16];
  forward_luma_dc(dc, yd);
  quant_luma_dc(yd, c.dc, qp, true);
  int dcy[16];
  inverse_luma_dc(c.dc, dcy, qp);
  for (int blk = 0; blk < 16; ++blk) {
    int bx4 = blk_x(blk);
    int by4 = blk_y(blk);
    int d[16];
    int r[16];
    dequant4x4(c.luma[blk], d, qp);
    d[0] = dcy[bx4 + 4 * by4];
    inverse4x4(d, r);
    int o = 16 * 4 * by4 + 4 * bx4;
    recon4x4(pred.y + o, 16, r, c.rec.y + o, 16);
  }
  c.cbp = (c.cbp & 0x30) | (ac ? 15 : 0);
}

bool skip_test(const MbPixels& src, const MbPixels& pred, int qp, int qpc) {
  Coded c;
  code_luma4x4_all(src, pred, qp, false, c);
  for (int blk = 0; blk < 16; ++blk) {
    if (any_nz(c.luma[blk], 16)) return false;
  }
  code_chroma(src, pred, qpc, false, c);
  return (c.cbp >> 4) == 0;
}

void fill_residual_syntax(const Coded& c, bool i16, MbSyntax& s) {
  for (int blk = 0; blk < 16; ++blk) scan4x4(c.luma[blk], s.luma[blk]);
  if (i16) {
    scan4x4(c.dc, s.luma_dc);
    for (int blk = 0; blk < 16; ++blk) s.luma[blk][0] = 0;
  }
  for (int comp = 0; comp < 2; ++comp) {
    for (int i = 0; i < 4; ++i) s.chroma_dc[comp][i] = c.cdc[comp][i];
    for (int b = 0; b < 4; ++b) {
      scan4x4(c.cac[comp][b], s.chroma_ac[comp][b]);
      s.chroma_ac[comp][b][0] = 0;
    }
  }
  s.cbp = c.cbp;
}

int lr_sat(int64_t d, int qp, int bits) { return sat_cost(d + lr_cost(qp, bits)); }

// Exact bits of one residual block with coeff_token replaced by its longest code over nC.
int bound_block(const int* coeffs, int max_num, bool chroma_dc) {
  BitWriter bw;
  bool ok = true;
  int tc = write_residual_block(bw, coeffs, max_num, chroma_dc ? -1 : 0, &ok);
  int bits = int(bw.bit_count());
  if (chroma_dc) return bits;
  int t1 = 0;
  for (int i = max_num - 1; i >= 0 && t1 < 3; --i) {
    if (coeffs[i] == 0) continue;
    if (coeffs[i] == 1 || coeffs[i] == -1) {
      ++t1;
    } else {
      break;
    }
  }
  int len = 0;
  int code = 0;
  coeff_token_code(0, tc, t1, &len, &code);
  return bits - len + coeff_token_max_len(tc, t1);
}

}  // namespace

int satd4(const int d[16]) {
  int t[16];
  for (int y = 0; y < 4; ++y) {
    const int* r = d + 4 * y;
    t[4 * y + 0] = r[0] + r[1] + r[2] + r[3];
    t[4 * y + 1] = r[0] + r[1] - r[2] - r[3];
    t[4 * y + 2] = r[0] - r[1] - r[2] + r[3];
    t[4 * y + 3] = r[0] - r[1] + r[2] - r[3];
  }
  int s = 0;
  for (int x = 0; x < 4; ++x) {
    int a = t[x], b = t[4 + x], c = t[8 + x], e = t[12 + x];
    int v[4] = {a + b + c + e, a + b - c - e, a - b - c + e, a - b + c - e};
    for (int k = 0; k < 4; ++k) s += v[k] < 0 ? -v[k] : v[k];
  }
  return (s + 1) >> 1;
}

int satd_area(const uint8_t* src, const uint8_t* pred, int x, int y, int w, int h) {
  int s = 0;
  for (int by = y; by < y + h; by += 4) {
    for (int bx = x; bx < x + w; bx += 4) {
      int d[16];
      for (int j = 0; j < 4; ++j) {
        for (int i = 0; i < 4; ++i) {
          d[4 * j + i] = int(src[16 * (by + j) + bx + i]) - int(pred[16 * (by + j) + bx + i]);
        }
      }
      s += satd4(d);
    }
  }
  return s;
}

static int satd_chroma8(const uint8_t* src, const uint8_t* pred) {
  int s = 0;
  for (int b = 0; b < 4; ++b) {
    int bx = 4 * (b & 1);
    int by = 4 * (b >> 1);
    int d[16];
    for (int j = 0; j < 4; ++j) {
      for (int i = 0; i < 4; ++i) {
        d[4 * j + i] = int(src[8 * (by + j) + bx + i]) - int(pred[8 * (by + j) + bx + i]);
      }
    }
    s += satd4(d);
  }
  return s;
}

void tq4x4(const int res[16], int qp, bool intra, int level[16], int recon_res[16]) {
  int w[16];
  forward4x4(res, w);
  quant4x4(w, level, qp, intra);
  int d[16];
  dequant4x4(level, d, qp);
  inverse4x4(d, recon_res);
}

bool mc_reachable(const FrameState& fs, int list, int mbx, int mby, Mv mv) {
  bool bf = fs.st == SliceType::B;
  const EncConfig::Belt& bt = fs.cfg->belt(bf);
  int ix = mv.x >> 2;
  int iy = mv.y >> 2;
  int y0 = 16 * mby;
  int btop = fs.row_bt[list][size_t(mby)];
  int vmax = level_vmax(fs.level_idc);
  (void)mbx;
  return ix >= -16 * bt.k + 2 && ix <= 16 * bt.k - 3 && iy >= btop - y0 + 2 &&
         iy <= btop + bt.rows - y0 - 19 && mv.x >= -8192 && mv.x <= 8191 && mv.y >= -4 * vmax &&
         mv.y <= 4 * vmax - 1;
}

MbAvail mb_avail(const FrameState& fs, int mbx, int mby) {
  MbAvail a;
  int s = fs.mb_slice[size_t(mby) * fs.wmb + mbx];
  a.a = mbx > 0;
  a.b = mby > 0 && fs.mb_slice[size_t(mby - 1) * fs.wmb + mbx] == s;
  a.c = a.b && mbx < fs.wmb - 1;
  a.d = a.b && mbx > 0;
  return a;
}

int mb_bound_bits(SliceType st, const MbSyntax& mb, bool carrier) {
  if (mb.kind == MbKind::PSkip || mb.kind == MbKind::BSkip) return 0;
  int bits = len_ue(uint32_t(mb_type_code(st, mb)));
  if (mb.kind == MbKind::IPCM) return bits + 3072;
  bool intra = mb.kind == MbKind::I4x4 || mb.kind == MbKind::I16x16;
  bool i16 = mb.kind == MbKind::I16x16;
  if (mb.kind == MbKind::P8x8 || mb.kind == MbKind::B8x8) {
    for (int i = 0; i < 4; ++i) {
      bits += len_ue(uint32_t(mb.sub_mb_type[i]));
      SubMbInfo si = sub_mb_info(st, mb.sub_mb_type[i]);
      for (int l = 0; l < 2; ++l) {
        bool use = si.pred != PRED_DIRECT && (si.pred == PRED_BI || si.pred == l);
        if (use) bits += len_se(mb.mvd[l][4 * i].x) + len_se(mb.mvd[l][4 * i].y);
      }
    }
  } else if (mb.kind == MbKind::I4x4) {
    for (int b = 0; b < 16; ++b) bits += mb.prev_intra4x4_pred_mode_flag[b] ? 1 : 4;
    bits += len_ue(uint32_t(mb.intra_chroma_pred_mode));
  } else if (i16) {
    bits += len_ue(uint32_t(mb.intra_chroma_pred_mode));
  } else if (mb.kind != MbKind::BDirect16x16) {
    int np = (mb.kind == MbKind::P16x16 || mb.kind == MbKind::B16x16) ? 1 : 2;
    for (int p = 0; p < np; ++p) {
      int pd = (st == SliceType::P) ? PRED_L0 : mb.part_pred[p];
      for (int l = 0; l < 2; ++l) {
        if (pd == PRED_BI || pd == l) bits += len_se(mb.mvd[l][p].x) + len_se(mb.mvd[l][p].y);
      }
    }
  }
  if (!i16) bits += len_ue(uint32_t(cbp_to_code(mb.cbp, intra)));
  int cl = mb.cbp & 15;
  int cc = (mb.cbp >> 4) & 3;
  if (cl == 0 && cc == 0 && !i16) return bits;
  bits += carrier ? 11 : 1;
  if (i16) bits += bound_block(mb.luma_dc, 16, false);
  for (int blk = 0; blk < 16; ++blk) {
    if (!(cl & (1 << (blk >> 2)))) continue;
    if (i16) {
      bits += bound_block(&mb.luma[blk][1], 15, false);
    } else {
      bits += bound_block(mb.luma[blk], 16, false);
    }
  }
  if (cc) {
    for (int c = 0; c < 2; ++c) bits += bound_block(mb.chroma_dc[c], 4, true);
  }
  if (cc == 2) {
    for (int c = 0; c < 2; ++c) {
      for (int b = 0; b < 4; ++b) bits += bound_block(&mb.chroma_ac[c][b][1], 15, false);
    }
  }
  return bits;
}

MbDecision code_mb(FrameState& fs, int mbx, int mby, int pos, int qp, bool carrier) {
  MbDecision dec;
  dec.mbx = mbx;
  dec.mby = mby;
  dec.pos = pos;
  dec.qp = qp;
  const SliceType st = fs.st;
  const int qpc = chroma_qp(qp, fs.cqpo);
  const MbAvail av = mb_avail(fs, mbx, mby);
  const int slice = fs.mb_slice[size_t(mby) * fs.wmb + mbx];
  fs.mf_me.slice(mbx, mby) = slice;
  fs.mf_cf.slice(mbx, mby) = slice;
  MbPixels src;
  fetch_src(fs, mbx, mby, src);
  const int x0 = 16 * mbx;
  const int y0 = 16 * mby;

  // Candidate bookkeeping.
  MbKind best_kind = MbKind::I16x16;
  int best_j = kNotCand;
  Motion best_motion;
  Mv best_mvd[2][4];
  int best_pred[2] = {0, 0};
  int best_sub[4] = {0, 0, 0, 0};
  MbPixels best_pred_px;
  bool have_best = false;
  for (int i = 0; i < 5; ++i) dec.j_inter[i] = kNotCand;
  dec.j_i16 = kNotCand;
  dec.j_i4 = kNotCand;

  auto offer = [&](MbKind k, int j, const Motion& m, Mv mvd[2][4], const int pd[2],
                   const int sub[4], const MbPixels& pred) {
    if (have_best && !(j < best_j)) return;
    have_best = true;
    best_kind = k;
    best_j = j;
    best_motion = m;
    for (int l = 0; l < 2; ++l) {
      for (int p = 0; p < 4; ++p) best_mvd[l][p] = mvd[l][p];
    }
    best_pred[0] = pd[0];
    best_pred[1] = pd[1];
    for (int i = 0; i < 4; ++i) best_sub[i] = sub[i];
    best_pred_px = pred;
  };

  bool skipped = false;
  Motion skip_motion;
  MbPixels skip_pred;
  DirectMotion direct;
  bool direct_ok = false;

  if (st != SliceType::I) {
    // Motion search with the 16x16 predictors from ME-final data.
    MeInput mi;
    mi.cfg = fs.cfg;
    mi.bframe = st == SliceType::B;
    mi.mbx = mbx;
    mi.mby = mby;
    mi.width = 16 * fs.wmb;
    mi.height = 16 * fs.hmb;
    mi.qp = qp;
    mi.level_idc = fs.level_idc;
    mi.cur = src.y;
    mi.fme_on = fs.fme_on;
    int nl = mi.bframe ? 2 : 1;
    for (int l = 0; l < nl; ++l) {
      mi.ref[l] = &fs.ref[l]->y;
      mi.ref6[l] = fs.ref6[l];
      mi.pmv[l] = predict_mv(fs.mf_me, mbx, mby, 0, 0, 4, 4, l, 0, 0);
      mi.bt[l] = fs.row_bt[l][size_t(mby)];
      dec.pmv[l] = mi.pmv[l];
    }
    dec.me = motion_search(mi);

    // Skip / direct.
    if (st == SliceType::P) {
      Mv smv = predict_pskip(fs.mf_cf, mbx, mby);
      dec.skip_mv = smv;
      if (mc_reachable(fs, 0, mbx, mby, smv)) {
        dec.skip_candidate = true;
        skip_motion.set(0, 0, 4, 4, 0, 0, smv);
        predict_inter(fs, mbx, mby, skip_motion, skip_pred);
        dec.skip_pass = skip_test(src, skip_pred, qp, qpc);
        skipped = dec.skip_pass;
      }
    } else {
      direct = direct_spatial(fs.mf_cf, mbx, mby, fs.col[size_t(mby) * fs.wmb + mbx]);
      direct_ok = true;
      for (int l = 0; l < 2; ++l) {
        if (direct.ref_idx[l] < 0) continue;
        for (int q = 0; q < 4; ++q) {
          if (!mc_reachable(fs, l, mbx, mby, direct.mv[l][q])) direct_ok = false;
        }
      }
      if (direct_ok) {
        for (int q = 0; q < 4; ++q) {
          for (int l = 0; l < 2; ++l) {
            skip_motion.set(2 * (q & 1), 2 * (q >> 1), 2, 2, l, direct.ref_idx[l], direct.mv[l][q]);
          }
        }
        predict_inter(fs, mbx, mby, skip_motion, skip_pred);
        dec.skip_candidate = true;
        dec.skip_pass = skip_test(src, skip_pred, qp, qpc);
        skipped = dec.skip_pass;
      }
    }

    if (!skipped) {
      const int zero_pd[2] = {0, 0};
      const int zero_sub[4] = {0, 0, 0, 0};
      Mv mvd[2][4];
      if (st == SliceType::B && direct_ok) {
        CandPart cp[4];
        for (int q = 0; q < 4; ++q) {
          cp[q] = CandPart{2 * (q & 1), 2 * (q >> 1), 2, 2, {false, false},
                           {direct.mv[0][q], direct.mv[1][q]}, true,
                           {direct.ref_idx[0], direct.ref_idx[1]}};
        }
        Motion m;
        candidate_mvds(fs, mbx, mby, cp, 4, mvd, &m);
        int j = lr_sat(satd_area(src.y, skip_pred.y, 0, 0, 16, 16), qp, len_ue(0));
        dec.j_inter[4] = j;
        offer(MbKind::BDirect16x16, j, m, mvd, zero_pd, zero_sub, skip_pred);
      }
      for (int pt = 0; pt < 4; ++pt) {
        if (pt != dec.me.types[0] && pt != dec.me.types[1]) continue;
        int np = pidx_count(pt);
        if (pt == 3 && st == SliceType::B) {
          // B_8x8 quadrant by quadrant: direct or the searched 8x8 motion.
          Motion m;
          int jsum = 0;
          int sub[4];
          uint16_t done = 0;
          MbPixels pred;
          for (int q = 0; q < 4; ++q) {
            const MePart& mp = dec.me.part[pidx_first(3) + q];
            int px4 = 2 * (q & 1);
            int py4 = 2 * (q >> 1);
            // Search choice.
            Motion ms;
            int r0 = (mp.pd == 0 || mp.pd == 2) ? 0 : -1;
            int r1 = (mp.pd == 1 || mp.pd == 2) ? 0 : -1;
            ms.set(px4, py4, 2, 2, 0, r0, mp.mv[0]);
            ms.set(px4, py4, 2, 2, 1, r1, mp.mv[1]);
            MbPixels ps;
            predict_inter(fs, mbx, mby, ms, ps);
            int bits = len_ue(uint32_t(1 + mp.pd));
            Mv qmvd[2];
            for (int l = 0; l < 2; ++l) {
              qmvd[l] = Mv();
              if ((l == 0 ? r0 : r1) < 0) continue;
              Mv mvp = predict_mv(fs.mf_cf, mbx, mby, px4, py4, 2, 2, l, 0, done);
              qmvd[l] = Mv(mp.mv[l].x - mvp.x, mp.mv[l].y - mvp.y);
              bits += len_se(qmvd[l].x) + len_se(qmvd[l].y);
            }
            int js = lr_sat(satd_area(src.y, ps.y, 8 * (q & 1), 8 * (q >> 1), 8, 8), qp, bits);
            bool use_direct = false;
            if (direct_ok) {
              int jd = lr_sat(satd_area(src.y, skip_pred.y, 8 * (q & 1), 8 * (q >> 1), 8, 8), qp,
                              len_ue(0));
              if (jd <= js) {
                use_direct = true;
                js = jd;
              }
            }
            jsum = sat_cost(int64_t(jsum) + js);
            const MbPixels& pp = use_direct ? skip_pred : ps;
            for (int j = 0; j < 8; ++j) {
              for (int i = 0; i < 8; ++i) {
                int o = 16 * (8 * (q >> 1) + j) + 8 * (q & 1) + i;
                pred.y[o] = pp.y[o];
              }
            }
            for (int j = 0; j < 4; ++j) {
              for (int i = 0; i < 4; ++i) {
                int o = 8 * (4 * (q >> 1) + j) + 4 * (q & 1) + i;
                pred.cb[o] = pp.cb[o];
                pred.cr[o] = pp.cr[o];
              }
            }
            for (int l = 0; l < 2; ++l) {
              int r = use_direct ? direct.ref_idx[l] : (l == 0 ? r0 : r1);
              Mv v = use_direct ? direct.mv[l][q] : mp.mv[l];
              fs.mf_cf.fill(l, 4 * mbx + px4, 4 * mby + py4, 2, 2, r, r >= 0 ? v : Mv());
              m.set(px4, py4, 2, 2, l, r, v);
              mvd[l][q] = use_direct ? Mv() : qmvd[l];
            }
            sub[q] = use_direct ? 0 : 1 + mp.pd;
            for (int y = py4; y < py4 + 2; ++y) {
              for (int x = px4; x < px4 + 2; ++x) done = uint16_t(done | (1u << (x + 4 * y)));
            }
          }
          int j = lr_sat(jsum, qp, len_ue(22));
          dec.j_inter[3] = j;
          offer(MbKind::B8x8, j, m, mvd, zero_pd, sub, pred);
          continue;
        }
        CandPart cp[4];
        int pd[2] = {0, 0};
        for (int k = 0; k < np; ++k) {
          int p = pidx_first(pt) + k;
          const MePart& mp = dec.me.part[p];
          const PartGeom& g = kPidxGeom[p];
          bool u0 = st == SliceType::P || mp.pd == 0 || mp.pd == 2;
          bool u1 = st == SliceType::B && (mp.pd == 1 || mp.pd == 2);
          cp[k] = CandPart{g.x / 4, g.y / 4, g.w / 4, g.h / 4, {u0, u1}, {mp.mv[0], mp.mv[1]},
                           false, {-1, -1}};
          if (k < 2) pd[k] = st == SliceType::P ? 0 : mp.pd;
        }
        Motion m;
        int bits = candidate_mvds(fs, mbx, mby, cp, np, mvd, &m);
        MbPixels pred;
        predict_inter(fs, mbx, mby, m, pred);
        MbKind kind;
        MbSyntax tmp;
        if (st == SliceType::P) {
          static const MbKind pk[4] = {MbKind::P16x16, MbKind::P16x8, MbKind::P8x16, MbKind::P8x8};
          kind = pk[pt];
        } else {
          static const MbKind bk[3] = {MbKind::B16x16, MbKind::B16x8, MbKind::B8x16};
          kind = bk[pt];
        }
        tmp.kind = kind;
        tmp.part_pred[0] = pd[0];
        tmp.part_pred[1] = pd[1];
        bits += len_ue(uint32_t(mb_type_code(st, tmp)));
        if (kind == MbKind::P8x8) bits += 4 * len_ue(0);
        int j = lr_sat(satd_area(src.y, pred.y, 0, 0, 16, 16), qp, bits);
        dec.j_inter[pt] = j;
        offer(kind, j, m, mvd, pd, zero_sub, pred);
      }
    }
  }

  // Intra candidates.
  Coded i4coded{};
  int i4_modes[16] = {};
  int i4_pred_modes[16] = {};
  MbPixels i4pred;
  int cim = 0;
  if (!skipped) {
    const int zero_pd[2] = {0, 0};
    const int zero_sub[4] = {0, 0, 0, 0};
    Mv zmvd[2][4];
    Motion none;
    // Intra16x16.
    Intra16Nbr n16 = gather_intra16(fs.rec->y, x0, y0, av.a, av.b, av.d);
    int m16 = -1;
    int d16 = 0;
    MbPixels p16;
    for (int m = 0; m < 4; ++m) {
      if (!intra16_mode_allowed(m, n16)) continue;
      uint8_t pr[256];
      predict_intra16(m, n16, pr);
      int d = satd_area(src.y, pr, 0, 0, 16, 16);
      if (m16 < 0 || d < d16) {
        m16 = m;
        d16 = d;
        std::memcpy(p16.y, pr, 256);
      }
    }
    int mbt16 = (st == SliceType::I ? 1 : (st == SliceType::P ? 6 : 24)) + m16;
    dec.j_i16 = lr_sat(d16, qp, len_ue(uint32_t(mbt16)));
    dec.i16_mode = m16;
    // Chroma intra mode.
    ChromaNbr ncb = gather_chroma(fs.rec->cb, 8 * mbx, 8 * mby, av.a, av.b, av.d);
    ChromaNbr ncr = gather_chroma(fs.rec->cr, 8 * mbx, 8 * mby, av.a, av.b, av.d);
    int jc_best = 0;
    MbPixels pc;
    cim = -1;
    for (int m = 0; m < 4; ++m) {
      if (!chroma_mode_allowed(m, ncb)) continue;
      uint8_t pb[64];
      uint8_t pr[64];
      predict_chroma(m, ncb, pb);
      predict_chroma(m, ncr, pr);
      int jc = lr_sat(int64_t(satd_chroma8(src.cb, pb)) + satd_chroma8(src.cr, pr), qp,
                      len_ue(uint32_t(m)));
      if (cim < 0 || jc < jc_best) {
        cim = m;
        jc_best = jc;
        std::memcpy(pc.cb, pb, 64);
        std::memcpy(pc.cr, pr, 64);
      }
    }
    dec.chroma_mode = cim;
    std::memcpy(p16.cb, pc.cb, 64);
    std::memcpy(p16.cr, pc.cr, 64);
    offer(MbKind::I16x16, dec.j_i16, none, zmvd, zero_pd, zero_sub, p16);

    // Intra4x4: the serial loop over luma4x4BlkIdx with reconstructed-edge forwarding.
    int64_t j4sum = 0;
    for (int blk = 0; blk < 16; ++blk) {
      int bx4 = blk_x(blk);
      int by4 = blk_y(blk);
      bool l, t, tl, tr;
      intra4x4_block_avail(blk, av.a, av.b, av.c, av.d, &l, &t, &tl, &tr);
      Intra4x4Nbr nb = gather_intra4x4(fs.rec->y, x0 + 4 * bx4, y0 + 4 * by4, l, t, tl, tr);
      // Predicted mode from the left and top 4x4 blocks.
      bool aa, ab;
      int ma, mb;
      if (bx4 > 0) {
        aa = true;
        ma = i4_modes[blk_index(bx4 - 1, by4)];
      } else {
        aa = av.a;
        ma = aa ? fs.i4mode[size_t(4 * mby + by4) * (4 * fs.wmb) + 4 * mbx - 1] : -1;
      }
      if (by4 > 0) {
        ab = true;
        mb = i4_modes[blk_index(bx4, by4 - 1)];
      } else {
        ab = av.b;
        mb = ab ? fs.i4mode[size_t(4 * mby - 1) * (4 * fs.wmb) + 4 * mbx + bx4] : -1;
      }
      int pm = predict_intra4x4_mode(aa, ma, ab, mb);
      i4_pred_modes[blk] = pm;
      int bm = -1;
      int bj = 0;
      uint8_t bpred[16];
      for (int m = 0; m < 9; ++m) {
        if (!intra4x4_mode_allowed(m, nb)) continue;
        uint8_t pr[16];
        predict_intra4x4(m, nb, pr);
        int d[16];
        for (int j = 0; j < 4; ++j) {
          for (int i = 0; i < 4; ++i) {
            d[4 * j + i] = int(src.y[16 * (4 * by4 + j) + 4 * bx4 + i]) - int(pr[4 * j + i]);
          }
        }
        int jm = lr_sat(satd4(d), qp, m == pm ? 1 : 4);
        if (bm < 0 || jm < bj) {
          bm = m;
          bj = jm;
          std::memcpy(bpred, pr, 16);
        }
      }
      i4_modes[blk] = bm;
      j4sum += bj;
      int res[16];
      for (int j = 0; j < 4; ++j) {
        for (int i = 0; i < 4; ++i) {
          res[4 * j + i] = int(src.y[16 * (4 * by4 + j) + 4 * bx4 + i]) - int(bpred[4 * j + i]);
          i4pred.y[16 * (4 * by4 + j) + 4 * bx4 + i] = bpred[4 * j + i];
        }
      }
      int rr[16];
      tq4x4(res, qp, true, i4coded.luma[blk], rr);
      uint8_t* o = &fs.rec->y.at(x0 + 4 * bx4, y0 + 4 * by4);
      recon4x4(bpred, 4, rr, o, fs.rec->y.width);
      for (int j = 0; j < 4; ++j) {
        for (int i = 0; i < 4; ++i) {
          i4coded.rec.y[16 * (4 * by4 + j) + 4 * bx4 + i] = o[j * fs.rec->y.width + i];
        }
      }
    }
    int mbt4 = st == SliceType::I ? 0 : (st == SliceType::P ? 5 : 23);
    dec.j_i4 = lr_sat(sat_cost(j4sum), qp, len_ue(uint32_t(mbt4)));
    for (int i = 0; i < 16; ++i) dec.i4_modes[i] = i4_modes[i];
    std::memcpy(i4pred.cb, pc.cb, 64);
    std::memcpy(i4pred.cr, pc.cr, 64);
    offer(MbKind::I4x4, dec.j_i4, none, zmvd, zero_pd, zero_sub, i4pred);
  }

  // Reconstruction of the winner.
  MbSyntax& s = dec.syn;
  Coded c{};
  Motion final_motion;
  if (skipped) {
    dec.decided = st == SliceType::P ? MbKind::PSkip : MbKind::BSkip;
    final_motion = skip_motion;
    c.rec = skip_pred;
    c.cbp = 0;
  } else {
    dec.decided = best_kind;
    final_motion = best_motion;
    bool intra = best_kind == MbKind::I4x4 || best_kind == MbKind::I16x16;
    if (best_kind == MbKind::I16x16) {
      code_i16(src, best_pred_px, qp, c);
      code_chroma(src, best_pred_px, qpc, true, c);
    } else if (best_kind == MbKind::I4x4) {
      c = i4coded;
      int cbpl = 0;
      for (int blk = 0; blk < 16; ++blk) {
        if (any_nz(c.luma[blk], 16)) cbpl |= 1 << (blk >> 2);
      }
      c.cbp = cbpl;
      code_chroma(src, best_pred_px, qpc, true, c);
    } else {
      code_luma4x4_all(src, best_pred_px, qp, false, c);
      code_chroma(src, best_pred_px, qpc, false, c);
    }
    (void)intra;
  }
  dec.kind = dec.decided;
  s.kind = dec.decided;
  if (!skipped) {
    bool i16 = best_kind == MbKind::I16x16;
    fill_residual_syntax(c, i16, s);
    s.i16_pred_mode = dec.i16_mode;
    s.intra_chroma_pred_mode = cim < 0 ? 0 : cim;
    if (best_kind == MbKind::I4x4) {
      for (int b = 0; b < 16; ++b) {
        encode_intra4x4_mode(i4_modes[b], i4_pred_modes[b], &s.prev_intra4x4_pred_mode_flag[b],
                             &s.rem_intra4x4_pred_mode[b]);
      }
    }
    s.part_pred[0] = best_pred[0];
    s.part_pred[1] = best_pred[1];
    for (int i = 0; i < 4; ++i) {
      s.sub_mb_type[i] = best_sub[i];
      for (int l = 0; l < 2; ++l) {
        if (best_kind == MbKind::P8x8 || best_kind == MbKind::B8x8) {
          s.mvd[l][4 * i] = best_mvd[l][i];
        } else {
          s.mvd[l][i] = best_mvd[l][i];
        }
      }
    }
  }

  // Carrier conversion.
  if (carrier) {
    if (dec.kind == MbKind::PSkip) {
      Mv mvp = predict_mv(fs.mf_cf, mbx, mby, 0, 0, 4, 4, 0, 0, 0);
      s.kind = MbKind::P16x16;
      s.mvd[0][0] = Mv(dec.skip_mv.x - mvp.x, dec.skip_mv.y - mvp.y);
      s.cbp = 16;
    } else if (dec.kind == MbKind::BSkip) {
      s.kind = MbKind::BDirect16x16;
      s.cbp = 16;
    } else if (dec.kind != MbKind::I16x16 && s.cbp == 0) {
      s.cbp = 16;
    }
    dec.kind = s.kind;
  }

  // I_PCM bound.
  dec.bound_bits = mb_bound_bits(st, s, carrier);
  if (dec.bound_bits > kMbBitsMax) {
    dec.pcm_fallback = true;
    dec.kind = MbKind::IPCM;
    MbSyntax pcm;
    pcm.kind = MbKind::IPCM;
    std::memcpy(pcm.pcm_y, src.y, 256);
    std::memcpy(pcm.pcm_cb, src.cb, 64);
    std::memcpy(pcm.pcm_cr, src.cr, 64);
    s = pcm;
    std::memcpy(c.rec.y, src.y, 256);
    std::memcpy(c.rec.cb, src.cb, 64);
    std::memcpy(c.rec.cr, src.cr, 64);
  }
  dec.carrier = carrier && !dec.pcm_fallback;

  // Coded bits of the MB (row staging form).
  NzNeighbors nbz = gather_nz(fs.nz, mbx, mby, av.a, av.b);
  if (dec.kind == MbKind::PSkip || dec.kind == MbKind::BSkip) {
    dec.mb_type = -1;
    dec.size_bits = 0;
  } else {
    MbWriteOptions opt;
    opt.pcm_align = false;
    opt.omit_qp_delta = dec.carrier;
    dec.mb_type = mb_type_code(st, s);
    bool ok = write_macroblock_ex(dec.bits, st, s, nbz, &dec.nzc, opt, &dec.winfo);
    if (!ok) throw std::logic_error("code_mb: level outside the CAVLC range");
    dec.size_bits = int(dec.bits.bit_count());
    // The bound never undercounts: exact elements plus the longest coeff_token per block.
    if (dec.kind != MbKind::IPCM && dec.size_bits + (dec.carrier ? 11 : 0) > dec.bound_bits) {
      throw std::logic_error("code_mb: coded size exceeds the I_PCM bound");
    }
  }

  // Write back the reconstruction and the coding-final data.
  for (int j = 0; j < 16; ++j) {
    for (int i = 0; i < 16; ++i) fs.rec->y.at(x0 + i, y0 + j) = c.rec.y[16 * j + i];
  }
  for (int j = 0; j < 8; ++j) {
    for (int i = 0; i < 8; ++i) {
      fs.rec->cb.at(8 * mbx + i, 8 * mby + j) = c.rec.cb[8 * j + i];
      fs.rec->cr.at(8 * mbx + i, 8 * mby + j) = c.rec.cr[8 * j + i];
    }
  }
  bool dec_intra = dec.decided == MbKind::I4x4 || dec.decided == MbKind::I16x16;
  for (int l = 0; l < 2; ++l) {
    for (int b = 0; b < 16; ++b) {
      int r = dec_intra ? -1 : final_motion.ref[l][b];
      Mv v = r >= 0 ? final_motion.mv[l][b] : Mv();
      fs.mf_me.fill(l, 4 * mbx + (b & 3), 4 * mby + (b >> 2), 1, 1, r, v);
      int rc = dec.kind == MbKind::IPCM ? -1 : r;
      fs.mf_cf.fill(l, 4 * mbx + (b & 3), 4 * mby + (b >> 2), 1, 1, rc, rc >= 0 ? v : Mv());
      dec.ref[l][b] = rc;
      dec.mv[l][b] = rc >= 0 ? v : Mv();
    }
  }
  fs.nz.mb[size_t(mby) * fs.wmb + mbx] = dec.nzc;
  for (int b = 0; b < 16; ++b) {
    int x4 = b & 3;
    int y4 = b >> 2;
    int mode = dec.kind == MbKind::I4x4 ? i4_modes[blk_index(x4, y4)] : -1;
    fs.i4mode[size_t(4 * mby + y4) * (4 * fs.wmb) + 4 * mbx + x4] = int8_t(mode);
  }
  return dec;
}

}  // namespace fvm
