// Fulmar-VENC reference model: configuration constants (rtl/include/fv_cfg_*.vh and the
// derived belt constants of fv_belt.vh), the MB coding order of a frame (doc/architecture.rst,
// MB coding order), slices, and the belt position rule (doc/belt.rst, belt position).
#ifndef FVM_SCHED_H
#define FVM_SCHED_H

#include <cstdint>
#include <vector>

namespace fvm {

// One shipped configuration: the CFG_* values the model needs and the belt constants derived
// from them with the formulas of fv_belt.vh.
struct EncConfig {
  bool sensor = false;          // false: multi-camera, true: sensor-node
  int max_width = 4096;
  int max_height = 2304;
  int p_srx = 128, p_sry = 64;  // P search range, full-pel
  int b_srx = 64, b_sry = 32;   // B search range per list, full-pel
  int p_rows = 256, p_cols = 512;
  int b_rows = 160, b_cols = 400;
  int group_rows = 4;
  int group_skew = 2;
  bool rows_in_turn = false;
  // Derived (fv_belt.vh).
  int seg_mbrows = 4;
  int span = 7;
  int avg_excl = 32;
  struct Belt {
    int rows, cols, tr, tc, k, ft, slide, clamp_x, cy_min, cy_max, top_ofs, srx, sry;
  };
  Belt p{}, b{};
  const Belt& belt(bool bframe) const { return bframe ? b : p; }

  static EncConfig multicam();
  static EncConfig sensor_node();
  void derive();
};

// One MB of the coding order.
struct MbOrder {
  int mbx;
  int mby;
  int pos;       // coding-order position in the frame
  int group;     // group index
  int grow;      // row inside the group
};

// Coding order of a frame of wmb x hmb MBs: groups of cfg.group_rows rows top to bottom, in
// each group column steps t with row r coding x = t - S r (S = group_skew, or W in
// rows-in-turn order).
std::vector<MbOrder> coding_order(const EncConfig& cfg, int wmb, int hmb);

// Coding-order position q(x, r) of an MB inside a group of rg rows and width w, skew s
// (the closed formula of doc/architecture.rst; coding_order() checks itself against it).
int group_position(int x, int r, int rg, int w, int s);

// Slice of an MB row for slice height code slh (0 one row, 1 one group, 2 whole frame).
int slice_of_row(int mby, int slh, int group_rows);
bool row_starts_slice(int mby, int slh, int group_rows);

// Belt top row (luma rows, multiple of 16) of a segment whose top pixel row is ys, for a
// group offset d16 (16-row units), frame height hmb MBs (doc/belt.rst, belt position).
int belt_top(const EncConfig::Belt& bt, int ys, int d16, int hmb);

// Group offset d16 from the counted MBs of the previous group: n MBs, sum s of their
// vertical MVs (quarter-pel). q = min(6, floor((|s| + 32 n) / (64 n))), signed as s.
int belt_d16(int64_t s, int n);

// VMAX of the level clamp (doc/algorithms-me.rst, search center, level clamp).
int level_vmax(int level_idc);

}  // namespace fvm

#endif
