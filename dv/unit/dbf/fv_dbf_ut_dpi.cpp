// fv_dbf_ut_dpi: DPI-C glue of the deblocking-filter unit testbench. The expected deblocked
// reconstruction of a frame (doc/algorithms-coding.rst, deblocking) from the reference model
// library (dv/model, libfvm.a, fvm::deblock_frame). Frames are held by a handle, so that
// several frames can be in flight in the test. Only int scalars cross the boundary: create
// the frame, set the unfiltered samples, the per-MB data and the slice parameters, run, read
// the filtered samples one by one. The boundary strengths of the frames are counted (from the
// model's boundary_strength), so that the test can show that every bS value occurs, and so are
// the motion-decided segments whose blocks use one picture through both lists.
#include <cstdio>
#include <cstdlib>
#include <map>
#include <stdexcept>
#include <vector>

#include "fvm_deblock.h"
#include "fvm_types.h"

namespace {

struct DbfFrame {
  fvm::Frame frame;
  std::vector<fvm::DbfMbInfo> mbs;
  std::vector<fvm::DbfSliceParams> slices;
  int wmb = 0;
  int hmb = 0;
  int cqpo = 0;
};

std::map<int, DbfFrame> g_frames;
long g_bs[5] = {};  // boundary strengths of the luma edge segments of the counted frames
// Motion-decided segments (both blocks inter, no coefficients) with one picture in both lists:
// [0][bS] one MV each from different lists; [1][bS] two MVs each, pairing by list far and
// crossed pairing near; [2][bS] two MVs each, other MVs
long g_same[3][2] = {};

bool mv_far(const fvm::Mv& a, const fvm::Mv& b) {
  return std::abs(a.x - b.x) >= 4 || std::abs(a.y - b.y) >= 4;
}

// Classifies a segment for g_same (-1: not counted)
int same_kind(const fvm::DbfMbInfo& p, int bp, const fvm::DbfMbInfo& q, int bq) {
  if (p.intra || q.intra || ((p.nz >> bp) & 1) || ((q.nz >> bq) & 1)) return -1;
  int p0 = p.ref_pic[0][bp];
  int p1 = p.ref_pic[1][bp];
  int q0 = q.ref_pic[0][bq];
  int q1 = q.ref_pic[1][bq];
  if ((p0 >= 0) != (p1 >= 0) && (q0 >= 0) != (q1 >= 0)) {
    // one MV each: counted when the lists differ and the picture is the same
    if ((p0 >= 0) == (q0 >= 0)) return -1;
    return (p0 >= 0 ? p0 : p1) == (q0 >= 0 ? q0 : q1) ? 0 : -1;
  }
  if (p0 < 0 || p1 < 0 || q0 < 0 || q1 < 0) return -1;
  if (p0 != p1 || q0 != q1 || p0 != q0) return -1;
  bool straight = mv_far(p.mv[0][bp], q.mv[0][bq]) || mv_far(p.mv[1][bp], q.mv[1][bq]);
  bool crossed = mv_far(p.mv[0][bp], q.mv[1][bq]) || mv_far(p.mv[1][bp], q.mv[0][bq]);
  return (straight && !crossed) ? 1 : 2;
}

fvm::Plane* plane_of(DbfFrame& f, int plane) {
  return plane == 0 ? &f.frame.y : (plane == 1 ? &f.frame.cb : &f.frame.cr);
}

// Counts the boundary strength of every luma edge segment of the frame with a neighbor on
// both sides (internal edges, left and top MB edges; whether the idc filters the edge aside).
void count_bs(const DbfFrame& f) {
  for (int my = 0; my < f.hmb; ++my) {
    for (int mx = 0; mx < f.wmb; ++mx) {
      const fvm::DbfMbInfo& q = f.mbs[size_t(my) * size_t(f.wmb) + size_t(mx)];
      for (int dir = 0; dir < 2; ++dir) {
        for (int e = 0; e < 4; ++e) {
          if (e == 0 && (dir == 0 ? mx == 0 : my == 0)) continue;
          const fvm::DbfMbInfo& p =
              e != 0 ? q
                     : f.mbs[size_t(my - dir) * size_t(f.wmb) + size_t(mx - (dir == 0 ? 1 : 0))];
          for (int k = 0; k < 4; ++k) {
            int bq = dir == 0 ? e + 4 * k : k + 4 * e;
            int bp;
            if (dir == 0) bp = e == 0 ? 3 + 4 * k : e - 1 + 4 * k;
            else bp = e == 0 ? k + 12 : k + 4 * (e - 1);
            int bs = fvm::boundary_strength(p, bp, q, bq, e == 0);
            if (bs >= 0 && bs <= 4) ++g_bs[bs];
            int sk = same_kind(p, bp, q, bq);
            if (sk >= 0 && bs <= 1) ++g_same[sk][bs];
          }
        }
      }
    }
  }
}

}  // namespace

