// Fulmar-VENC reference model self-test.
//
// 1. Exp-Golomb codes against codewords built here from their definition (clause 9.1).
// 2. Emulation prevention on crafted byte patterns, fed whole, byte by byte and through a small
//    ring whose wrap falls inside the escaped patterns; random payloads round-trip through an
//    independent unescaping loop.
// 3. CAVLC tables: every coeff_token, total_zeros and run_before table is prefix-free, the
//    coded_block_pattern mappings are permutations of 0..47. Boundary strength, motion-vector
//    prediction and the colocated record on hand-derived cases.
// 4. An Annex B stream of 7 frames (I, P and B; all intra modes, I_PCM, every P and B
//    partition and sub-macroblock type, all 16 quarter-sample positions, vectors far outside
//    the picture, P_Skip, B_Skip and B_Direct_16x16 with spatial direct, several slices, all
//    three deblocking modes, frame cropping, chroma_qp_index_offset 2) is built with the model
//    library and passed through a 257-byte ring; ffmpeg decodes it and the decoded frames are
//    compared byte for byte with the model's reconstruction. Missing ffmpeg is a failure.
//
// The mode choices and the motion search used to build the stream live only in this test: they
// are there to reach many syntax paths, not to model the encoder's decisions.
// Prints "TEST PASSED fvm_selftest" and exits 0 only when every check passes.

#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <stdexcept>
#include <string>
#include <vector>

#include "fvm_bits.h"
#include "fvm_cavlc.h"
#include "fvm_deblock.h"
#include "fvm_headers.h"
#include "fvm_intra.h"
#include "fvm_mc.h"
#include "fvm_mvpred.h"
#include "fvm_transform.h"
#include "fvm_types.h"

using namespace fvm;

