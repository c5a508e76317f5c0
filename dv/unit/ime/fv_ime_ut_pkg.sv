// fv_ime_ut_pkg: classes of the coarse-search testbench (one class per included file) and the
// DPI-C imports of its model glue (fv_ime_ut_dpi.cpp, linked with the model library).
package fv_ime_ut_pkg;
  import fv_ut_pkg::*;
  import fv_ime_ut_defs_pkg::*;

  // Configuration, pictures per frame and list, Cur6, Ref6 and the model's coarse search
  import "DPI-C" function int imeut_cfg(int sensor);
  import "DPI-C" function int imeut_ref(
    int pic,
    int list,
    int w,
    int h,
    int texture,
    int level,
    int seed
  );
  import "DPI-C" function int imeut_cur(
    int pic,
    int dx,
    int dy,
    int noise,
    int flat,
    int seed
  );
  import "DPI-C" function int imeut_cur6(
    int pic,
    int mbx,
    int mby,
    int i,
    int j
  );
  import "DPI-C" function int imeut_ref6(
    int pic,
    int list,
    int gx,
    int gy
  );
  import "DPI-C" function int imeut_search(
    int pic,
    int list,
    int bframe,
    int mbx,
    int mby,
    int wmb,
    int hmb,
    int qp,
    int level_idc,
    int pmv_x,
    int pmv_y,
    int bt
  );
  import "DPI-C" function int imeut_res(int index);
  import "DPI-C" function int imeut_cost(
    int pic,
    int list,
    int mbx,
    int mby,
    int qp,
    int pmv_x,
    int pmv_y,
    int mv_x,
    int mv_y
  );

  typedef class fv_ime_ut_frame;
  typedef class fv_ime_ut_cov;

  `include "fv_ime_ut_mb.svh"
  `include "fv_ime_ut_cov.svh"
  `include "fv_ime_ut_frame.svh"
  `include "fv_ime_ut_gen.svh"
  `include "fv_ime_ut_trk.svh"
  `include "fv_ime_ut_seq.svh"
  `include "fv_ime_ut_nbr.svh"
  `include "fv_ime_ut_lease.svh"
  `include "fv_ime_ut_srd.svh"
  `include "fv_ime_ut_rfn.svh"
  `include "fv_ime_ut_env.svh"
endpackage
