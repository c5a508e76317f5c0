// fv_fme_ut_pkg: classes of the fractional-search testbench (one class per included file) and
// the DPI-C imports of its model glue (fv_fme_ut_dpi.cpp, linked with the model library).
package fv_fme_ut_pkg;
  import fv_ut_pkg::*;
  import fv_fme_ut_defs_pkg::*;

  // Configuration, stimulus frame, padded reference, current luma, the model's motion search
  import "DPI-C" function int fmeut_cfg(int sensor);
  import "DPI-C" function int fmeut_frame(
    int w,
    int h,
    int tex,
    int level,
    int dx,
    int dy,
    int noise,
    int seed
  );
  import "DPI-C" function int fmeut_ref(
    int list,
    int x,
    int y
  );
  import "DPI-C" function int fmeut_cur(
    int x,
    int y
  );
  import "DPI-C" function int fmeut_search(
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
    int bt1,
    int fme_on
  );
  import "DPI-C" function int fmeut_get(
    int field,
    int l,
    int p,
    int k
  );

  typedef class fv_fme_ut_mb;

  `include "fv_fme_ut_frame.svh"
  `include "fv_fme_ut_trk.svh"
  `include "fv_fme_ut_mb.svh"
  `include "fv_fme_ut_gen.svh"
  `include "fv_fme_ut_ftab.svh"
  `include "fv_fme_ut_rfn.svh"
  `include "fv_fme_ut_md.svh"
  `include "fv_fme_ut_env.svh"
  `include "fv_fme_ut_test.svh"
  `include "fv_fme_ut_test_byp.svh"
  `include "fv_fme_ut_test_frac.svh"
endpackage