namespace {

int g_failures = 0;

void check(bool cond, const std::string& what) {
  if (!cond) {
    ++g_failures;
    std::printf("FAIL: %s\n", what.c_str());
  }
}

std::string bits_of(const BitWriter& bw) {
  std::string s;
  for (size_t i = 0; i < bw.bit_count(); ++i) s += char('0' + bw.bit(i));
  return s;
}

// ---------------------------------------------------------------------------------------------
// 1. Exp-Golomb
// ---------------------------------------------------------------------------------------------

// ue(v) codeword from the definition: codeNum = 2^leadingZeroBits - 1 + read_bits(lzb).
std::string ue_reference(uint64_t v) {
  uint64_t x = v + 1;
  std::string bin;
  while (x) {
    bin.insert(bin.begin(), char('0' + (x & 1)));
    x >>= 1;
  }
  return std::string(bin.size() - 1, '0') + bin;
}

void test_exp_golomb() {
  std::vector<uint64_t> vals;
  for (uint64_t v = 0; v < 600; ++v) vals.push_back(v);
  const uint64_t big[] = {1023, 1024, 65534, 65535, 65536, 1u << 20, 0x7ffffffeULL,
                          0xfffffffeULL};
  for (uint64_t v : big) vals.push_back(v);
  for (uint64_t v : vals) {
    BitWriter bw;
    bw.put_ue(uint32_t(v));
    check(bits_of(bw) == ue_reference(v), "ue(" + std::to_string(v) + ")");
    check(int(bw.bit_count()) == ue_bits(uint32_t(v)), "ue_bits(" + std::to_string(v) + ")");
  }
  for (int v = -300; v <= 300; ++v) {
    // se(v): k = 2|v| - 1 for v > 0, 2|v| for v <= 0 (Table 9-3).
    uint64_t k = v > 0 ? uint64_t(2 * v - 1) : uint64_t(-2 * v);
    BitWriter bw;
    bw.put_se(v);
    check(bits_of(bw) == ue_reference(k), "se(" + std::to_string(v) + ")");
    check(int(bw.bit_count()) == se_bits(v), "se_bits(" + std::to_string(v) + ")");
  }
  {
    BitWriter bw;
    bw.put_te(0, 1);
    bw.put_te(1, 1);
    bw.put_te(3, 5);
    check(bits_of(bw) == "10" + ue_reference(3), "te(v)");
  }
  {
    BitWriter bw;
    bw.put_bits(3, 5);
    bw.trailing_bits();
    check(bw.aligned() && bw.bytes().size() == 1 && bw.bytes()[0] == 0xb0, "trailing bits");
    BitWriter a;
    a.put_bits(5, 0x15);
    BitWriter b;
    b.put_bits(7, 0x33);
    a.append(b);
    check(bits_of(a) == "10101" "0110011", "append");
  }
}

// ---------------------------------------------------------------------------------------------
// 2. Emulation prevention
// ---------------------------------------------------------------------------------------------

// Independent decoder-side removal of emulation_prevention_three_byte (clause 7.3.1).
std::vector<uint8_t> unescape(const std::vector<uint8_t>& in) {
  std::vector<uint8_t> out;
  int zeros = 0;
  for (size_t i = 0; i < in.size(); ++i) {
    if (zeros >= 2 && in[i] == 0x03) {
      zeros = 0;
      continue;
    }
    out.push_back(in[i]);
    zeros = in[i] == 0 ? zeros + 1 : 0;
  }
  return out;
}

// Checks that no forbidden three-byte sequence remains (clause 7.4.1).
bool escaped_ok(const std::vector<uint8_t>& e) {
  for (size_t i = 0; i + 2 < e.size(); ++i) {
    if (e[i] == 0 && e[i + 1] == 0 && e[i + 2] <= 0x02) return false;
    if (e[i] == 0 && e[i + 1] == 0 && e[i + 2] == 0x03) {
      // must be an inserted byte: followed by a byte <= 3 or end (only the trailing case)
      if (i + 3 < e.size() && e[i + 3] > 0x03) return false;
    }
  }
  return true;
}

void test_emulation_prevention() {
  struct Case {
    std::vector<uint8_t> in;
    std::vector<uint8_t> out;
  };
  const std::vector<Case> cases = {
    {{0x00, 0x00, 0x00}, {0x00, 0x00, 0x03, 0x00, 0x03}},
    {{0x00, 0x00, 0x01}, {0x00, 0x00, 0x03, 0x01}},
    {{0x00, 0x00, 0x02}, {0x00, 0x00, 0x03, 0x02}},
    {{0x00, 0x00, 0x03}, {0x00, 0x00, 0x03, 0x03}},
    {{0x00, 0x00, 0x04}, {0x00, 0x00, 0x04}},
    {{0x00, 0x00, 0xff}, {0x00, 0x00, 0xff}},
    {{0x00, 0x01, 0x00, 0x00, 0x01}, {0x00, 0x01, 0x00, 0x00, 0x03, 0x01}},
    {{0x00, 0x00, 0x00, 0x00, 0x00, 0x80},
     {0x00, 0x00, 0x03, 0x00, 0x00, 0x03, 0x00, 0x80}},
    {{0x00, 0x00, 0x03, 0x00, 0x00, 0x03, 0x80},
     {0x00, 0x00, 0x03, 0x03, 0x00, 0x00, 0x03, 0x03, 0x80}},
    {{0x12, 0x00, 0x00, 0x00, 0x00, 0x01, 0x80},
     {0x12, 0x00, 0x00, 0x03, 0x00, 0x00, 0x03, 0x01, 0x80}},
    {{0x00, 0x80, 0x00, 0x00, 0x80}, {0x00, 0x80, 0x00, 0x00, 0x80}},
    {{0x80, 0x00, 0x00}, {0x80, 0x00, 0x00, 0x03}},   // RBSP ending in 0x00 0x00
  };
  for (size_t c = 0; c < cases.size(); ++c) {
    check(escape_rbsp(cases[c].in) == cases[c].out, "EP case " + std::to_string(c));
    // Byte by byte through the NAL writer (state across calls).
    VectorSink vs;
    NalWriter nw(vs);
    nw.begin(0, NAL_SLICE);
    for (uint8_t b : cases[c].in) nw.payload(&b, 1);
    nw.end();
    std::vector<uint8_t> expect = {0x00, 0x00, 0x00, 0x01, 0x01};
    expect.insert(expect.end(), cases[c].out.begin(), cases[c].out.end());
    check(vs.data == expect, "EP piecewise case " + std::to_string(c));
  }

  // Ring of 13 bytes: the NAL unit of the pattern lands across the wrap at every offset.
  for (size_t start = 0; start < 13; ++start) {
    RingSink ring(13);
    // Advance the ring pointers to `start`.
    for (size_t i = 0; i < start; ++i) ring.put(0xaa);
    ring.release(start);
    NalWriter nw(ring);
    nw.begin(2, NAL_SLICE);
    const uint8_t pl[] = {0x00, 0x00, 0x01, 0x00, 0x00, 0x00};
    nw.payload(pl, sizeof(pl));
    nw.end();
    const std::vector<uint8_t> expect = {0x00, 0x00, 0x00, 0x01, 0x41, 0x00, 0x00, 0x03,
                                         0x01, 0x00, 0x00, 0x03, 0x00, 0x03};
    // 14 bytes in a 13-byte ring (12 usable): two wait in the backlog until released.
    check(ring.used() == 12 && ring.backlog() == 2, "ring backpressure at " +
          std::to_string(start));
    std::vector<uint8_t> got = ring.peek(5);
    ring.release(5);
    std::vector<uint8_t> rest = ring.peek(ring.used());
    ring.release(rest.size());
    got.insert(got.end(), rest.begin(), rest.end());
    check(got == expect && ring.backlog() == 0, "ring wrap EP at " + std::to_string(start));
    check(start == 0 || ring.wraps >= 1, "ring wrapped at " + std::to_string(start));
  }

  // Random payloads rich in zeros: round trip and no forbidden sequence.
  uint32_t seed = 12345;
  for (int t = 0; t < 2000; ++t) {
    std::vector<uint8_t> in;
    int n = 1 + int(seed % 40);
    for (int i = 0; i < n; ++i) {
      seed = seed * 1103515245u + 12345u;
      uint32_t r = (seed >> 16) & 0xff;
      in.push_back(r < 128 ? 0 : (r < 200 ? uint8_t(r & 3) : uint8_t(r)));
    }
    in.back() = 0x80;   // an RBSP ends with rbsp_stop_one_bit
    std::vector<uint8_t> e = escape_rbsp(in);
    check(escaped_ok(e), "EP random forbidden sequence " + std::to_string(t));
    check(unescape(e) == in, "EP random round trip " + std::to_string(t));
  }
}

// ---------------------------------------------------------------------------------------------
// 3. Tables
// ---------------------------------------------------------------------------------------------

struct Code {
  int len;
  int bits;
};

bool prefix_free(const std::vector<Code>& codes) {
  for (size_t i = 0; i < codes.size(); ++i) {
    for (size_t j = 0; j < codes.size(); ++j) {
      if (i == j) continue;
      const Code& a = codes[i];
      const Code& b = codes[j];
      if (a.len > b.len) continue;
      if ((b.bits >> (b.len - a.len)) == a.bits) return false;
    }
  }
  return true;
}

void test_tables() {
  for (int cls = 0; cls <= 4; ++cls) {
    std::vector<Code> codes;
    int max_tc = cls == 4 ? 4 : 16;
    for (int tc = 0; tc <= max_tc; ++tc) {
      for (int t1 = 0; t1 <= 3 && t1 <= tc; ++t1) {
        int len;
        int bits;
        coeff_token_code(cls, tc, t1, &len, &bits);
        check(len > 0, "coeff_token entry missing");
        codes.push_back({len, bits});
      }
    }
    check(prefix_free(codes), "coeff_token class " + std::to_string(cls) + " prefix-free");
  }
  for (int dc = 0; dc < 2; ++dc) {
    int maxn = dc ? 4 : 16;
    for (int tc = 1; tc < maxn; ++tc) {
      std::vector<Code> codes;
      for (int tz = 0; tz <= maxn - tc; ++tz) {
        int len;
        int bits;
        total_zeros_code(dc != 0, tc, tz, &len, &bits);
        check(len > 0, "total_zeros entry missing");
        codes.push_back({len, bits});
      }
      check(prefix_free(codes), "total_zeros tc " + std::to_string(tc) + " prefix-free");
    }
  }
  for (int zl = 1; zl <= 7; ++zl) {
    // zl 7 stands for zerosLeft > 6 (runs up to 14).
    std::vector<Code> codes;
    for (int r = 0; r <= (zl < 7 ? zl : 14); ++r) {
      int len;
      int bits;
      run_before_code(zl < 7 ? zl : 14, r, &len, &bits);
      check(len > 0, "run_before entry missing");
      codes.push_back({len, bits});
    }
    check(prefix_free(codes), "run_before zl " + std::to_string(zl) + " prefix-free");
  }
  for (int intra = 0; intra < 2; ++intra) {
    bool seen[48] = {};
    for (int c = 0; c < 48; ++c) {
      int cbp = code_to_cbp(c, intra != 0);
      check(cbp >= 0 && cbp < 48 && !seen[cbp], "cbp mapping permutation");
      if (cbp >= 0 && cbp < 48) seen[cbp] = true;
      check(cbp_to_code(cbp, intra != 0) == c, "cbp inverse mapping");
    }
  }
  // Transform pair: the inverse of a forward transform scaled as the standard's dequantization
  // at QP 0..51 returns the residual within quantization error; here only a DC-free identity
  // check at the exact-inverse point: levels of zero reconstruct zero.
  int z[16] = {};
  int d[16];
  int r[16];
  dequant4x4(z, d, 30);
  inverse4x4(d, r);
  bool allz = true;
  for (int i = 0; i < 16; ++i) allz = allz && r[i] == 0;
  check(allz, "inverse of zero levels");
}

// ---------------------------------------------------------------------------------------------
// 3b. Boundary strength and motion-vector prediction on hand-derived cases
// ---------------------------------------------------------------------------------------------

DbfMbInfo inter_mb(int ref0, Mv mv0, int ref1 = -1, Mv mv1 = Mv()) {
  DbfMbInfo m;
  for (int i = 0; i < 16; ++i) {
    m.ref_pic[0][i] = ref0;
    m.mv[0][i] = mv0;
    m.ref_pic[1][i] = ref1;
    m.mv[1][i] = mv1;
  }
  return m;
}

void test_rules() {
  DbfMbInfo intra;
  intra.intra = true;
  DbfMbInfo a = inter_mb(7, Mv(0, 0));
  check(boundary_strength(intra, 3, a, 0, true) == 4, "bS 4 intra MB edge");
  check(boundary_strength(a, 3, intra, 0, true) == 4, "bS 4 intra q MB edge");
  check(boundary_strength(intra, 0, intra, 1, false) == 3, "bS 3 intra internal");
  DbfMbInfo nzb = a;
  nzb.nz = 1u << 3;
  check(boundary_strength(nzb, 3, a, 0, true) == 2, "bS 2 coefficients p");
  check(boundary_strength(a, 3, nzb, 0, false) == 0, "bS other block's coefficients ignored");
  check(boundary_strength(a, 0, inter_mb(7, Mv(3, -3)), 0, true) == 0, "bS 0 mv diff 3");
  check(boundary_strength(a, 0, inter_mb(7, Mv(4, 0)), 0, true) == 1, "bS 1 mv x diff 4");
  check(boundary_strength(a, 0, inter_mb(7, Mv(0, -4)), 0, false) == 1, "bS 1 mv y diff 4");
  check(boundary_strength(a, 0, inter_mb(8, Mv(0, 0)), 0, true) == 1, "bS 1 other picture");
  check(boundary_strength(a, 0, inter_mb(-1, Mv(9, 9), 7, Mv(0, 0)), 0, true) == 0,
        "bS 0 same picture through the other list");
  DbfMbInfo bi = inter_mb(7, Mv(0, 0), 8, Mv(0, 0));
  check(boundary_strength(a, 0, bi, 0, true) == 1, "bS 1 one vs two vectors");
  check(boundary_strength(bi, 0, inter_mb(8, Mv(0, 0), 7, Mv(0, 0)), 0, true) == 0,
        "bS 0 same pictures, lists swapped");
  check(boundary_strength(bi, 0, inter_mb(8, Mv(5, 0), 7, Mv(0, 0)), 0, true) == 1,
        "bS 1 same pictures, vector of one picture differs");
  DbfMbInfo same = inter_mb(7, Mv(0, 0), 7, Mv(8, 0));
  check(boundary_strength(same, 0, inter_mb(7, Mv(8, 0), 7, Mv(0, 0)), 0, true) == 0,
        "bS 0 both vectors one picture, crossed pairing close");
  check(boundary_strength(same, 0, inter_mb(7, Mv(8, 0), 7, Mv(8, 0)), 0, true) == 1,
        "bS 1 both vectors one picture, both pairings far");

  // Motion-vector prediction on a 3 x 2 MB field, one slice; current MB (1, 1).
  MotionField mf(3, 2);
  for (int y = 0; y < 2; ++y)
    for (int x = 0; x < 3; ++x) mf.slice(x, y) = 0;
  mf.fill(0, 0, 4, 4, 4, 0, Mv(4, 0));     // A: MB (0, 1)
  mf.fill(0, 4, 0, 4, 4, 0, Mv(8, 4));     // B: MB (1, 0)
  mf.fill(0, 8, 0, 4, 4, 0, Mv(-4, 12));   // C: MB (2, 0)
  mf.fill(0, 0, 0, 4, 4, 0, Mv(100, 100)); // D: MB (0, 0)
  check(predict_mv(mf, 1, 1, 0, 0, 4, 4, 0, 0, 0) == Mv(4, 4), "MVP median");
  check(predict_mv(mf, 1, 1, 0, 0, 4, 2, 0, 0, 0) == Mv(8, 4), "MVP 16x8 upper from B");
  check(predict_mv(mf, 1, 1, 0, 2, 4, 2, 0, 0, 0xff) == Mv(4, 0), "MVP 16x8 lower from A");
  check(predict_mv(mf, 1, 1, 0, 0, 2, 4, 0, 0, 0) == Mv(4, 0), "MVP 8x16 left from A");
  check(predict_mv(mf, 1, 1, 2, 0, 2, 4, 0, 0, 0x3333) == Mv(-4, 12), "MVP 8x16 right from C");
  check(predict_pskip(mf, 1, 1) == Mv(4, 4), "P_Skip vector = MVP");
  check(predict_pskip(mf, 0, 1) == Mv(0, 0), "P_Skip vector 0 without A");
  mf.fill(0, 8, 0, 4, 4, -1, Mv());        // C intra: available, refIdx -1
  check(predict_mv(mf, 1, 1, 0, 0, 4, 4, 0, 0, 0) == Mv(4, 0), "MVP median with intra C");
  mf.fill(0, 4, 0, 4, 4, -1, Mv());        // B intra too: only A matches
  check(predict_mv(mf, 1, 1, 0, 0, 4, 4, 0, 0, 0) == Mv(4, 0), "MVP single match A");
  // MB (2, 1): C outside the picture, replaced by D = MB (1, 0) (intra now) -> median of
  // A = MB (1, 1) (unset, refIdx -1), B = MB (2, 0) (intra), D (intra): all zero.
  check(predict_mv(mf, 2, 1, 0, 0, 4, 4, 0, 0, 0) == Mv(0, 0), "MVP C replaced by D");
  // Inside an MB: the 8x8 block 3 has C in the MB to the right (unavailable): D = block 0.
  MotionField m2(2, 2);
  for (int y = 0; y < 2; ++y)
    for (int x = 0; x < 2; ++x) m2.slice(x, y) = 0;
  m2.fill(0, 0, 0, 2, 2, 0, Mv(12, 0));    // block 0 of MB (0, 0)
  m2.fill(0, 2, 0, 2, 2, 0, Mv(20, 0));    // block 1
  m2.fill(0, 0, 2, 2, 2, 0, Mv(28, 0));    // block 2
  check(predict_mv(m2, 0, 0, 2, 2, 2, 2, 0, 0, 0x0033 | 0x00cc | 0x3300) == Mv(20, 0),
        "MVP 8x8 block 3: median of A, B, D");
  // Colocated record words (doc/formats.rst): hand-computed values.
  ColocatedMb cm;
  cm.ref_idx[0] = 0;
  cm.mv[0] = Mv(-1, 2);
  cm.ref_idx[3] = 0;
  cm.mv[3] = Mv(-8192, 8191);
  uint32_t w[4];
  colocated_to_words(cm, w);
  check(w[0] == 0x1000bfffu && w[1] == 0 && w[2] == 0 && w[3] == 0x17ffe000u,
        "colocated words");
  ColocatedMb back = colocated_from_words(w);
  check(back.ref_idx[0] == 0 && back.mv[0] == Mv(-1, 2) && back.ref_idx[1] == -1 &&
        back.ref_idx[3] == 0 && back.mv[3] == Mv(-8192, 8191), "colocated words round trip");
  colocated_to_words(ColocatedMb(), w);
  check(w[0] == 0x20000000u && w[3] == 0x20000000u, "colocated intra words");
  // Spatial direct with no neighbors: both lists, zero vectors.
  MotionField m3(1, 1);
  m3.slice(0, 0) = 0;
  DirectMotion dz = direct_spatial(m3, 0, 0, ColocatedMb());
  check(dz.ref_idx[0] == 0 && dz.ref_idx[1] == 0 && dz.mv[0][0] == Mv() && dz.mv[1][3] == Mv(),
        "direct zero prediction");
}

// ---------------------------------------------------------------------------------------------
// 4. Stream test
// ---------------------------------------------------------------------------------------------

constexpr int kWidth = 94;    // display size (cropped from 96 x 64)
constexpr int kHeight = 62;
constexpr int kCodedW = 96;
constexpr int kCodedH = 64;
constexpr int kWmb = kCodedW / 16;
constexpr int kHmb = kCodedH / 16;
constexpr int kChromaQpOffset = 2;
constexpr int kFrames = 7;

uint32_t hash3(int x, int y, int t) {
  uint32_t h = uint32_t(x) * 73856093u ^ uint32_t(y) * 19349663u ^ uint32_t(t) * 83492791u;
  h ^= h >> 13;
  h *= 0x5bd1e995u;
  h ^= h >> 15;
  return h;
}

// Synthetic source: a moving textured background, a moving box with sharp edges, noise.
Frame make_source(int t) {
  Frame f(kCodedW, kCodedH);
  int bx0 = 20 + 5 * t;
  int by0 = 14 + 2 * t;
  for (int y = 0; y < kCodedH; ++y) {
    for (int x = 0; x < kCodedW; ++x) {
      int u = x + 3 * t;
      int v = y - t;
      int val = 60 + ((u * 2 + v) & 63) + (((u >> 3) + (v >> 3)) & 1) * 40;
      if (x >= bx0 && x < bx0 + 22 && y >= by0 && y < by0 + 15) val = 210 - ((x - bx0) * 3);
      val += int(hash3(x, y, t) % 5) - 2;
      if (x > 70 && y > 40) val = int(hash3(x, y, t) & 255);  // a noisy corner: large levels
      if (x < 32 && y < 32 && !(x >= bx0 && y < by0 + 15)) val = 50 + x + 2 * y;  // static
      f.y.at(x, y) = clip1(val);
    }
  }
  for (int y = 0; y < kCodedH / 2; ++y) {
    for (int x = 0; x < kCodedW / 2; ++x) {
      int u = 2 * x + 3 * t;
      int v = 2 * y - t;
      int cb = 128 + ((u - v) & 31) - 16;
      int cr = 128 + (((u >> 2) * 5 + v) & 63) - 32;
      int lx = 2 * x;
      int ly = 2 * y;
      if (lx >= bx0 && lx < bx0 + 22 && ly >= by0 && ly < by0 + 15) {
        cb = 60;
        cr = 200;
      }
      if (lx > 70 && ly > 40) {
        cb = int(hash3(x, y, t + 100) & 255);
        cr = int(hash3(x, y, t + 200) & 255);
      }
      int noise = int(hash3(x, y, t + 7) % 3) - 1;
      if (lx < 32 && ly < 32 && !(lx >= bx0 && ly < by0 + 15)) {
        cb = 100 + x;   // static corner, as in luma
        cr = 150 - y;
        noise = 0;
      }
      f.cb.at(x, y) = clip1(cb + noise);
      f.cr.at(x, y) = clip1(cr);
    }
  }
  return f;
}

struct SliceCfg {
  int first_row;
  int idc;
  int alpha;
  int beta;
};

struct PicCfg {
  SliceType type;
  int display;      // display index; POC lsb = 2 * display
  int frame_num;
  bool idr;
  int qp;
  std::vector<SliceCfg> slices;
};

struct Stats {
  int count[20] = {};
  int frac[16] = {};
  int psub[4] = {};
  int bsub[13] = {};
  int i4modes[9] = {};
  int i16modes[4] = {};
  int cmodes[4] = {};
  int pcm_fallback = 0;
};

Stats g_stats;

enum StatIdx {
  ST_I4, ST_I16, ST_PCM, ST_PSKIP, ST_P16x16, ST_P16x8, ST_P8x16, ST_P8x8, ST_B16x16, ST_B16x8,
  ST_B8x16, ST_B8x8, ST_BSKIP, ST_BDIRECT, ST_MAX
};

// Picture-level state of the encoder built in this test.
class PictureCoder {
 public:
  PictureCoder(const PicCfg& cfg, const Frame& src, const Frame* ref0, const Frame* ref1,
               int ref0_id, int ref1_id, const MotionField* col)
      : cfg_(cfg), src_(src), ref0_(ref0), ref1_(ref1), col_(col), ref_id_{ref0_id, ref1_id},
        rec_(kCodedW, kCodedH), nz_(kWmb, kHmb), mf_(kWmb, kHmb), dbf_(size_t(kWmb) * kHmb),
        i4mode_(size_t(kWmb) * 4 * kHmb * 4, -1), slice_of_(size_t(kWmb) * kHmb, -1) {}

