// fv_tq_ut_pkg: classes of the tq unit testbenches (one class per included file) and the
// DPI-C imports of their model glue (fv_tq_ut_dpi.cpp, linked with the model library).
package fv_tq_ut_pkg;
  import fv_ut_pkg::*;
  import fv_tq_mb_defs_pkg::*;

  // One 4x4 block: set residual and prediction per raster position, run, read the results
  import "DPI-C" function void tqut_blk4_set(
    int i,
    int res,
    int pred
  );
  import "DPI-C" function void tqut_blk4_run(
    int qp,
    int intra
  );
  import "DPI-C" function int tqut_blk4_lvl(int i);
  import "DPI-C" function int tqut_blk4_rec(int i);
  // One MB: samples 0..255 luma raster, 256..319 Cb raster, 320..383 Cr raster
  import "DPI-C" function void tqut_mb_clear();
  import "DPI-C" function void tqut_mb_src(
    int i,
    int v
  );
  import "DPI-C" function void tqut_mb_pred(
    int i,
    int v
  );
  import "DPI-C" function void tqut_mb_set(
    int field,
    int idx,
    int v
  );
  import "DPI-C" function int tqut_mb_run();
  import "DPI-C" function int tqut_mb_get(
    int field,
    int idx
  );
  import "DPI-C" function int tqut_mb_lvl(
    int blk,
    int i
  );
  import "DPI-C" function int tqut_mb_rec(int i);
  // macroblock_layer bits of the MB last run (row-staging form), for the CAVLC coder's test
  import "DPI-C" function void tqut_mb_nbr(
    int i,
    int na,
    int nb
  );
  import "DPI-C" function int tqut_mb_code(
    int ft,
    int avail_a,
    int avail_b,
    int carrier
  );
  import "DPI-C" function int tqut_mb_code_bit(int i);
  import "DPI-C" function int tqut_mb_code_info(int what);

  // Field numbers of tqut_mb_set and tqut_mb_get (fv_tq_ut_dpi.cpp)
  localparam int TQF_MBK = 0;
  localparam int TQF_PT = 1;
  localparam int TQF_FT = 2;
  localparam int TQF_QP = 3;
  localparam int TQF_CQPO = 4;
  localparam int TQF_I16M = 5;
  localparam int TQF_CIM = 6;
  localparam int TQF_CARRIER = 7;
  localparam int TQF_PD = 8;
  localparam int TQF_I4C = 9;
  localparam int TQF_MVDX = 10;
  localparam int TQF_MVDY = 11;
  localparam int TQF_MBK_OUT = 20;
  localparam int TQF_PT_OUT = 21;
  localparam int TQF_CBP = 22;
  localparam int TQF_BOUND = 23;
  localparam int TQF_PCM = 24;
  localparam int TQF_NNZ = 25;
  localparam int TQF_QPC = 26;

  `include "fv_tq_blk4_txn.svh"
  `include "fv_tq_blk4_gen.svh"
  `include "fv_tq_blk4_sb.svh"
  `include "fv_tq_blk4_drv.svh"
  `include "fv_tq_blk4_mon.svh"
  `include "fv_tq_mb_txn.svh"
  `include "fv_tq_mb_gen.svh"
  `include "fv_tq_mb_sb.svh"
  `include "fv_tq_mb_md_drv.svh"
  `include "fv_tq_mb_mc_drv.svh"
  `include "fv_tq_mb_nbr.svh"
  `include "fv_tq_mb_sink.svh"
endpackage