extern "C" {

// New frame of wmb x hmb MBs with chroma_qp_index_offset cqpo and nslices slices.
void dbfut_new(int id, int wmb, int hmb, int cqpo, int nslices) {
  DbfFrame& f = g_frames[id];
  f.frame = fvm::Frame(16 * wmb, 16 * hmb);
  f.mbs.assign(size_t(wmb) * size_t(hmb), fvm::DbfMbInfo());
  f.slices.assign(size_t(nslices), fvm::DbfSliceParams());
  f.wmb = wmb;
  f.hmb = hmb;
  f.cqpo = cqpo;
}

void dbfut_free(int id) { g_frames.erase(id); }

// Slice parameters of slice s.
void dbfut_slice(int id, int s, int idc, int alpha_div2, int beta_div2) {
  DbfFrame& f = g_frames.at(id);
  fvm::DbfSliceParams& p = f.slices.at(size_t(s));
  p.disable_deblocking_filter_idc = idc;
  p.slice_alpha_c0_offset_div2 = alpha_div2;
  p.slice_beta_offset_div2 = beta_div2;
}

// Unfiltered sample (x, y) of plane 0 (luma), 1 (Cb), 2 (Cr).
void dbfut_px(int id, int plane, int x, int y, int v) {
  plane_of(g_frames.at(id), plane)->at(x, y) = uint8_t(v);
}

// MB (mbx, mby): kind flags, QP_Y, slice index.
void dbfut_mb(int id, int mbx, int mby, int intra, int pcm, int qp, int slice) {
  DbfFrame& f = g_frames.at(id);
  fvm::DbfMbInfo& m = f.mbs.at(size_t(mby) * size_t(f.wmb) + size_t(mbx));
  m.intra = intra != 0;
  m.pcm = pcm != 0;
  m.qp = qp;
  m.slice = slice;
}

// Luma 4x4 block at (x4, y4) of the MB: non-zero coefficients, and per list the reference
// picture (-1: list unused) and MV.
void dbfut_blk(int id, int mbx, int mby, int x4, int y4, int nz, int ref0, int mvx0, int mvy0,
               int ref1, int mvx1, int mvy1) {
  DbfFrame& f = g_frames.at(id);
  fvm::DbfMbInfo& m = f.mbs.at(size_t(mby) * size_t(f.wmb) + size_t(mbx));
  int b = x4 + 4 * y4;
  if (nz != 0) m.nz = uint16_t(m.nz | (1u << b));
  else m.nz = uint16_t(m.nz & ~(1u << b));
  m.ref_pic[0][b] = ref0;
  m.ref_pic[1][b] = ref1;
  m.mv[0][b] = fvm::Mv(mvx0, mvy0);
  m.mv[1][b] = fvm::Mv(mvx1, mvy1);
}

// Filters the frame in place; with count, adds its boundary strengths to the counts of
// dbfut_bs_count. Returns 0, or -1 when the model rejects the input.
int dbfut_run(int id, int count) {
  try {
    DbfFrame& f = g_frames.at(id);
    if (count != 0) count_bs(f);
    fvm::deblock_frame(f.frame, f.mbs, f.slices, f.cqpo);
  } catch (const std::exception& e) {
    std::printf("dbfut_run: model error: %s\n", e.what());
    return -1;
  }
  return 0;
}

// Sample (x, y) of plane 0, 1, 2 (after dbfut_run: deblocked).
int dbfut_get(int id, int plane, int x, int y) {
  return int(plane_of(g_frames.at(id), plane)->at(x, y));
}

// Luma edge segments counted with boundary strength bs (0..4).
int dbfut_bs_count(int bs) { return (bs >= 0 && bs <= 4) ? int(g_bs[bs]) : -1; }

// Motion-decided segments with one picture in both lists, of kind k (0..2, g_same) and bS 0, 1.
int dbfut_same_count(int k, int bs) {
  return (k >= 0 && k <= 2 && bs >= 0 && bs <= 1) ? int(g_same[k][bs]) : -1;
}

}  // extern "C"