  // Codes the picture; appends its NAL units to the sink; returns the deblocked frame.
  Frame code(NalWriter& nal) {
    for (size_t s = 0; s < cfg_.slices.size(); ++s) {
      int row0 = cfg_.slices[s].first_row;
      int row1 = s + 1 < cfg_.slices.size() ? cfg_.slices[s + 1].first_row : kHmb;
      SliceHeader sh;
      sh.first_mb_in_slice = row0 * kWmb;
      sh.type = cfg_.type;
      sh.idr = cfg_.idr;
      sh.nal_ref_idc = default_nal_ref_idc(cfg_.type, cfg_.idr);
      sh.frame_num = cfg_.frame_num;
      sh.idr_pic_id = 0;
      sh.pic_order_cnt_lsb = 2 * cfg_.display;
      sh.slice_qp = cfg_.qp + int(s) * 2;
      sh.disable_deblocking_filter_idc = cfg_.slices[s].idc;
      sh.slice_alpha_c0_offset_div2 = cfg_.slices[s].alpha;
      sh.slice_beta_offset_div2 = cfg_.slices[s].beta;
      DbfSliceParams dp;
      dp.disable_deblocking_filter_idc = sh.disable_deblocking_filter_idc;
      dp.slice_alpha_c0_offset_div2 = sh.slice_alpha_c0_offset_div2;
      dp.slice_beta_offset_div2 = sh.slice_beta_offset_div2;
      dbf_slices_.push_back(dp);

      BitWriter bw;
      write_slice_header(bw, sh);
      SliceDataWriter sd(bw, cfg_.type);
      qp_prev_ = sh.slice_qp;
      for (int my = row0; my < row1; ++my) {
        for (int mx = 0; mx < kWmb; ++mx) {
          slice_of_[size_t(my) * kWmb + mx] = int(s);
          mf_.slice(mx, my) = int(s);
          code_mb(sd, mx, my, int(s));
        }
      }
      sd.finish();
      nal.write(sh.nal_ref_idc, slice_nal_unit_type(sh), bw);
    }
    Frame out = rec_;
    deblock_frame(out, dbf_, dbf_slices_, kChromaQpOffset);
    return out;
  }

