// Fulmar-VENC reference model: transforms and quantization.
#include "fvm_transform.h"

#include <cstdlib>

#include "fvm_cavlc.h"
#include "fvm_types.h"

namespace fvm {

const int kQuantMF[6][3] = {
  {13107, 5243, 8066},
  {11916, 4660, 7490},
  {10082, 4194, 6554},
  {9362, 3647, 5825},
  {8192, 3355, 5243},
  {7282, 2893, 4559},
};

const int kDequantV[6][3] = {
  {10, 16, 13},
  {11, 18, 14},
  {13, 20, 16},
  {14, 23, 18},
  {16, 25, 20},
  {18, 29, 23},
};

namespace {

// Position class: 0 both coordinates even, 1 both odd, 2 otherwise.
int pos_class(int pos) {
  int x = pos & 3;
  int y = pos >> 2;
  if ((x & 1) == 0 && (y & 1) == 0) return 0;
  if ((x & 1) == 1 && (y & 1) == 1) return 1;
  return 2;
}

// Magnitude quantization, sign restored, then the level clamp: level_prefix <= 15 (Main
// profile) codes magnitudes up to kLevelClamp at every suffixLength.
int quant_one(int c, int mf, int f, int qbits) {
  int a = std::abs(c);
  int l = int((int64_t(a) * mf + f) >> qbits);
  if (l > kLevelClamp) l = kLevelClamp;
  return c < 0 ? -l : l;
}

// Table 8-15, qPI 30..51.
const int kQpcHigh[22] = {29, 30, 31, 32, 32, 33, 34, 34, 35, 35, 36,
                          36, 37, 37, 37, 38, 38, 38, 39, 39, 39, 39};

}  // namespace

int quant_mf(int qp_rem, int pos) { return kQuantMF[qp_rem][pos_class(pos)]; }
int dequant_v(int qp_rem, int pos) { return kDequantV[qp_rem][pos_class(pos)]; }
int quant_f(int qbits, bool intra) { return (1 << qbits) / (intra ? 3 : 6); }

int chroma_qp(int qpy, int offset) {
  int qpi = clip3(0, 51, qpy + offset);
  return qpi < 30 ? qpi : kQpcHigh[qpi - 30];
}

void forward4x4(const int in[16], int out[16]) {
  int t[16];
  // Rows: t = X Cf^T
  for (int y = 0; y < 4; ++y) {
    const int* r = in + 4 * y;
    int s03 = r[0] + r[3];
    int d03 = r[0] - r[3];
    int s12 = r[1] + r[2];
    int d12 = r[1] - r[2];
    t[4 * y + 0] = s03 + s12;
    t[4 * y + 1] = 2 * d03 + d12;
    t[4 * y + 2] = s03 - s12;
    t[4 * y + 3] = d03 - 2 * d12;
  }
  // Columns: out = Cf t
  for (int x = 0; x < 4; ++x) {
    int s03 = t[x] + t[12 + x];
    int d03 = t[x] - t[12 + x];
    int s12 = t[4 + x] + t[8 + x];
    int d12 = t[4 + x] - t[8 + x];
    out[x] = s03 + s12;
    out[4 + x] = 2 * d03 + d12;
    out[8 + x] = s03 - s12;
    out[12 + x] = d03 - 2 * d12;
  }
}

void quant4x4(const int coef[16], int level[16], int qp, bool intra) {
  int qbits = 15 + qp / 6;
  int rem = qp % 6;
  int f = quant_f(qbits, intra);
  for (int i = 0; i < 16; ++i) level[i] = quant_one(coef[i], quant_mf(rem, i), f, qbits);
}

namespace {

// 4x4 Hadamard H X H with H = [1 1 1 1; 1 1 -1 -1; 1 -1 -1 1; 1 -1 1 -1].
void hadamard4x4(const int in[16], int out[16]) {
  int t[16];
  for (int y = 0; y < 4; ++y) {
    const int* r = in + 4 * y;
    t[4 * y + 0] = r[0] + r[1] + r[2] + r[3];
    t[4 * y + 1] = r[0] + r[1] - r[2] - r[3];
    t[4 * y + 2] = r[0] - r[1] - r[2] + r[3];
    t[4 * y + 3] = r[0] - r[1] + r[2] - r[3];
  }
  for (int x = 0; x < 4; ++x) {
    int a = t[x];
    int b = t[4 + x];
    int c = t[8 + x];
    int d = t[12 + x];
    out[x] = a + b + c + d;
    out[4 + x] = a + b - c - d;
    out[8 + x] = a - b - c + d;
    out[12 + x] = a - b + c - d;
  }
}

}  // namespace

void forward_luma_dc(const int dc[16], int out[16]) {
  int h[16];
  hadamard4x4(dc, h);
  for (int i = 0; i < 16; ++i) out[i] = h[i] >> 1;
}

void quant_luma_dc(const int c[16], int level[16], int qp, bool intra) {
  int qbits = 15 + qp / 6;
  int f2 = 2 * quant_f(qbits, intra);
  int mf = kQuantMF[qp % 6][0];
  for (int i = 0; i < 16; ++i) level[i] = quant_one(c[i], mf, f2, qbits + 1);
}

void forward_chroma_dc(const int dc[4], int out[4]) {
  out[0] = dc[0] + dc[1] + dc[2] + dc[3];
  out[1] = dc[0] - dc[1] + dc[2] - dc[3];
  out[2] = dc[0] + dc[1] - dc[2] - dc[3];
  out[3] = dc[0] - dc[1] - dc[2] + dc[3];
}

void quant_chroma_dc(const int c[4], int level[4], int qp, bool intra) {
  int qbits = 15 + qp / 6;
  int f2 = 2 * quant_f(qbits, intra);
  int mf = kQuantMF[qp % 6][0];
  for (int i = 0; i < 4; ++i) level[i] = quant_one(c[i], mf, f2, qbits + 1);
}

void dequant4x4(const int level[16], int d[16], int qp) {
  int q6 = qp / 6;
  int rem = qp % 6;
  for (int i = 0; i < 16; ++i) {
    int ls = 16 * dequant_v(rem, i);   // LevelScale4x4 with Flat_4x4_16
    if (qp >= 24) {
      d[i] = (level[i] * ls) << (q6 - 4);
    } else {
      d[i] = (level[i] * ls + (1 << (3 - q6))) >> (4 - q6);
    }
  }
}

void inverse_luma_dc(const int c[16], int dcy[16], int qp) {
  int f[16];
  hadamard4x4(c, f);
  int q6 = qp / 6;
  int ls = 16 * kDequantV[qp % 6][0];
  for (int i = 0; i < 16; ++i) {
    if (qp >= 36) {
      dcy[i] = (f[i] * ls) << (q6 - 6);
    } else {
      dcy[i] = (f[i] * ls + (1 << (5 - q6))) >> (6 - q6);
    }
  }
}

void inverse_chroma_dc(const int c[4], int dcc[4], int qp) {
  int f[4];
  forward_chroma_dc(c, f);   // the 2x2 transform is its own inverse up to scale
  int ls = 16 * kDequantV[qp % 6][0];
  for (int i = 0; i < 4; ++i) dcc[i] = ((f[i] * ls) << (qp / 6)) >> 5;
}

void inverse4x4(const int d[16], int r[16]) {
  int g[16];
  // Horizontal (each row i).
  for (int i = 0; i < 4; ++i) {
    const int* di = d + 4 * i;
    int e0 = di[0] + di[2];
    int e1 = di[0] - di[2];
    int e2 = (di[1] >> 1) - di[3];
    int e3 = di[1] + (di[3] >> 1);
    g[4 * i + 0] = e0 + e3;
    g[4 * i + 1] = e1 + e2;
    g[4 * i + 2] = e1 - e2;
    g[4 * i + 3] = e0 - e3;
  }
  // Vertical (each column j).
  for (int j = 0; j < 4; ++j) {
    int f0 = g[j];
    int f1 = g[4 + j];
    int f2 = g[8 + j];
    int f3 = g[12 + j];
    int g0 = f0 + f2;
    int g1 = f0 - f2;
    int g2 = (f1 >> 1) - f3;
    int g3 = f1 + (f3 >> 1);
    r[j] = (g0 + g3 + 32) >> 6;
    r[4 + j] = (g1 + g2 + 32) >> 6;
    r[8 + j] = (g1 - g2 + 32) >> 6;
    r[12 + j] = (g0 - g3 + 32) >> 6;
  }
}

void scan4x4(const int raster[16], int scan[16]) {
  for (int i = 0; i < 16; ++i) scan[i] = raster[kZigzag4x4[i]];
}

void unscan4x4(const int scan[16], int raster[16]) {
  for (int i = 0; i < 16; ++i) raster[kZigzag4x4[i]] = scan[i];
}

void recon4x4(const uint8_t* pred, int pred_stride, const int r[16], uint8_t* out,
              int out_stride) {
  for (int y = 0; y < 4; ++y)
    for (int x = 0; x < 4; ++x)
      out[x + y * out_stride] = clip1(pred[x + y * pred_stride] + r[x + 4 * y]);
}

}  // namespace fvm
