// Fulmar-VENC reference model: checks of the encoder part against figures the specification
// states (doc/architecture.rst, doc/belt.rst, doc/algorithms-me.rst,
// doc/algorithms-coding.rst): coding-order neighbor distances, belt constants, window sizes,
// lambda table, rate function, LPT-DCT of a flat residual, belt offset rounding, MV rate,
// rate-control clamps. Prints "TEST PASSED fvm_enc_selftest" and exits 0 when all hold.
#include <cmath>
#include <cstdio>
#include <string>
#include <vector>

#include "fvm_enc.h"
#include "fvm_me.h"
#include "fvm_rc.h"
#include "fvm_sched.h"

namespace {

int g_fail = 0;

void check(bool c, const std::string& what) {
  if (!c) {
    std::printf("FAIL: %s\n", what.c_str());
    ++g_fail;
  }
}

void test_order() {
  fvm::EncConfig mc = fvm::EncConfig::multicam();
  const int w = 20, h = 8;
  std::vector<fvm::MbOrder> o = fvm::coding_order(mc, w, h);
  check(int(o.size()) == w * h, "coding order covers the frame");
  std::vector<int> pos(size_t(w * h), -1);
  for (size_t i = 0; i < o.size(); ++i) {
    check(o[i].pos == int(i), "positions increase by one");
    pos[size_t(o[i].mby * w + o[i].mbx)] = o[i].pos;
  }
  // Steady state of a wavefront group (rows 1..3 of group 0, columns with all rows active).
  for (int r = 1; r < 4; ++r) {
    for (int x = 8; x < 12; ++x) {
      int p = pos[size_t(r * w + x)];
      check(pos[size_t(r * w + x - 1)] == p - 4, "A at p - 4");
      check(pos[size_t((r - 1) * w + x + 1)] == p - 5, "C at p - 5");
      check(pos[size_t((r - 1) * w + x)] == p - 9, "B at p - 9");
      check(pos[size_t((r - 1) * w + x - 1)] == p - 13, "D at p - 13");
    }
  }
  // Every neighbor precedes the MB in both orders.
  for (const fvm::EncConfig& c : {mc, fvm::EncConfig::sensor_node()}) {
    std::vector<fvm::MbOrder> oo = fvm::coding_order(c, w, h);
    std::vector<int> ps(size_t(w * h));
    for (const fvm::MbOrder& m : oo) ps[size_t(m.mby * w + m.mbx)] = m.pos;
    for (int y = 0; y < h; ++y) {
      for (int x = 0; x < w; ++x) {
        int p = ps[size_t(y * w + x)];
        if (x > 0) check(ps[size_t(y * w + x - 1)] < p, "A precedes");
        if (y > 0) check(ps[size_t((y - 1) * w + x)] < p, "B precedes");
        if (y > 0 && x + 1 < w) check(ps[size_t((y - 1) * w + x + 1)] < p, "C precedes");
        if (y > 0 && x > 0) check(ps[size_t((y - 1) * w + x - 1)] < p, "D precedes");
      }
    }
  }
  std::vector<fvm::MbOrder> sn = fvm::coding_order(fvm::EncConfig::sensor_node(), w, h);
  for (const fvm::MbOrder& m : sn) check(m.pos == m.mby * w + m.mbx, "rows in turn: raster");
}

void test_belt() {
  fvm::EncConfig mc = fvm::EncConfig::multicam();
  fvm::EncConfig sn = fvm::EncConfig::sensor_node();
  struct Row {
    const fvm::EncConfig::Belt* b;
    int k, clamp_x, cy_min, cy_max, top_ofs, slide;
  } rows[4] = {{&mc.p, 11, 40, 72, 168, 96, 3},
               {&mc.b, 8, 56, 40, 104, 48, 2},
               {&sn.p, 3, 24, 16, 16, 16, 3},
               {&sn.b, 1, 0, 12, 20, 16, 2}};
  for (const Row& r : rows) {
    check(r.b->k == r.k, "belt K");
    check(r.b->clamp_x == r.clamp_x, "belt CLAMP_X");
    check(r.b->cy_min == r.cy_min, "belt CY_MIN");
    check(r.b->cy_max == r.cy_max, "belt CY_MAX");
    check(r.b->top_ofs == r.top_ofs, "belt TOP_OFS");
    check(r.b->slide == r.slide, "belt SLIDE");
  }
  check(mc.avg_excl == 32 && sn.avg_excl == 8, "FV_BELT_AVG_EXCL");
  // d16: rounding of the average to 16 rows, halves away from zero, limit 6.
  check(fvm::belt_d16(0, 0) == 0, "d16 with no MB");
  check(fvm::belt_d16(31, 1) == 0 && fvm::belt_d16(32, 1) == 1, "d16 half rounds up");
  check(fvm::belt_d16(-32, 1) == -1 && fvm::belt_d16(-31, 1) == 0, "d16 negative");
  check(fvm::belt_d16(64 * 100, 1) == 6 && fvm::belt_d16(-64 * 100, 1) == -6, "d16 limit");
  check(fvm::belt_d16(96 * 10, 10) == 2, "d16 average");
  // Belt top clamps.
  check(fvm::belt_top(mc.p, 0, 0, 45) == -96, "belt top of the first group");
  check(fvm::belt_top(mc.p, 16 * 44, 0, 45) == 16 * 45 + 96 - 256, "belt top at the bottom");
}

int window_count(bool bframe, int sx, int sy) {
  int n = 0;
  for (int v = -sy; v <= sy; ++v) {
    for (int u = -sx; u <= sx; ++u) {
      if (!bframe && std::abs(u) + 2 * std::abs(v) > sx) continue;
      ++n;
    }
  }
  return n;
}

void test_me_constants() {
  check(window_count(false, 32, 16) == 1057, "multi-camera rhombus 1,057 candidates");
  check(window_count(false, 4, 2) == 21, "sensor-node rhombus 21 candidates");
  check(window_count(true, 16, 8) == 561, "multi-camera B 561 candidates");
  check(window_count(true, 2, 1) == 15, "sensor-node B 15 candidates");
  for (int qp = 0; qp < 52; ++qp) {
    int v = int(std::lround(16.0 * std::sqrt(0.85 * std::pow(2.0, (qp - 12) / 3.0))));
    check(v == fvm::kLambda[qp], "lambda table entry " + std::to_string(qp));
  }
  check(fvm::lr_cost(51, 58) == 4839, "LR(51, 58) = 4,839");
  check(fvm::len_se(0) == 1 && fvm::len_se(1) == 3 && fvm::len_se(-1) == 3 &&
            fvm::len_se(2) == 5 && fvm::len_se(-3) == 5 && fvm::len_se(4) == 7,
        "len_se");
  // LPT-DCT of a flat residual e: F[0][0] = 64 e, others 0.
  for (int e : {-255, -3, 0, 1, 77, 255}) {
    int r[64];
    for (int& x : r) x = e;
    int f[16];
    fvm::lpt_dct8(r, f);
    bool ok = f[0] == 64 * e;
    for (int i = 1; i < 16; ++i) ok = ok && f[i] == 0;
    check(ok, "LPT-DCT of a flat residual " + std::to_string(e));
  }
  // Subsampled pixel: truncation of the 8-bit average to 6 bits.
  uint8_t blk[16];
  for (uint8_t& b : blk) b = 255;
  check(fvm::sub6(blk, 4) == 63, "S6 of 255");
  for (int i = 0; i < 16; ++i) blk[i] = uint8_t(i < 15 ? 4 : 3);
  check(fvm::sub6(blk, 4) == 0, "S6 truncates");
}

void test_rc() {
  fvm::RcSettings s;
  s.mode = fvm::RC_CBR;
  s.qp[0] = 30;
  s.qp[1] = 32;
  s.qp_min = 20;
  s.qp_max = 40;
  s.dqp_row = 1;
  s.tgt[0] = 16 * 100;
  s.tgt[1] = 16 * 100;
  s.gain = 1u << 20;
  fvm::RateControl rc;
  rc.reset();
  rc.frame_start();
  check(rc.row_qp(s, 0, true, false, 0) == 30, "first row: RC_QP_I");
  // 40 MBs of 300 bits: VBUF grows by 16 * 200 each once counted (K = 32 positions later).
  for (int i = 0; i < 40; ++i) rc.add_size(300, 0, s, true);
  int qp = rc.row_qp(s, 0, false, false, 0);
  // Counted: indices 0..8 (G = 40, G - K = 8), VBUF = 9 * 3200 = 28,800;
  // dq = floor(28,800 * 2^20 / 2^32) = 7; clamped to QP_PREV + 1 = 31.
  check(rc.vbuf() == 9 * 3200, "K rule: exactly the MBs 0..G-K are counted");
  check(qp == 31, "row-to-row clamp");
  fvm::RcSettings v = s;
  v.mode = fvm::RC_VBR;
  fvm::RateControl rv;
  rv.reset();
  rv.frame_start();
  rv.row_qp(v, 1, true, false, 0);
  for (int i = 0; i < 40; ++i) rv.add_size(0, 1, v, true);
  rv.row_qp(v, 1, true, false, 0);
  check(rv.vbuf() == 0, "VBR does not bank savings");
  fvm::RcSettings f;
  f.mode = fvm::RC_FIXED;
  f.qp[2] = 55;
  fvm::RateControl rf;
  rf.reset();
  check(rf.row_qp(f, 2, true, false, 0) == 51, "fixed QP limited to 51");
}

}  // namespace

int main() {
  test_order();
  test_belt();
  test_me_constants();
  test_rc();
  if (g_fail) {
    std::printf("%d check(s) failed\nTEST FAILED fvm_enc_selftest\n", g_fail);
    return 1;
  }
  std::printf("TEST PASSED fvm_enc_selftest\n");
  return 0;
}