  const MotionField& motion() const { return mf_; }

 private:
  bool avail(int mx, int my, int s) const {
    if (mx < 0 || my < 0 || mx >= kWmb || my >= kHmb) return false;
    return slice_of_[size_t(my) * kWmb + mx] == s;
  }


  // --- residual coding helpers --------------------------------------------------------------

  // Codes one luma 4x4 block at picture position (x0, y0) with prediction pred (stride ps);
  // writes the reconstruction into rec_ and the levels (scan order) into scan.
  void code_luma4x4(int x0, int y0, const uint8_t* pred, int ps, int qp, bool intra,
                    int scan[16]) {
    int res[16];
    int coef[16];
    int lev[16];
    int d[16];
    int r[16];
    for (int y = 0; y < 4; ++y)
      for (int x = 0; x < 4; ++x) res[x + 4 * y] = src_.y.at(x0 + x, y0 + y) - pred[x + y * ps];
    forward4x4(res, coef);
    quant4x4(coef, lev, qp, intra);
    dequant4x4(lev, d, qp);
    inverse4x4(d, r);
    recon4x4(pred, ps, r, &rec_.y.at(x0, y0), rec_.y.width);
    scan4x4(lev, scan);
  }

  // Intra16x16 or chroma style: DC transform over the blocks, AC per block.
  // Luma: n = 4 (4x4 blocks), chroma: n = 2.
  int code_dc_ac(const Plane& src, Plane& rec, int x0, int y0, int n, const uint8_t* pred,
                 int qp, bool intra, int* dc_scan, int ac_scan[][16], bool* any_dc) {
    int coef[16][16];
    int dc[16];
    for (int b = 0; b < n * n; ++b) {
      int bx = b % n;
      int by = b / n;
      int res[16];
      for (int y = 0; y < 4; ++y)
        for (int x = 0; x < 4; ++x)
          res[x + 4 * y] = src.at(x0 + 4 * bx + x, y0 + 4 * by + y) -
                           pred[(4 * bx + x) + 4 * n * (4 * by + y)];
      forward4x4(res, coef[b]);
      dc[b] = coef[b][0];
    }
    int dclev[16];
    int dcrec[16];
    if (n == 4) {
      int t[16];
      forward_luma_dc(dc, t);
      quant_luma_dc(t, dclev, qp, intra);
      scan4x4(dclev, dc_scan);
      inverse_luma_dc(dclev, dcrec, qp);
    } else {
      int t[4];
      forward_chroma_dc(dc, t);
      quant_chroma_dc(t, dclev, qp, intra);
      for (int i = 0; i < 4; ++i) dc_scan[i] = dclev[i];
      inverse_chroma_dc(dclev, dcrec, qp);
    }
    *any_dc = false;
    for (int i = 0; i < n * n; ++i) *any_dc = *any_dc || dclev[i] != 0;
    int any_ac = 0;
    for (int b = 0; b < n * n; ++b) {
      int lev[16];
      quant4x4(coef[b], lev, qp, intra);
      lev[0] = 0;
      for (int i = 1; i < 16; ++i) any_ac |= lev[i] != 0;
      int d[16];
      int r[16];
      dequant4x4(lev, d, qp);
      d[0] = dcrec[b];
      inverse4x4(d, r);
      int bx = b % n;
      int by = b / n;
      recon4x4(pred + 4 * bx + 4 * n * 4 * by, 4 * n, r, &rec.at(x0 + 4 * bx, y0 + 4 * by),
               rec.width);
      // ac_scan indexed by the coding order: luma4x4BlkIdx for luma, raster for chroma.
      int idx = n == 4 ? blk_index(bx, by) : b;
      scan4x4(lev, ac_scan[idx]);
    }
    return any_ac;
  }

  // Chroma residual of both components; returns CodedBlockPatternChroma.
  int code_chroma(int mx, int my, const uint8_t pcb[64], const uint8_t pcr[64], int qp,
                  bool intra, MbSyntax& mb) {
    int qpc = chroma_qp(qp, kChromaQpOffset);
    bool dc0;
    bool dc1;
    int ac0 = code_dc_ac(src_.cb, rec_.cb, mx * 8, my * 8, 2, pcb, qpc, intra, mb.chroma_dc[0],
                         mb.chroma_ac[0], &dc0);
    int ac1 = code_dc_ac(src_.cr, rec_.cr, mx * 8, my * 8, 2, pcr, qpc, intra, mb.chroma_dc[1],
                         mb.chroma_ac[1], &dc1);
    if (ac0 || ac1) return 2;
    if (dc0 || dc1) return 1;
    return 0;
  }

  // Inter luma residual of the MB with prediction pred (16x16); returns CodedBlockPatternLuma.
  int code_inter_luma(int mx, int my, const uint8_t pred[256], int qp, MbSyntax& mb) {
    int cbp = 0;
    for (int blk = 0; blk < 16; ++blk) {
      int x4 = blk_x(blk);
      int y4 = blk_y(blk);
      code_luma4x4(mx * 16 + 4 * x4, my * 16 + 4 * y4, pred + 4 * x4 + 16 * 4 * y4, 16, qp, false,
                   mb.luma[blk]);
      for (int i = 0; i < 16; ++i) {
        if (mb.luma[blk][i]) cbp |= 1 << (blk >> 2);
      }
    }
    return cbp;
  }

  // --- intra ---------------------------------------------------------------------------------

  int sad(const uint8_t* a, const uint8_t* b, int n) {
    int s = 0;
    for (int i = 0; i < n; ++i) s += std::abs(int(a[i]) - int(b[i]));
    return s;
  }

  void chroma_intra(int mx, int my, int s, int choice, uint8_t pcb[64], uint8_t pcr[64],
                    int* mode) {
    bool a = avail(mx - 1, my, s);
    bool b = avail(mx, my - 1, s);
    bool d = avail(mx - 1, my - 1, s);
    ChromaNbr ncb = gather_chroma(rec_.cb, mx * 8, my * 8, a, b, d);
    ChromaNbr ncr = gather_chroma(rec_.cr, mx * 8, my * 8, a, b, d);
    std::vector<int> allowed;
    for (int m = 0; m < 4; ++m)
      if (chroma_mode_allowed(m, ncb)) allowed.push_back(m);
    (void)choice;
    int k = chroma_counter_++;
    *mode = (k % 2 == 0) ? allowed.back() : allowed[size_t(k / 2) % allowed.size()];
    predict_chroma(*mode, ncb, pcb);
    predict_chroma(*mode, ncr, pcr);
    g_stats.cmodes[*mode]++;
  }

