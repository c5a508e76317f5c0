// Fulmar-VENC reference model: common types (planes, frames, motion vectors, slice types).
#ifndef FVM_TYPES_H
#define FVM_TYPES_H

#include <cstddef>
#include <cstdint>
#include <vector>

namespace fvm {

// One 8-bit sample plane, row-major, stride equal to width.
struct Plane {
  int width = 0;
  int height = 0;
  std::vector<uint8_t> data;

  Plane() = default;
  Plane(int w, int h, uint8_t fill = 0) : width(w), height(h), data(std::size_t(w) * h, fill) {}
  uint8_t& at(int x, int y) { return data[std::size_t(y) * width + x]; }
  uint8_t at(int x, int y) const { return data[std::size_t(y) * width + x]; }
  // Sample with coordinates clamped into the plane (the standard's reference padding).
  uint8_t clamped(int x, int y) const {
    x = x < 0 ? 0 : (x >= width ? width - 1 : x);
    y = y < 0 ? 0 : (y >= height ? height - 1 : y);
    return data[std::size_t(y) * width + x];
  }
};

// A 4:2:0 frame: luma width x height, chroma width/2 x height/2 (coded size, multiple of 16).
struct Frame {
  Plane y;
  Plane cb;
  Plane cr;

  Frame() = default;
  Frame(int w, int h) : y(w, h), cb(w / 2, h / 2), cr(w / 2, h / 2) {}
  int width() const { return y.width; }
  int height() const { return y.height; }
};

// Motion vector in quarter luma samples (x then y).
struct Mv {
  int x = 0;
  int y = 0;
  Mv() = default;
  Mv(int x_, int y_) : x(x_), y(y_) {}
  bool operator==(const Mv& o) const { return x == o.x && y == o.y; }
  bool operator!=(const Mv& o) const { return !(*this == o); }
};

// slice_type values modulo 5, as in the standard.
enum class SliceType { P = 0, B = 1, I = 2 };

inline int clip3(int lo, int hi, int v) { return v < lo ? lo : (v > hi ? hi : v); }
inline uint8_t clip1(int v) { return uint8_t(v < 0 ? 0 : (v > 255 ? 255 : v)); }

}  // namespace fvm

#endif
