// fv_rfc_ut_pkg: configuration constants and classes of the sliding reference cache testbench
// (one class per included file). The configuration is that of the build: FV_RFC_UT_SENSOR
// selects sensor-node, else multi-camera. Geometry names are doc/belt.rst's (K, TR, NTC,
// ROWS, TOP_OFS); every expected value comes from the classes' own model of doc/belt.rst
// (reference frames, boundary padding, 4x4 averaging, fill order), never from the design.
package fv_rfc_ut_pkg;
  import fv_ut_pkg::*;

`ifdef FV_RFC_UT_SENSOR
  `include "fv_cfg_sensor.vh"
  localparam string CFG_NAME = "sensor-node";
`else
  `include "fv_cfg_multicam.vh"
  localparam string CFG_NAME = "multi-camera";
`endif
  `include "fv_cfg_derived.vh"
  `include "fv_defs.vh"
  `include "fv_if.vh"
  `include "fv_belt.vh"

  // Frame types as integers (FV_FTYPE_*)
  localparam int FT_I = int'(FV_FTYPE_I);
  localparam int FT_P = int'(FV_FTYPE_P);
  localparam int FT_B = int'(FV_FTYPE_B);
  // Belt geometry per frame kind (0: P, 1: B), doc/belt.rst, Geometry
  localparam int GEO_K[2] = '{FV_BELT_P_K, FV_BELT_B_K};
  localparam int GEO_TR[2] = '{FV_BELT_P_TR, FV_BELT_B_TR};
  localparam int GEO_NTC[2] = '{FV_BELT_P_TC, FV_BELT_B_TC};
  localparam int GEO_ROWS[2] = '{CFG_P_BELT_ROWS, CFG_B_BELT_ROWS};
  localparam int GEO_TOP[2] = '{FV_BELT_P_TOP_OFS, FV_BELT_B_TOP_OFS};
  // Coding order: skew S of doc/architecture.rst (MB coding order); rows in turn use S = W
  localparam bit RIT = (CFG_ROWS_IN_TURN != 0);
  // Block-read pipeline: response sampled at edge t + 7 when granted at once, and a waiting
  // request is granted after at most three other accesses (doc/refc.rst, Full-resolution
  // store)
  localparam longint BRD_LAT = 7;
  localparam longint BRD_WAIT_MAX = 3;
  // Stage budget of doc/architecture.rst (cycles per MB) and MBs coded per tile column:
  // a wavefront column step codes up to four MBs, a rows-in-turn segment one per column
  localparam int MB_BUDGET = 200;
  localparam int COL_BUDGET = RIT ? MB_BUDGET : MB_BUDGET * CFG_GROUP_ROWS;

  // Content of a belt tile column for the read checks (fv_rfc_seg::expect_col)
  localparam int EXP_REF = 0;
  localparam int EXP_ZERO = 1;
  localparam int EXP_EITHER = 2;

  // Tile column of a pixel column (floor division by 16)
  function automatic int tile_col(int x);
    return (x >= 0) ? x / 16 : -((15 - x) / 16);
  endfunction

  // Segment number of the latest fill read taken by the memory model (fv_rfc_mem), for the
  // count of reads of an older segment during the next one's fill
  int fill_seg_latest = -1;
  // Segment number of the latest tile whose last beat the fill writer has taken (the tile then
  // moves to the write buffer and is written into the belt in the next cycles), for the count
  // of reads of an older segment issued after the next one's first fill write
  int fill_wr_seg_latest = -1;
  // Ring positions counted without wrap (doc/belt.rst, Physical columns and the column ring):
  // the next segment's base position B and the left bound's position L_pos, which the lease
  // driver moves at the releases of bottom-row MBs (doc/refc.rst, Release). A restart of the
  // ring at a change of frame kind waits until nothing is live, so it changes no difference
  // of positions and the count simply continues.
  longint ring_next = 0;
  longint ring_lpos = 0;

  typedef class fv_rfc_pic;
  typedef class fv_rfc_seg;
  `include "fv_rfc_ref.svh"
  `include "fv_rfc_mb.svh"
  `include "fv_rfc_seg.svh"
  `include "fv_rfc_pic.svh"
  `include "fv_rfc_mem.svh"
  `include "fv_rfc_brd_port.svh"
  `include "fv_rfc_srd_port.svh"
  `include "fv_rfc_lease_drv.svh"
  `include "fv_rfc_sch_drv.svh"
endpackage