  // Intra16x16 MB; choice < 0 picks the lowest SAD, otherwise cycles the allowed modes.
  void code_i16(int mx, int my, int s, int qp, int choice, MbSyntax& mb) {
    bool a = avail(mx - 1, my, s);
    bool b = avail(mx, my - 1, s);
    bool d = avail(mx - 1, my - 1, s);
    Intra16Nbr n = gather_intra16(rec_.y, mx * 16, my * 16, a, b, d);
    uint8_t srcblk[256];
    for (int y = 0; y < 16; ++y)
      for (int x = 0; x < 16; ++x) srcblk[x + 16 * y] = src_.y.at(mx * 16 + x, my * 16 + y);
    std::vector<int> allowed;
    for (int m = 0; m < 4; ++m)
      if (intra16_mode_allowed(m, n)) allowed.push_back(m);
    int mode = allowed[0];
    uint8_t pred[256];
    if (choice < 0) {
      int best = 1 << 30;
      for (int m : allowed) {
        predict_intra16(m, n, pred);
        int c = sad(pred, srcblk, 256);
        if (c < best) {
          best = c;
          mode = m;
        }
      }
    } else {
      mode = allowed[size_t(choice) % allowed.size()];
    }
    predict_intra16(mode, n, pred);
    g_stats.i16modes[mode]++;
    mb.kind = MbKind::I16x16;
    mb.i16_pred_mode = mode;
    bool any_dc;
    int any_ac = code_dc_ac(src_.y, rec_.y, mx * 16, my * 16, 4, pred, qp, true, mb.luma_dc,
                            mb.luma, &any_dc);
    uint8_t pcb[64];
    uint8_t pcr[64];
    chroma_intra(mx, my, s, choice < 0 ? 0 : choice + 1, pcb, pcr, &mb.intra_chroma_pred_mode);
    int cc = code_chroma(mx, my, pcb, pcr, qp, true, mb);
    mb.cbp = (any_ac ? 15 : 0) | (cc << 4);
  }

  void code_i4(int mx, int my, int s, int qp, int choice, MbSyntax& mb) {
    bool ma = avail(mx - 1, my, s);
    bool mbb = avail(mx, my - 1, s);
    bool mc = avail(mx + 1, my - 1, s);
    bool md = avail(mx - 1, my - 1, s);
    mb.kind = MbKind::I4x4;
    int modes[16];
    int cbp = 0;
    for (int blk = 0; blk < 16; ++blk) {
      int x4 = blk_x(blk);
      int y4 = blk_y(blk);
      int x0 = mx * 16 + 4 * x4;
      int y0 = my * 16 + 4 * y4;
      bool l;
      bool t;
      bool tl;
      bool tr;
      intra4x4_block_avail(blk, ma, mbb, mc, md, &l, &t, &tl, &tr);
      Intra4x4Nbr n = gather_intra4x4(rec_.y, x0, y0, l, t, tl, tr);
      // Predicted mode from the left and top 4x4 blocks.
      int gx = mx * 4 + x4;
      int gy = my * 4 + y4;
      bool aa = x4 > 0 || ma;
      bool ab = y4 > 0 || mbb;
      int mode_a = aa ? (x4 > 0 ? modes[blk_index(x4 - 1, y4)] :
                         i4mode_[size_t(gy) * kWmb * 4 + gx - 1]) : -1;
      int mode_b = ab ? (y4 > 0 ? modes[blk_index(x4, y4 - 1)] :
                         i4mode_[size_t(gy - 1) * kWmb * 4 + gx]) : -1;
      int predicted = predict_intra4x4_mode(aa, mode_a, ab, mode_b);
      std::vector<int> allowed;
      for (int m = 0; m < 9; ++m)
        if (intra4x4_mode_allowed(m, n)) allowed.push_back(m);
      int mode = allowed[0];
      uint8_t pred[16];
      if (choice < 0) {
        uint8_t sb[16];
        for (int y = 0; y < 4; ++y)
          for (int x = 0; x < 4; ++x) sb[x + 4 * y] = src_.y.at(x0 + x, y0 + y);
        int best = 1 << 30;
        for (int m : allowed) {
          predict_intra4x4(m, n, pred);
          int c = sad(pred, sb, 16) + (m == predicted ? 0 : 6);
          if (c < best) {
            best = c;
            mode = m;
          }
        }
      } else {
        mode = allowed[size_t(choice + blk * 5) % allowed.size()];
      }
      predict_intra4x4(mode, n, pred);
      g_stats.i4modes[mode]++;
      modes[blk] = mode;
      encode_intra4x4_mode(mode, predicted, &mb.prev_intra4x4_pred_mode_flag[blk],
                           &mb.rem_intra4x4_pred_mode[blk]);
      code_luma4x4(x0, y0, pred, 4, qp, true, mb.luma[blk]);
      for (int i = 0; i < 16; ++i)
        if (mb.luma[blk][i]) cbp |= 1 << (blk >> 2);
    }
    for (int blk = 0; blk < 16; ++blk) {
      i4mode_[size_t(my * 4 + blk_y(blk)) * kWmb * 4 + mx * 4 + blk_x(blk)] = modes[blk];
    }
    uint8_t pcb[64];
    uint8_t pcr[64];
    chroma_intra(mx, my, s, choice < 0 ? 1 : choice, pcb, pcr, &mb.intra_chroma_pred_mode);
    int cc = code_chroma(mx, my, pcb, pcr, qp, true, mb);
    mb.cbp = cbp | (cc << 4);
  }

  void make_pcm(int mx, int my, MbSyntax& mb) {
    mb = MbSyntax();
    mb.kind = MbKind::IPCM;
    for (int y = 0; y < 16; ++y)
      for (int x = 0; x < 16; ++x) {
        uint8_t v = src_.y.at(mx * 16 + x, my * 16 + y);
        mb.pcm_y[x + 16 * y] = v;
        rec_.y.at(mx * 16 + x, my * 16 + y) = v;
      }
    for (int y = 0; y < 8; ++y)
      for (int x = 0; x < 8; ++x) {
        mb.pcm_cb[x + 8 * y] = src_.cb.at(mx * 8 + x, my * 8 + y);
        mb.pcm_cr[x + 8 * y] = src_.cr.at(mx * 8 + x, my * 8 + y);
        rec_.cb.at(mx * 8 + x, my * 8 + y) = mb.pcm_cb[x + 8 * y];
        rec_.cr.at(mx * 8 + x, my * 8 + y) = mb.pcm_cr[x + 8 * y];
      }
    for (int blk = 0; blk < 16; ++blk)
      i4mode_[size_t(my * 4 + blk_y(blk)) * kWmb * 4 + mx * 4 + blk_x(blk)] = -1;
  }

  // --- motion --------------------------------------------------------------------------------

  // MBs of P frames that get vectors with components in -2..2 (they lie under the B frames'
  // direct MBs, whose neighbors carry nonzero vectors).
  static bool small_mv_region(int mx, int my) {
    return (mx < 2 && my == 1) || (mx == 3 && my >= 1) || (mx == 0 && my >= 2);
  }

  // Integer full search in +-range, then quarter-sample refinement over +-3/4.
  Mv search(const Plane& ref, int x0, int y0, int w, int h, int range) {
    int best = 1 << 30;
    Mv bm;
    for (int dy = -range; dy <= range; ++dy) {
      for (int dx = -range; dx <= range; ++dx) {
        int c = 0;
        for (int y = 0; y < h; ++y)
          for (int x = 0; x < w; ++x)
            c += std::abs(int(src_.y.at(x0 + x, y0 + y)) -
                          int(ref.clamped(x0 + x + dx, y0 + y + dy)));
        if (c < best) {
          best = c;
          bm = Mv(4 * dx, 4 * dy);
        }
      }
    }
    Mv center = bm;
    uint8_t buf[256];
    for (int fy = -3; fy <= 3; ++fy) {
      for (int fx = -3; fx <= 3; ++fx) {
        Mv m(center.x + fx, center.y + fy);
        mc_luma(ref, x0, y0, w, h, m, buf, 16);
        int c = 0;
        for (int y = 0; y < h; ++y)
          for (int x = 0; x < w; ++x)
            c += std::abs(int(src_.y.at(x0 + x, y0 + y)) - buf[x + 16 * y]);
        if (c < best) {
          best = c;
          bm = m;
        }
      }
    }
    g_stats.frac[(bm.x & 3) + 4 * (bm.y & 3)]++;
    return bm;
  }

