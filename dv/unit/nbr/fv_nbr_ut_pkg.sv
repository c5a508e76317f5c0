// fv_nbr_ut_pkg: classes of the neighbor-context testbench (one class per included file) and
// the DPI-C imports of its model glue (fv_nbr_ut_dpi.cpp, linked with the model library).
package fv_nbr_ut_pkg;
  import fv_ut_pkg::*;
  import fv_nbr_ut_defs_pkg::*;

  // Configuration, coding order, per-tag motion fields, expected responses
  import "DPI-C" function int nbrut_cfg(int sensor);
  import "DPI-C" function int nbrut_order(
    int wmb,
    int hmb
  );
  import "DPI-C" function int nbrut_order_get(
    int i,
    int field
  );
  import "DPI-C" function int nbrut_run(
    int tag,
    int wmb,
    int hmb
  );
  import "DPI-C" function int nbrut_cur(
    int e,
    int ref_idx,
    int mvx,
    int mvy
  );
  import "DPI-C" function int nbrut_wm(
    int tag,
    int mbx,
    int mby,
    int slice
  );
  import "DPI-C" function int nbrut_wc(
    int tag,
    int mbx,
    int mby,
    int slice,
    int pcm
  );
  import "DPI-C" function int nbrut_pr(
    int tag,
    int mbx,
    int mby,
    int slice
  );
  import "DPI-C" function int nbrut_cr(
    int tag,
    int mbx,
    int mby,
    int slice,
    int ft,
    int w0,
    int w1,
    int w2,
    int w3
  );
  import "DPI-C" function int nbrut_mr(
    int tag,
    int mbx,
    int mby,
    int slice,
    int pt
  );
  import "DPI-C" function int nbrut_col(
    int tag,
    int mbx,
    int mby,
    int c
  );
  import "DPI-C" function int nbrut_get(int i);

  typedef class fv_nbr_ut_frame;
  typedef class fv_nbr_ut_mon;

  `include "fv_nbr_ut_brk.svh"
  `include "fv_nbr_ut_lat.svh"
  `include "fv_nbr_ut_mb.svh"
  `include "fv_nbr_ut_frame.svh"
  `include "fv_nbr_ut_trk.svh"
  `include "fv_nbr_ut_exp.svh"
  `include "fv_nbr_ut_mem.svh"
  `include "fv_nbr_ut_sch.svh"
  `include "fv_nbr_ut_mon.svh"
  `include "fv_nbr_ut_ime.svh"
  `include "fv_nbr_ut_md.svh"
  `include "fv_nbr_ut_tq.svh"
  `include "fv_nbr_ut_env.svh"
endpackage
