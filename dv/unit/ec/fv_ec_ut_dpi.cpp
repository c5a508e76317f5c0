// fv_ec_ut_dpi: DPI-C glue of the CAVLC unit testbenches. Expected bits of one
// residual_block_cavlc (doc/algorithms-coding.rst, residual_block_cavlc) and of a bit string
// written with the model's bit writer, from the reference model library (dv/model,
// libfvm.a). Only int scalars cross the boundary: set the inputs, run, read bit by bit.
#include <cstdint>

#include "fvm_bits.h"
#include "fvm_cavlc.h"

namespace {

int g_coef[16] = {};
fvm::BitWriter g_bw;
fvm::BitWriter g_str;

}  // namespace

extern "C" {

// Level of coded coefficient i (scan order within the block's coded range).
void ecut_blk_set(int i, int level) {
  if (i >= 0 && i < 16) g_coef[i] = level;
}

// Codes the block (max_num 16, 15 or 4; nc -1 for chroma DC). Returns the number of bits,
// or -1 when a level cannot be coded with level_prefix <= 15.
int ecut_blk_run(int max_num, int nc) {
  bool ok = true;
  g_bw.clear();
  fvm::write_residual_block(g_bw, g_coef, max_num, nc, &ok);
  for (int i = 0; i < 16; ++i) g_coef[i] = 0;
  return ok ? int(g_bw.bit_count()) : -1;
}

int ecut_blk_bit(int i) {
  return (i >= 0 && size_t(i) < g_bw.bit_count()) ? g_bw.bit(size_t(i)) : -1;
}

// Free-form bit string through the model's bit writer (the packer's reference).
void ecut_str_clear() { g_str.clear(); }
void ecut_str_put(int n, int value) { g_str.put_bits(n, uint32_t(value)); }
int ecut_str_bits() { return int(g_str.bit_count()); }
int ecut_str_bit(int i) {
  return (i >= 0 && size_t(i) < g_str.bit_count()) ? g_str.bit(size_t(i)) : -1;
}

}  // extern "C"