  // One partition (or sub-partition) in 4x4 units inside the MB: search, MVP, MC, field update.
  void code_partition(int mx, int my, int px, int py, int w4, int h4, int pred_dir,
                      uint16_t* done, Mv mvd_out[2], uint8_t py_[256], uint8_t pcb[64],
                      uint8_t pcr[64], const Mv* forced) {
    bool use[2] = {pred_dir == PRED_L0 || pred_dir == PRED_BI,
                   pred_dir == PRED_L1 || pred_dir == PRED_BI};
    Mv mv[2];
    const Frame* refs[2] = {ref0_, ref1_};
    for (int l = 0; l < 2; ++l) {
      if (!use[l]) continue;
      mv[l] = forced ? *forced
                     : search(refs[l]->y, mx * 16 + 4 * px, my * 16 + 4 * py, 4 * w4, 4 * h4, 6);
      // Vectors near zero in some MBs of P frames: the colocated vectors of the B frames'
      // direct prediction then fall on both sides of the colZeroFlag limit.
      if (!forced && cfg_.type == SliceType::P && small_mv_region(mx, my)) {
        int k = part_counter_++;
        mv[l] = Mv((k % 5) - 2, ((k / 5) % 5) - 2);
      } else if (!forced && part_counter_++ % 3 == 0) {
        // Every third vector gets a chosen fraction so that all 16 positions are reached.
        int k = part_counter_ / 3;
        mv[l] = Mv((mv[l].x & ~3) + (k & 3), (mv[l].y & ~3) + ((k >> 2) & 3));
        g_stats.frac[(k & 3) + 4 * ((k >> 2) & 3)]++;
      }
      Mv mvp = predict_mv(mf_, mx, my, px, py, w4, h4, l, 0, *done);
      mvd_out[l] = Mv(mv[l].x - mvp.x, mv[l].y - mvp.y);
    }
    for (int l = 0; l < 2; ++l) {
      if (use[l]) mf_.fill(l, mx * 4 + px, my * 4 + py, w4, h4, 0, mv[l]);
    }
    for (int y = py; y < py + h4; ++y)
      for (int x = px; x < px + w4; ++x) *done |= uint16_t(1u << (x + 4 * y));
    mc_partition(ref0_, ref1_, use, mv, mx * 16 + 4 * px, my * 16 + 4 * py, 4 * w4, 4 * h4, py_,
                 pcb, pcr);
  }

  // Direct prediction of quadrants q0..q1-1; with fill, the motion enters the field.
  void predict_direct(const DirectMotion& dm, int mx, int my, int q0, int q1, uint8_t py_[256],
                      uint8_t pcb[64], uint8_t pcr[64], uint16_t* done, bool fill) {
    bool use[2] = {dm.ref_idx[0] >= 0, dm.ref_idx[1] >= 0};
    for (int q = q0; q < q1; ++q) {
      Mv mv[2] = {dm.mv[0][q], dm.mv[1][q]};
      int px = 2 * (q & 1);
      int py = 2 * (q >> 1);
      mc_partition(ref0_, ref1_, use, mv, mx * 16 + 4 * px, my * 16 + 4 * py, 8, 8, py_, pcb, pcr);
      if (fill) {
        for (int l = 0; l < 2; ++l)
          if (use[l]) mf_.fill(l, mx * 4 + px, my * 4 + py, 2, 2, dm.ref_idx[l], mv[l]);
      }
      if (done) *done |= uint16_t(0x33u << (px + 4 * py));
    }
  }

  // --- one MB -------------------------------------------------------------------------------

