// Fulmar-VENC reference model: intra prediction.
#include "fvm_intra.h"

#include <stdexcept>

#include "fvm_cavlc.h"

namespace fvm {

bool intra4x4_mode_allowed(int mode, const Intra4x4Nbr& n) {
  switch (mode) {
    case I4_VERTICAL:
    case I4_DIAG_DOWN_LEFT:
    case I4_VERTICAL_LEFT: return n.avail_top;
    case I4_HORIZONTAL:
    case I4_HORIZONTAL_UP: return n.avail_left;
    case I4_DC: return true;
    case I4_DIAG_DOWN_RIGHT:
    case I4_VERTICAL_RIGHT:
    case I4_HORIZONTAL_DOWN: return n.avail_top && n.avail_left && n.avail_topleft;
    default: return false;
  }
}

bool intra16_mode_allowed(int mode, const Intra16Nbr& n) {
  switch (mode) {
    case I16_VERTICAL: return n.avail_top;
    case I16_HORIZONTAL: return n.avail_left;
    case I16_DC: return true;
    case I16_PLANE: return n.avail_top && n.avail_left && n.avail_topleft;
    default: return false;
  }
}

bool chroma_mode_allowed(int mode, const ChromaNbr& n) {
  switch (mode) {
    case IC_DC: return true;
    case IC_HORIZONTAL: return n.avail_left;
    case IC_VERTICAL: return n.avail_top;
    case IC_PLANE: return n.avail_top && n.avail_left && n.avail_topleft;
    default: return false;
  }
}

void predict_intra4x4(int mode, const Intra4x4Nbr& nin, uint8_t pred[16]) {
  if (!intra4x4_mode_allowed(mode, nin)) throw std::invalid_argument("Intra4x4 mode not allowed");
  Intra4x4Nbr n = nin;
  if (n.avail_top && !n.avail_topright) {
    for (int i = 4; i < 8; ++i) n.top[i] = n.top[3];
  }
  // P(x, y) for x, y in -1..7 of the neighbor set: p[x,-1] and p[-1,y].
  auto T = [&](int x) -> int { return x < 0 ? n.topleft : n.top[x]; };
  auto L = [&](int y) -> int { return y < 0 ? n.topleft : n.left[y]; };
  for (int y = 0; y < 4; ++y) {
    for (int x = 0; x < 4; ++x) {
      int v = 0;
      switch (mode) {
        case I4_VERTICAL: v = T(x); break;
        case I4_HORIZONTAL: v = L(y); break;
        case I4_DC: {
          int s = 0;
          if (n.avail_top && n.avail_left) {
            for (int i = 0; i < 4; ++i) s += T(i) + L(i);
            v = (s + 4) >> 3;
          } else if (n.avail_left) {
            for (int i = 0; i < 4; ++i) s += L(i);
            v = (s + 2) >> 2;
          } else if (n.avail_top) {
            for (int i = 0; i < 4; ++i) s += T(i);
            v = (s + 2) >> 2;
          } else {
            v = 128;
          }
          break;
        }
        case I4_DIAG_DOWN_LEFT:
          if (x == 3 && y == 3) {
            v = (T(6) + 3 * T(7) + 2) >> 2;
          } else {
            v = (T(x + y) + 2 * T(x + y + 1) + T(x + y + 2) + 2) >> 2;
          }
          break;
        case I4_DIAG_DOWN_RIGHT:
          if (x > y) {
            v = (T(x - y - 2) + 2 * T(x - y - 1) + T(x - y) + 2) >> 2;
          } else if (x < y) {
            v = (L(y - x - 2) + 2 * L(y - x - 1) + L(y - x) + 2) >> 2;
          } else {
            v = (T(0) + 2 * n.topleft + L(0) + 2) >> 2;
          }
          break;
        case I4_VERTICAL_RIGHT: {
          int z = 2 * x - y;
          if (z >= 0 && (z & 1) == 0) {
            v = (T(x - (y >> 1) - 1) + T(x - (y >> 1)) + 1) >> 1;
          } else if (z >= 0) {
            v = (T(x - (y >> 1) - 2) + 2 * T(x - (y >> 1) - 1) + T(x - (y >> 1)) + 2) >> 2;
          } else if (z == -1) {
            v = (L(0) + 2 * n.topleft + T(0) + 2) >> 2;
          } else {
            v = (L(y - 1) + 2 * L(y - 2) + L(y - 3) + 2) >> 2;
          }
          break;
        }
        case I4_HORIZONTAL_DOWN: {
          int z = 2 * y - x;
          if (z >= 0 && (z & 1) == 0) {
            v = (L(y - (x >> 1) - 1) + L(y - (x >> 1)) + 1) >> 1;
          } else if (z >= 0) {
            v = (L(y - (x >> 1) - 2) + 2 * L(y - (x >> 1) - 1) + L(y - (x >> 1)) + 2) >> 2;
          } else if (z == -1) {
            v = (L(0) + 2 * n.topleft + T(0) + 2) >> 2;
          } else {
            v = (T(x - 1) + 2 * T(x - 2) + T(x - 3) + 2) >> 2;
          }
          break;
        }
        case I4_VERTICAL_LEFT:
          if ((y & 1) == 0) {
            v = (T(x + (y >> 1)) + T(x + (y >> 1) + 1) + 1) >> 1;
          } else {
            v = (T(x + (y >> 1)) + 2 * T(x + (y >> 1) + 1) + T(x + (y >> 1) + 2) + 2) >> 2;
          }
          break;
        case I4_HORIZONTAL_UP: {
          int z = x + 2 * y;
          if (z < 5 && (z & 1) == 0) {
            v = (L(y + (x >> 1)) + L(y + (x >> 1) + 1) + 1) >> 1;
          } else if (z < 5) {
            v = (L(y + (x >> 1)) + 2 * L(y + (x >> 1) + 1) + L(y + (x >> 1) + 2) + 2) >> 2;
          } else if (z == 5) {
            v = (L(2) + 3 * L(3) + 2) >> 2;
          } else {
            v = L(3);
          }
          break;
        }
        default: break;
      }
      pred[x + 4 * y] = uint8_t(v);
    }
  }
}

void predict_intra16(int mode, const Intra16Nbr& n, uint8_t pred[256]) {
  if (!intra16_mode_allowed(mode, n)) throw std::invalid_argument("Intra16x16 mode not allowed");
  switch (mode) {
    case I16_VERTICAL:
      for (int y = 0; y < 16; ++y)
        for (int x = 0; x < 16; ++x) pred[x + 16 * y] = n.top[x];
      break;
    case I16_HORIZONTAL:
      for (int y = 0; y < 16; ++y)
        for (int x = 0; x < 16; ++x) pred[x + 16 * y] = n.left[y];
      break;
    case I16_DC: {
      int s = 0;
      int v;
      if (n.avail_top && n.avail_left) {
        for (int i = 0; i < 16; ++i) s += n.top[i] + n.left[i];
        v = (s + 16) >> 5;
      } else if (n.avail_left) {
        for (int i = 0; i < 16; ++i) s += n.left[i];
        v = (s + 8) >> 4;
      } else if (n.avail_top) {
        for (int i = 0; i < 16; ++i) s += n.top[i];
        v = (s + 8) >> 4;
      } else {
        v = 128;
      }
      for (int i = 0; i < 256; ++i) pred[i] = uint8_t(v);
      break;
    }
    case I16_PLANE: {
      auto T = [&](int x) -> int { return x < 0 ? n.topleft : n.top[x]; };
      auto L = [&](int y) -> int { return y < 0 ? n.topleft : n.left[y]; };
      int h = 0;
      int v = 0;
      for (int i = 0; i < 8; ++i) {
        h += (i + 1) * (T(8 + i) - T(6 - i));
        v += (i + 1) * (L(8 + i) - L(6 - i));
      }
      int a = 16 * (L(15) + T(15));
      int b = (5 * h + 32) >> 6;
      int c = (5 * v + 32) >> 6;
      for (int y = 0; y < 16; ++y)
        for (int x = 0; x < 16; ++x)
          pred[x + 16 * y] = clip1((a + b * (x - 7) + c * (y - 7) + 16) >> 5);
      break;
    }
    default: break;
  }
}

void predict_chroma(int mode, const ChromaNbr& n, uint8_t pred[64]) {
  if (!chroma_mode_allowed(mode, n)) throw std::invalid_argument("chroma mode not allowed");
  switch (mode) {
    case IC_DC:
      for (int by = 0; by < 2; ++by) {
        for (int bx = 0; bx < 2; ++bx) {
          int st = 0;
          int sl = 0;
          for (int i = 0; i < 4; ++i) {
            st += n.top[4 * bx + i];
            sl += n.left[4 * by + i];
          }
          int v;
          bool t = n.avail_top;
          bool l = n.avail_left;
          if (bx == by) {
            // Blocks (0,0) and (4,4): both sums when both available.
            if (t && l) v = (st + sl + 4) >> 3;
            else if (l) v = (sl + 2) >> 2;
            else if (t) v = (st + 2) >> 2;
            else v = 128;
          } else if (by == 0) {
            // Block (4,0): the top sum first.
            if (t) v = (st + 2) >> 2;
            else if (l) v = (sl + 2) >> 2;
            else v = 128;
          } else {
            // Block (0,4): the left sum first.
            if (l) v = (sl + 2) >> 2;
            else if (t) v = (st + 2) >> 2;
            else v = 128;
          }
          for (int y = 0; y < 4; ++y)
            for (int x = 0; x < 4; ++x) pred[(4 * bx + x) + 8 * (4 * by + y)] = uint8_t(v);
        }
      }
      break;
    case IC_HORIZONTAL:
      for (int y = 0; y < 8; ++y)
        for (int x = 0; x < 8; ++x) pred[x + 8 * y] = n.left[y];
      break;
    case IC_VERTICAL:
      for (int y = 0; y < 8; ++y)
        for (int x = 0; x < 8; ++x) pred[x + 8 * y] = n.top[x];
      break;
    case IC_PLANE: {
      auto T = [&](int x) -> int { return x < 0 ? n.topleft : n.top[x]; };
      auto L = [&](int y) -> int { return y < 0 ? n.topleft : n.left[y]; };
      int h = 0;
      int v = 0;
      for (int i = 0; i < 4; ++i) {
        h += (i + 1) * (T(4 + i) - T(2 - i));
        v += (i + 1) * (L(4 + i) - L(2 - i));
      }
      int a = 16 * (L(7) + T(7));
      int b = (34 * h + 32) >> 6;
      int c = (34 * v + 32) >> 6;
      for (int y = 0; y < 8; ++y)
        for (int x = 0; x < 8; ++x)
          pred[x + 8 * y] = clip1((a + b * (x - 3) + c * (y - 3) + 16) >> 5);
      break;
    }
    default: break;
  }
}

Intra4x4Nbr gather_intra4x4(const Plane& p, int x0, int y0, bool left, bool top, bool topleft,
                            bool topright) {
  Intra4x4Nbr n;
  n.avail_left = left;
  n.avail_top = top;
  n.avail_topleft = topleft;
  n.avail_topright = topright && top;
  if (top) {
    for (int i = 0; i < 4; ++i) n.top[i] = p.at(x0 + i, y0 - 1);
    for (int i = 4; i < 8; ++i) n.top[i] = n.avail_topright ? p.at(x0 + i, y0 - 1) : n.top[3];
  }
  if (left) {
    for (int i = 0; i < 4; ++i) n.left[i] = p.at(x0 - 1, y0 + i);
  }
  if (topleft) n.topleft = p.at(x0 - 1, y0 - 1);
  return n;
}

Intra16Nbr gather_intra16(const Plane& p, int x0, int y0, bool left, bool top, bool topleft) {
  Intra16Nbr n;
  n.avail_left = left;
  n.avail_top = top;
  n.avail_topleft = topleft;
  if (top) {
    for (int i = 0; i < 16; ++i) n.top[i] = p.at(x0 + i, y0 - 1);
  }
  if (left) {
    for (int i = 0; i < 16; ++i) n.left[i] = p.at(x0 - 1, y0 + i);
  }
  if (topleft) n.topleft = p.at(x0 - 1, y0 - 1);
  return n;
}

ChromaNbr gather_chroma(const Plane& p, int x0, int y0, bool left, bool top, bool topleft) {
  ChromaNbr n;
  n.avail_left = left;
  n.avail_top = top;
  n.avail_topleft = topleft;
  if (top) {
    for (int i = 0; i < 8; ++i) n.top[i] = p.at(x0 + i, y0 - 1);
  }
  if (left) {
    for (int i = 0; i < 8; ++i) n.left[i] = p.at(x0 - 1, y0 + i);
  }
  if (topleft) n.topleft = p.at(x0 - 1, y0 - 1);
  return n;
}

void intra4x4_block_avail(int blk, bool mb_a, bool mb_b, bool mb_c, bool mb_d, bool* left,
                          bool* top, bool* topleft, bool* topright) {
  int x4 = blk_x(blk);
  int y4 = blk_y(blk);
  *left = x4 > 0 || mb_a;
  *top = y4 > 0 || mb_b;
  if (x4 > 0 && y4 > 0) *topleft = true;
  else if (x4 > 0) *topleft = mb_b;
  else if (y4 > 0) *topleft = mb_a;
  else *topleft = mb_d;
  // Top-right block (x4 + 1, y4 - 1).
  if (y4 == 0) {
    *topright = x4 < 3 ? mb_b : mb_c;
  } else if (x4 == 3) {
    *topright = false;   // in the MB to the right, not yet decoded
  } else {
    // Inside the current MB: available when it precedes blk in decoding order.
    *topright = blk_index(x4 + 1, y4 - 1) < blk;
  }
}

}  // namespace fvm
