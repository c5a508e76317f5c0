// fv_src_ut_dpi: DPI-C glue of the source fetch testbench. Holds one source picture per frame
// tag (the bytes of its planes, as the testbench's memory holds them) and computes the coded
// MB pixels with the reference model's source fetch (fvm::source_fetch: crop and edge
// replication of doc/formats.rst, source picture) and the 6-bit 4x4 averages with the model's
// fvm::sub6 (doc/algorithms-me.rst, 4x4 averaging to 6-bit pixels). Only int scalars cross the
// boundary; a call with an index outside the picture returns -1.
#include <cstdint>
#include <vector>

#include "fvm_enc.h"
#include "fvm_me.h"

namespace {

constexpr int kTags = 4;

struct Picture {
  int y_stride = 0;
  int c_stride = 0;
  int nv12 = 1;
  int crop_x = 0;
  int crop_y = 0;
  int crop_w = 0;
  int crop_h = 0;
  std::vector<uint8_t> plane[3];  // luma, Cb (NV12: CbCr), Cr (I420)
  fvm::Frame coded;
  bool fetched = false;
};

Picture g_pic[kTags];

bool tag_ok(int tag) { return tag >= 0 && tag < kTags; }

}  // namespace

extern "C" {

// Starts the picture of a tag: geometry and the byte counts of its three planes.
int srcut_pic_begin(int tag, int y_stride, int c_stride, int nv12, int crop_x, int crop_y,
                    int crop_w, int crop_h, int y_bytes, int u_bytes, int v_bytes) {
  if (!tag_ok(tag)) return -1;
  Picture& p = g_pic[tag];
  p.y_stride = y_stride;
  p.c_stride = c_stride;
  p.nv12 = nv12;
  p.crop_x = crop_x;
  p.crop_y = crop_y;
  p.crop_w = crop_w;
  p.crop_h = crop_h;
  p.plane[0].assign(size_t(y_bytes), 0);
  p.plane[1].assign(size_t(u_bytes), 0);
  p.plane[2].assign(size_t(v_bytes), 0);
  p.fetched = false;
  return 0;
}

// One byte of a plane, at its offset from the plane base.
int srcut_pic_byte(int tag, int plane, int offset, int value) {
  if (!tag_ok(tag) || plane < 0 || plane > 2) return -1;
  std::vector<uint8_t>& v = g_pic[tag].plane[plane];
  if (offset < 0 || size_t(offset) >= v.size()) return -1;
  v[size_t(offset)] = uint8_t(value);
  return 0;
}

// Runs the model's source fetch on the picture of a tag.
int srcut_pic_fetch(int tag) {
  if (!tag_ok(tag)) return -1;
  Picture& p = g_pic[tag];
  const uint8_t* cr = p.nv12 ? nullptr : p.plane[2].data();
  p.coded = fvm::source_fetch(p.plane[0].data(), p.plane[1].data(), cr, p.y_stride, p.c_stride,
                              p.nv12 != 0, p.crop_x, p.crop_y, p.crop_w, p.crop_h);
  p.fetched = true;
  return 0;
}

// Coded pixel (x, y) of plane 0 (luma), 1 (Cb) or 2 (Cr) of the picture of a tag.
int srcut_pix(int tag, int plane, int x, int y) {
  if (!tag_ok(tag) || !g_pic[tag].fetched || plane < 0 || plane > 2) return -1;
  const fvm::Frame& f = g_pic[tag].coded;
  const fvm::Plane& pl = plane == 0 ? f.y : (plane == 1 ? f.cb : f.cr);
  if (x < 0 || y < 0 || x >= pl.width || y >= pl.height) return -1;
  return pl.at(x, y);
}

// Subsampled pixel (i, j) of MB (mbx, mby): the model's 6-bit average of the 4x4 luma block.
int srcut_sub(int tag, int mbx, int mby, int i, int j) {
  if (!tag_ok(tag) || !g_pic[tag].fetched) return -1;
  const fvm::Plane& y = g_pic[tag].coded.y;
  int x0 = 16 * mbx + 4 * i;
  int y0 = 16 * mby + 4 * j;
  if (x0 < 0 || y0 < 0 || x0 + 4 > y.width || y0 + 4 > y.height) return -1;
  uint8_t b[16];
  for (int r = 0; r < 4; ++r) {
    for (int c = 0; c < 4; ++c) b[4 * r + c] = y.at(x0 + c, y0 + r);
  }
  return fvm::sub6(b, 4);
}

}  // extern "C"