  void code_mb(SliceDataWriter& sd, int mx, int my, int s) {
    int n = counter_++;
    MbSyntax mb;
    size_t addr = size_t(my) * kWmb + mx;
    DbfMbInfo& di = dbf_[addr];
    di.slice = s;
    // Target QP: varies around the slice QP; one MB of the I frame at a very low QP.
    static const int kDq[8] = {0, 3, -4, 8, -8, 1, 5, -2};
    int qp = clip3(0, 51, qp_prev_ + kDq[n % 8] / 2);
    if (cfg_.type == SliceType::I && n == 15) qp = 8;   // Intra16x16 at a low QP
    if (cfg_.type == SliceType::I && n == 17) qp = 0;
    bool skip = false;
    bool inter = false;

    if (cfg_.type == SliceType::I || (n % 6 == 4)) {
      // Intra MB (also inside P and B slices).
      bool force_pcm = (cfg_.type == SliceType::I && n == 7) || (cfg_.type != SliceType::I &&
                                                                  n == 10);
      if (force_pcm) {
        make_pcm(mx, my, mb);
      } else {
        int sel = n % 5;
        if (sel == 0) code_i16(mx, my, s, qp, n / 5, mb);
        else if (sel == 1) code_i4(mx, my, s, qp, n, mb);
        else if (sel == 2) code_i16(mx, my, s, qp, -1, mb);
        else if (sel == 3) code_i4(mx, my, s, qp, -1, mb);
        else code_i16(mx, my, s, qp, 2 + n, mb);
      }
    } else {
      inter = true;
      uint8_t py_[256];
      uint8_t pcb[64];
      uint8_t pcr[64];
      uint16_t done = 0;
      DirectMotion dm;
      if (cfg_.type == SliceType::B) {
        // The colocated motion passes through its memory record, as in the design.
        uint32_t words[4];
        colocated_to_words(colocated_from_field(*col_, mx, my), words);
        dm = direct_spatial(mf_, mx, my, colocated_from_words(words));
      }
      bool try_skip = (cfg_.type == SliceType::P && n % 2 == 0 && !small_mv_region(mx, my)) ||
                      (cfg_.type == SliceType::B && n % 3 == 0);
      if (try_skip) {
        // Skip attempt with the skip (P) or direct (B) motion: all levels zero -> skipped MB.
        Mv ms;
        if (cfg_.type == SliceType::P) {
          ms = predict_pskip(mf_, mx, my);
          bool use[2] = {true, false};
          Mv mv2[2] = {ms, Mv()};
          mc_partition(ref0_, nullptr, use, mv2, mx * 16, my * 16, 16, 16, py_, pcb, pcr);
        } else {
          predict_direct(dm, mx, my, 0, 4, py_, pcb, pcr, nullptr, false);
        }
        MbSyntax t;
        Frame save = rec_;
        int cl = code_inter_luma(mx, my, py_, qp, t);
        int cc = code_chroma(mx, my, pcb, pcr, qp, false, t);
        if (cl == 0 && cc == 0) {
          skip = true;
          if (cfg_.type == SliceType::P) {
            mf_.fill(0, mx * 4, my * 4, 4, 4, 0, ms);
          } else {
            predict_direct(dm, mx, my, 0, 4, py_, pcb, pcr, nullptr, true);
            g_stats.count[ST_BSKIP]++;
          }
        } else {
          rec_ = save;
        }
      }
      if (!skip) {
        Mv forced_far(-4 * 40 + 1, -4 * 30 + 3);   // far outside the picture: clamped reads
        const Mv* forced = (n == 5 && cfg_.type == SliceType::P) ? &forced_far : nullptr;
        if (cfg_.type == SliceType::P) {
          int sel = n % 6;
          if (sel == 0 || sel == 5) {
            mb.kind = MbKind::P16x16;
            Mv mvd[2];
            code_partition(mx, my, 0, 0, 4, 4, PRED_L0, &done, mvd, py_, pcb, pcr, forced);
            mb.mvd[0][0] = mvd[0];
          } else if (sel == 1) {
            mb.kind = MbKind::P16x8;
            for (int p = 0; p < 2; ++p) {
              Mv mvd[2];
              code_partition(mx, my, 0, 2 * p, 4, 2, PRED_L0, &done, mvd, py_, pcb, pcr, nullptr);
              mb.mvd[0][p] = mvd[0];
            }
          } else if (sel == 2) {
            mb.kind = MbKind::P8x16;
            for (int p = 0; p < 2; ++p) {
              Mv mvd[2];
              code_partition(mx, my, 2 * p, 0, 2, 4, PRED_L0, &done, mvd, py_, pcb, pcr, nullptr);
              mb.mvd[0][p] = mvd[0];
            }
          } else {
            mb.kind = MbKind::P8x8;
            for (int q = 0; q < 4; ++q) {
              int st = (n / 6 + q) % 4;
              mb.sub_mb_type[q] = st;
              g_stats.psub[st]++;
              SubMbInfo si = sub_mb_info(SliceType::P, st);
              for (int sp = 0; sp < si.num_parts; ++sp) {
                int px = 2 * (q & 1) + (si.w4 == 1 ? (sp & 1) : 0);
                int py = 2 * (q >> 1) + (si.h4 == 1 ? (si.w4 == 1 ? (sp >> 1) : sp) : 0);
                Mv mvd[2];
                code_partition(mx, my, px, py, si.w4, si.h4, PRED_L0, &done, mvd, py_, pcb, pcr,
                               nullptr);
                mb.mvd[0][q * 4 + sp] = mvd[0];
              }
            }
          }
        } else {
          // B slice
          int sel = n % 6;
          int k = n / 6;
          if (sel == 0) {
            mb.kind = MbKind::BDirect16x16;
            predict_direct(dm, mx, my, 0, 4, py_, pcb, pcr, &done, true);
          } else if (sel == 5) {
            mb.kind = MbKind::B16x16;
            mb.part_pred[0] = (k + sel) % 3;
            Mv mvd[2];
            code_partition(mx, my, 0, 0, 4, 4, mb.part_pred[0], &done, mvd, py_, pcb, pcr,
                           nullptr);
            mb.mvd[0][0] = mvd[0];
            mb.mvd[1][0] = mvd[1];
          } else if (sel == 1 || sel == 2) {
            mb.kind = sel == 1 ? MbKind::B16x8 : MbKind::B8x16;
            mb.part_pred[0] = (k + n) % 3;
            mb.part_pred[1] = (k / 3 + n / 2) % 3;
            for (int p = 0; p < 2; ++p) {
              Mv mvd[2];
              if (sel == 1) {
                code_partition(mx, my, 0, 2 * p, 4, 2, mb.part_pred[p], &done, mvd, py_, pcb, pcr,
                               nullptr);
              } else {
                code_partition(mx, my, 2 * p, 0, 2, 4, mb.part_pred[p], &done, mvd, py_, pcb, pcr,
                               nullptr);
              }
              mb.mvd[0][p] = mvd[0];
              mb.mvd[1][p] = mvd[1];
            }
          } else {
            mb.kind = MbKind::B8x8;
            for (int q = 0; q < 4; ++q) {
              int st = (k * 4 + q * 5 + n + 3 * cfg_.display) % 13;
              mb.sub_mb_type[q] = st;
              g_stats.bsub[st]++;
              if (st == B_SUB_DIRECT) {
                predict_direct(dm, mx, my, q, q + 1, py_, pcb, pcr, &done, true);
                continue;
              }
              SubMbInfo si = sub_mb_info(SliceType::B, st);
              for (int sp = 0; sp < si.num_parts; ++sp) {
                int px = 2 * (q & 1) + (si.w4 == 1 ? (sp & 1) : 0);
                int py = 2 * (q >> 1) + (si.h4 == 1 ? (si.w4 == 1 ? (sp >> 1) : sp) : 0);
                Mv mvd[2];
                code_partition(mx, my, px, py, si.w4, si.h4, si.pred, &done, mvd, py_, pcb, pcr,
                               nullptr);
                mb.mvd[0][q * 4 + sp] = mvd[0];
                mb.mvd[1][q * 4 + sp] = mvd[1];
              }
            }
          }
        }
        int cl = code_inter_luma(mx, my, py_, qp, mb);
        int cc = code_chroma(mx, my, pcb, pcr, qp, false, mb);
        mb.cbp = cl | (cc << 4);
      }
    }

    bool pcm = mb.kind == MbKind::IPCM;
    if (!skip && !pcm) {
      // QP in force: mb_qp_delta exists only with residual or Intra16x16.
      bool has_dqp = mb.kind == MbKind::I16x16 || mb.cbp != 0;
      if (!has_dqp) qp = qp_prev_;
      mb.mb_qp_delta = qp - qp_prev_;
      // Size bound and level escapes: fall back to I_PCM.
      NzNeighbors nb = gather_nz(nz_, mx, my, avail(mx - 1, my, s), avail(mx, my - 1, s));
      bool ok = true;
      size_t bits = macroblock_bits(cfg_.type, mb, nb, &ok);
      if (!ok || bits > 3200) {
        g_stats.pcm_fallback++;
        // The motion of an inter MB is withdrawn: I_PCM is intra.
        for (int l = 0; l < 2; ++l) mf_.fill(l, mx * 4, my * 4, 4, 4, -1, Mv());
        make_pcm(mx, my, mb);
        pcm = true;
        inter = false;
      }
    }
    if (pcm) qp = qp_prev_;

    NzNeighbors nb = gather_nz(nz_, mx, my, avail(mx - 1, my, s), avail(mx, my - 1, s));
    NzCounts cnt;
    if (skip) {
      sd.skip();
      if (cfg_.type == SliceType::P) g_stats.count[ST_PSKIP]++;
      qp = qp_prev_;
    } else {
      bool ok = sd.mb(mb, nb, &cnt);
      check(ok, "MB written without escape overflow");
      switch (mb.kind) {
        case MbKind::I4x4: g_stats.count[ST_I4]++; break;
        case MbKind::I16x16: g_stats.count[ST_I16]++; break;
        case MbKind::IPCM: g_stats.count[ST_PCM]++; break;
        case MbKind::P16x16: g_stats.count[ST_P16x16]++; break;
        case MbKind::P16x8: g_stats.count[ST_P16x8]++; break;
        case MbKind::P8x16: g_stats.count[ST_P8x16]++; break;
        case MbKind::P8x8: g_stats.count[ST_P8x8]++; break;
        case MbKind::B16x16: g_stats.count[ST_B16x16]++; break;
        case MbKind::B16x8: g_stats.count[ST_B16x8]++; break;
        case MbKind::B8x16: g_stats.count[ST_B8x16]++; break;
        case MbKind::B8x8: g_stats.count[ST_B8x8]++; break;
        case MbKind::BDirect16x16: g_stats.count[ST_BDIRECT]++; break;
        default: break;
      }
    }
    nz_.mb[addr] = cnt;
    qp_prev_ = qp;

    di.intra = !inter && !skip;
    di.pcm = pcm;
    di.qp = qp;
    di.nz = 0;
    for (int i = 0; i < 16; ++i)
      if (cnt.luma[i]) di.nz |= uint16_t(1u << i);
    for (int l = 0; l < 2; ++l) {
      for (int i = 0; i < 16; ++i) {
        int r = mf_.ref(l, mx * 4 + (i & 3), my * 4 + (i >> 2));
        di.ref_pic[l][i] = (di.intra || r < 0) ? -1 : ref_id_[l];
        di.mv[l][i] = mf_.mv(l, mx * 4 + (i & 3), my * 4 + (i >> 2));
      }
    }
    if (inter) {
      for (int blk = 0; blk < 16; ++blk)
        i4mode_[size_t(my * 4 + blk_y(blk)) * kWmb * 4 + mx * 4 + blk_x(blk)] = -1;
    }
    if (mb.kind == MbKind::I16x16) {
      for (int blk = 0; blk < 16; ++blk)
        i4mode_[size_t(my * 4 + blk_y(blk)) * kWmb * 4 + mx * 4 + blk_x(blk)] = -1;
    }
  }

