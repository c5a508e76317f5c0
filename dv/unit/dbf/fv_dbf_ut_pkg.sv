// fv_dbf_ut_pkg: classes of the deblocking-filter testbench (one class per included file) and
// the DPI-C imports of its model glue (fv_dbf_ut_dpi.cpp, linked with the model library).
package fv_dbf_ut_pkg;
  import fv_ut_pkg::*;
  import fv_dbf_defs_pkg::*;

  import "DPI-C" function void dbfut_new(
    int id,
    int wmb,
    int hmb,
    int cqpo,
    int nslices
  );
  import "DPI-C" function void dbfut_free(int id);
  import "DPI-C" function void dbfut_slice(
    int id,
    int s,
    int idc,
    int alpha_div2,
    int beta_div2
  );
  import "DPI-C" function void dbfut_px(
    int id,
    int plane,
    int x,
    int y,
    int v
  );
  import "DPI-C" function void dbfut_mb(
    int id,
    int mbx,
    int mby,
    int intra,
    int pcm,
    int qp,
    int slice
  );
  import "DPI-C" function void dbfut_blk(
    int id,
    int mbx,
    int mby,
    int x4,
    int y4,
    int nz,
    int ref0,
    int mvx0,
    int mvy0,
    int ref1,
    int mvx1,
    int mvy1
  );
  import "DPI-C" function int dbfut_run(
    int id,
    int count
  );
  import "DPI-C" function int dbfut_bs_count(int bs);
  import "DPI-C" function int dbfut_same_count(
    int k,
    int bs
  );
  import "DPI-C" function int dbfut_get(
    int id,
    int plane,
    int x,
    int y
  );

  typedef class fv_dbf_frm;
  typedef class fv_dbf_sb;
  `include "fv_dbf_mbx.svh"
  `include "fv_dbf_frm.svh"
  `include "fv_dbf_run.svh"
  `include "fv_dbf_gen.svh"
  `include "fv_dbf_sb.svh"
  `include "fv_dbf_src.svh"
  `include "fv_dbf_mem.svh"
endpackage
