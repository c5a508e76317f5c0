// fv_rfn_ut_pkg: classes of the refinement testbench (one class per included file) and the
// DPI-C imports of its model glue (fv_rfn_ut_dpi.cpp, linked with the model library).
package fv_rfn_ut_pkg;
  import fv_ut_pkg::*;
  import fv_rfn_ut_defs_pkg::*;

  // Configuration, stimulus frame, padded reference, current luma, the model's motion search
  import "DPI-C" function int rfnut_cfg(int sensor);
  import "DPI-C" function int rfnut_frame(
    int w,
    int h,
    int tex,
    int level,
    int dx,
    int dy,
    int noise,
    int seed
  );
  import "DPI-C" function int rfnut_ref(
    int list,
    int x,
    int y
  );
  import "DPI-C" function int rfnut_cur(
    int x,
    int y
  );
  import "DPI-C" function int rfnut_search(
    int bframe,
    int mbx,
    int mby,
    int qp,
    int level_idc,
    int pmv0x,
    int pmv0y,
    int pmv1x,
    int pmv1y,
    int bt0,
    int bt1
  );
  import "DPI-C" function int rfnut_get(
    int field,
    int l,
    int p,
    int k
  );

  typedef class fv_rfn_ut_src;

  `include "fv_rfn_ut_frame.svh"
  `include "fv_rfn_ut_mb.svh"
  `include "fv_rfn_ut_trk.svh"
  `include "fv_rfn_ut_gen.svh"
  `include "fv_rfn_ut_src.svh"
  `include "fv_rfn_ut_irc.svh"
  `include "fv_rfn_ut_brd.svh"
  `include "fv_rfn_ut_fme.svh"
  `include "fv_rfn_ut_env.svh"
endpackage
