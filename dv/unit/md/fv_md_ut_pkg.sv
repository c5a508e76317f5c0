// fv_md_ut_pkg: classes of the mode-decision testbench (one class per included file) and the
// DPI-C imports of its model glue (fv_md_ut_dpi.cpp, linked with the model library).
package fv_md_ut_pkg;
  import fv_ut_pkg::*;
  import fv_md_ut_defs_pkg::*;

  // Sequence and frames encoded by the model
  import "DPI-C" function int mdut_seq(
    int sensor,
    int cqpo,
    int level_idc,
    int seed,
    int vx4,
    int vy4
  );
  import "DPI-C" function int mdut_frame(
    int ftype,
    int wmb,
    int hmb,
    int qp,
    int slh,
    int fme_on
  );
  import "DPI-C" function int mdut_frame_get(
    int id,
    int field
  );
  import "DPI-C" function int mdut_index(
    int id,
    int mbx,
    int mby
  );
  // Source and padded reference samples
  import "DPI-C" function int mdut_src(
    int id,
    int plane,
    int x,
    int y
  );
  import "DPI-C" function int mdut_luma(
    int id,
    int list,
    int x,
    int y
  );
  import "DPI-C" function int mdut_chroma(
    int id,
    int list,
    int c,
    int x,
    int y
  );
  // Per-MB fields: select, header, handoff, context and expected decision, prediction
  import "DPI-C" function int mdut_mb(
    int id,
    int i
  );
  import "DPI-C" function int mdut_get(int field);
  import "DPI-C" function int mdut_ctx(
    int id,
    int i,
    int field,
    int e
  );
  import "DPI-C" function int mdut_pred(int j);
  // MVP queries
  import "DPI-C" function int mdut_mvp_cur(
    int e,
    int ref_idx,
    int mvx,
    int mvy
  );
  import "DPI-C" function int mdut_mvp(
    int id,
    int mbx,
    int mby,
    int pt
  );
  import "DPI-C" function int mdut_mvp_get(int j);

  `include "fv_md_ut_log.svh"
  `include "fv_md_ut_cfg.svh"
  `include "fv_md_ut_mb.svh"
  `include "fv_md_ut_frame.svh"
  `include "fv_md_ut_fme.svh"
  `include "fv_md_ut_nbr.svh"
  `include "fv_md_ut_belt.svh"
  `include "fv_md_ut_crd.svh"
  `include "fv_md_ut_tq.svh"
endpackage
