// Fulmar-VENC reference model: forward 4x4 core transform, luma DC and chroma DC Hadamard
// transforms, forward quantization (team decision), dequantization and inverse transforms
// (the standard's scaling and transform process), chroma QP mapping, reconstruction.
// Blocks are int arrays in raster order (index x + 4y) unless noted.
#ifndef FVM_TRANSFORM_H
#define FVM_TRANSFORM_H

#include <cstdint>

namespace fvm {

// Largest level magnitude after quantization (every quantizer clamps to it).
constexpr int kLevelClamp = 2063;

// Forward quantization constants.
extern const int kQuantMF[6][3];       // MF per QP%6 for positions a (even,even), b, c
extern const int kDequantV[6][3];      // normAdjust4x4 v per QP%6 for the same classes
int quant_mf(int qp_rem, int pos);     // pos = x + 4y
int dequant_v(int qp_rem, int pos);
int quant_f(int qbits, bool intra);    // (1 << qbits) / 3 intra, (1 << qbits) / 6 inter

// QPc from QPY and chroma_qp_index_offset (Table 8-15).
int chroma_qp(int qpy, int chroma_qp_index_offset);

// Forward core transform Cf X Cf^T.
void forward4x4(const int in[16], int out[16]);
// Quantize a 4x4 block of transform coefficients (all 16 positions; the caller ignores
// position 0 for blocks whose DC is coded separately).
void quant4x4(const int coef[16], int level[16], int qp, bool intra);
// Luma DC: Hadamard of the 16 blocks' DC (dc[bx + 4by]), halved, then quantized.
void forward_luma_dc(const int dc[16], int out[16]);
void quant_luma_dc(const int c[16], int level[16], int qp, bool intra);
// Chroma DC: 2x2 Hadamard of the four blocks' DC (dc[bx + 2by]), then quantized.
void forward_chroma_dc(const int dc[4], int out[4]);
void quant_chroma_dc(const int c[4], int level[4], int qp, bool intra);

// Scaling of a 4x4 block's levels (clause 8.5.12.1), flat scaling matrices. Position 0 is
// scaled too; blocks with a separately coded DC overwrite d[0] with the DC result.
void dequant4x4(const int level[16], int d[16], int qp);
// Inverse luma DC (clause 8.5.10): levels c (raster, bx + 4by) to dcY.
void inverse_luma_dc(const int c[16], int dcy[16], int qp);
// Inverse chroma DC (clause 8.5.11.2) for 4:2:0: levels c[bx + 2by] to dcC.
void inverse_chroma_dc(const int c[4], int dcc[4], int qp);
// Inverse core transform (clause 8.5.12.2), rows then columns, r = (h + 32) >> 6.
void inverse4x4(const int d[16], int r[16]);

// Scan helpers: levels in scan order <-> raster positions.
void scan4x4(const int raster[16], int scan[16]);
void unscan4x4(const int scan[16], int raster[16]);

// Reconstruction of one 4x4 block: out = Clip1(pred + r).
void recon4x4(const uint8_t* pred, int pred_stride, const int r[16], uint8_t* out,
              int out_stride);

}  // namespace fvm

#endif