  const PicCfg& cfg_;
  const Frame& src_;
  const Frame* ref0_;
  const Frame* ref1_;
  const MotionField* col_;   // motion of RefPicList1[0] (B slices)
  int ref_id_[2];
  Frame rec_;
  NzMap nz_;
  MotionField mf_;
  std::vector<DbfMbInfo> dbf_;
  std::vector<DbfSliceParams> dbf_slices_;
  std::vector<int> i4mode_;
  std::vector<int> slice_of_;
  int qp_prev_ = 26;
  int counter_ = 0;
  int part_counter_ = 0;
  int chroma_counter_ = 0;
};

bool run_stream_test() {
  // Coding order I0 P2 B1 P4 B3 P6 B5 (display indices). B frames use L0 = past, L1 = future
  // reference; the DPB must hold both, so max_num_ref_frames is 2 here.
  std::vector<PicCfg> pics = {
    {SliceType::I, 0, 0, true, 24, {{0, 0, 0, 0}, {2, 0, 2, -1}}},
    {SliceType::P, 2, 1, false, 28, {{0, 0, -1, 2}}},
    {SliceType::B, 1, 2, false, 30, {{0, 2, 0, 0}, {1, 2, 1, 1}, {2, 2, -2, 0}, {3, 2, 3, 3}}},
    {SliceType::P, 4, 2, false, 22, {{0, 1, 0, 0}, {2, 0, -3, 3}}},
    {SliceType::B, 3, 3, false, 34, {{0, 0, 0, 0}}},
    {SliceType::P, 6, 3, false, 44, {{0, 0, 0, 0}}},
    {SliceType::B, 5, 4, false, 26, {{0, 0, -1, -1}, {2, 0, -1, -1}}},
  };
  VectorSink file;
  RingSink ring(257);   // the stream passes through a small ring with wraparound
  NalWriter nal(ring);
  auto drain = [&]() {
    while (ring.used() > 0 || ring.backlog() > 0) {
      size_t n = ring.used();
      std::vector<uint8_t> b = ring.peek(n);
      file.data.insert(file.data.end(), b.begin(), b.end());
      ring.release(n);
    }
  };
  SpsParams sps = sps_for_size(kWidth, kHeight, 30);
  sps.max_num_ref_frames = 2;
  PpsParams pps;
  pps.chroma_qp_index_offset = kChromaQpOffset;
  {
    BitWriter b;
    write_sps(b, sps);
    nal.write(3, NAL_SPS, b);
    BitWriter p;
    write_pps(p, pps);
    nal.write(3, NAL_PPS, p);
  }
  drain();

  std::vector<Frame> recon(kFrames);
  std::vector<MotionField> fields(kFrames);
  std::vector<Frame> srcs;
  for (int t = 0; t < kFrames; ++t) srcs.push_back(make_source(t));
  int last_ref = -1;
  int prev_ref = -1;
  for (const PicCfg& pc : pics) {
    const Frame* r0 = nullptr;
    const Frame* r1 = nullptr;
    int id0 = -1;
    int id1 = -1;
    if (pc.type == SliceType::P) {
      r0 = &recon[size_t(last_ref)];
      id0 = last_ref;
    } else if (pc.type == SliceType::B) {
      r0 = &recon[size_t(prev_ref)];
      id0 = prev_ref;
      r1 = &recon[size_t(last_ref)];
      id1 = last_ref;
    }
    const MotionField* col = pc.type == SliceType::B ? &fields[size_t(last_ref)] : nullptr;
    PictureCoder pcd(pc, srcs[size_t(pc.display)], r0, r1, id0, id1, col);
    recon[size_t(pc.display)] = pcd.code(nal);
    fields[size_t(pc.display)] = pcd.motion();
    drain();
    if (pc.type != SliceType::B) {
      prev_ref = last_ref;
      last_ref = pc.display;
    }
  }
  check(ring.wraps > 5, "stream ring wrapped");

  FILE* fp = std::fopen("fvm_selftest.264", "wb");
  if (!fp) {
    check(false, "cannot write fvm_selftest.264");
    return false;
  }
  std::fwrite(file.data.data(), 1, file.data.size(), fp);
  std::fclose(fp);
  std::printf("stream: %zu bytes, %d frames %dx%d\n", file.data.size(), kFrames, kWidth, kHeight);

  std::remove("fvm_selftest.yuv");
  std::remove("fvm_selftest.err");
  int rc = std::system(
      "ffmpeg -nostdin -hide_banner -v error -err_detect +crccheck+bitstream+buffer+explode "
      "-i fvm_selftest.264 -fps_mode passthrough -f rawvideo -pix_fmt yuv420p "
      "-y fvm_selftest.yuv 2> fvm_selftest.err");
  if (rc != 0) {
    check(false, "ffmpeg failed or is missing (exit status " + std::to_string(rc) + ")");
    return false;
  }
  FILE* ef = std::fopen("fvm_selftest.err", "rb");
  if (ef) {
    char buf[4096];
    size_t n = std::fread(buf, 1, sizeof(buf) - 1, ef);
    buf[n] = 0;
    std::fclose(ef);
    if (n > 0) {
      std::printf("ffmpeg messages:\n%s\n", buf);
      check(false, "ffmpeg reported errors");
    }
  } else {
    check(false, "no ffmpeg error log");
  }
  FILE* yf = std::fopen("fvm_selftest.yuv", "rb");
  if (!yf) {
    check(false, "no decoded output");
    return false;
  }
  std::vector<uint8_t> dec;
  {
    uint8_t buf[65536];
    size_t n;
    while ((n = std::fread(buf, 1, sizeof(buf), yf)) > 0) dec.insert(dec.end(), buf, buf + n);
    std::fclose(yf);
  }
  const int cw = kWidth / 2;
  const int ch = kHeight / 2;
  const size_t fsize = size_t(kWidth) * kHeight + 2 * size_t(cw) * ch;
  check(dec.size() == kFrames * fsize, "decoded size " + std::to_string(dec.size()) +
        " expected " + std::to_string(kFrames * fsize));
  if (dec.size() != kFrames * fsize) return false;
  for (int t = 0; t < kFrames; ++t) {
    const uint8_t* d = dec.data() + size_t(t) * fsize;
    int mism = 0;
    int first_x = -1;
    int first_y = -1;
    int first_c = -1;
    for (int c = 0; c < 3; ++c) {
      const Plane& p = c == 0 ? recon[size_t(t)].y : (c == 1 ? recon[size_t(t)].cb
                                                              : recon[size_t(t)].cr);
      int w = c == 0 ? kWidth : cw;
      int h = c == 0 ? kHeight : ch;
      for (int y = 0; y < h; ++y) {
        for (int x = 0; x < w; ++x) {
          if (*d++ != p.at(x, y)) {
            if (mism == 0) {
              first_x = x;
              first_y = y;
              first_c = c;
            }
            ++mism;
          }
        }
      }
    }
    if (mism) {
      std::printf("frame %d: %d mismatching samples, first at plane %d (%d, %d)\n", t, mism,
                  first_c, first_x, first_y);
    }
    check(mism == 0, "frame " + std::to_string(t) + " bit-exact with ffmpeg");
  }
  return true;
}

void report_coverage() {
  static const char* names[ST_MAX] = {"I4x4", "I16x16", "I_PCM", "P_Skip", "P16x16", "P16x8",
                                      "P8x16", "P8x8", "B16x16", "B16x8", "B8x16", "B8x8",
                                      "B_Skip", "B_Direct16x16"};
  std::printf("MB types:");
  for (int i = 0; i < ST_MAX; ++i) std::printf(" %s=%d", names[i], g_stats.count[i]);
  std::printf("\nIntra4x4 modes:");
  for (int i = 0; i < 9; ++i) std::printf(" %d", g_stats.i4modes[i]);
  std::printf("\nIntra16x16 modes:");
  for (int i = 0; i < 4; ++i) std::printf(" %d", g_stats.i16modes[i]);
  std::printf("\nchroma modes:");
  for (int i = 0; i < 4; ++i) std::printf(" %d", g_stats.cmodes[i]);
  std::printf("\nMV fractions (x + 4y):");
  for (int i = 0; i < 16; ++i) std::printf(" %d", g_stats.frac[i]);
  std::printf("\nP sub_mb_types:");
  for (int i = 0; i < 4; ++i) std::printf(" %d", g_stats.psub[i]);
  std::printf("\nB sub_mb_types:");
  for (int i = 0; i < 13; ++i) std::printf(" %d", g_stats.bsub[i]);
  std::printf("\nI_PCM fallbacks: %d\n", g_stats.pcm_fallback);
  // The stream must actually exercise these paths for its comparison to mean anything.
  for (int i = 0; i < ST_MAX; ++i) check(g_stats.count[i] > 0, std::string("MB type ") + names[i]);
  for (int i = 0; i < 9; ++i) check(g_stats.i4modes[i] > 0, "Intra4x4 mode " + std::to_string(i));
  for (int i = 0; i < 4; ++i) check(g_stats.i16modes[i] > 0, "Intra16x16 mode " + std::to_string(i));
  for (int i = 0; i < 4; ++i) check(g_stats.cmodes[i] > 0, "chroma mode " + std::to_string(i));
  for (int i = 0; i < 16; ++i) check(g_stats.frac[i] > 0, "MV fraction " + std::to_string(i));
  for (int i = 0; i < 4; ++i) check(g_stats.psub[i] > 0, "P sub_mb_type used " + std::to_string(i));
  for (int i = 0; i < 13; ++i) check(g_stats.bsub[i] > 0, "B sub_mb_type used " + std::to_string(i));
}

}  // namespace

int main() {
  test_exp_golomb();
  int f1 = g_failures;
  std::printf("exp-Golomb: %s\n", f1 ? "FAIL" : "ok");
  test_emulation_prevention();
  int f2 = g_failures;
  std::printf("emulation prevention: %s\n", f2 > f1 ? "FAIL" : "ok");
  test_tables();
  test_rules();
  int f3 = g_failures;
  std::printf("tables, bS and MVP rules: %s\n", f3 > f2 ? "FAIL" : "ok");
  try {
    run_stream_test();
  } catch (const std::exception& e) {
    check(false, std::string("exception: ") + e.what());
  }
  report_coverage();
  std::printf("stream: %s\n", g_failures > f3 ? "FAIL" : "ok");
  if (g_failures) {
    std::printf("%d check(s) failed\nTEST FAILED fvm_selftest\n", g_failures);
    return 1;
  }
  std::printf("TEST PASSED fvm_selftest\n");
  return 0;
}
