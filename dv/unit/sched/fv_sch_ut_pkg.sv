// fv_sch_ut_pkg: classes of the command processor testbench (one class per included file) and
// the record types of its reference (expected MB header, group-start event, row QP request).
package fv_sch_ut_pkg;
  import fv_ut_pkg::*;
  import fv_sch_ut_defs_pkg::*;

  // Expected MB header (doc/interfaces.rst, MB command) apart from TAG
  typedef struct {
    int x;
    int y;
    int pos;
    int grow;
    int avl;
    int depv;
    int dep;
    int flg;    // FV_MBF_* except RUN_FIRST and RUN_LAST
    int qp;
    int stg;
    int btop0;
    int btop1;
  } fv_sch_ut_mb_t;

  // Expected group-start event apart from TAG, RUNF and FRMF
  typedef struct {
    int gy0;
    int rows;
    int rit;
    int rrow;
    int btop0;
    int btop1;
  } fv_sch_ut_ev_t;

  // Expected row QP request apart from TAG
  typedef struct {
    int pos;
    int mby;
    int frm0;
    int slc0;
  } fv_sch_ut_rq_t;

  `include "fv_sch_ut_log.svh"
  `include "fv_sch_ut_geom.svh"
  `include "fv_sch_ut_desc.svh"
  `include "fv_sch_ut_frame.svh"
  `include "fv_sch_ut_chan.svh"
  `include "fv_sch_ut_sb.svh"
  `include "fv_sch_ut_mem.svh"
  `include "fv_sch_ut_pipe.svh"
  `include "fv_sch_ut_env.svh"
  `include "fv_sch_ut_test.svh"
endpackage
