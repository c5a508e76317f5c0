// fv_mc_ut_pkg: classes of the motion compensation testbench (one class per included file)
// and the DPI-C imports of its model glue (fv_mc_ut_dpi.cpp, linked with the model library).
package fv_mc_ut_pkg;
  import fv_ut_pkg::*;
  import fv_mc_ut_defs_pkg::*;

  // Reference pictures: create, padded luma sample, chroma tile byte
  import "DPI-C" function void mcut_pic_new(
    int id,
    int w_mb,
    int h_mb,
    int seed,
    int style
  );
  import "DPI-C" function int mcut_luma(
    int id,
    int x,
    int y
  );
  import "DPI-C" function int mcut_cbyte(
    int id,
    int off
  );
  import "DPI-C" function int mcut_csample(
    int id,
    int c,
    int x,
    int y
  );
  // Expected prediction of one MB: clear, motion per quadrant and list, run, samples
  import "DPI-C" function void mcut_mb_clear();
  import "DPI-C" function void mcut_mb_quad(
    int q,
    int l,
    int use_list,
    int mvx,
    int mvy
  );
  import "DPI-C" function int mcut_mb_run(
    int id0,
    int id1,
    int mbx,
    int mby
  );
  import "DPI-C" function int mcut_mb_get(int i);

  `include "fv_mc_ut_cfg.svh"
  `include "fv_mc_ut_frame.svh"
  `include "fv_mc_ut_mb.svh"
  `include "fv_mc_ut_mem.svh"
  `include "fv_mc_ut_gen.svh"
  `include "fv_mc_ut_belt.svh"
  `include "fv_mc_ut_md.svh"
  `include "fv_mc_ut_tq.svh"
  `include "fv_mc_ut_crd.svh"
endpackage
