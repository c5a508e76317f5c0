// fv_mem_ut_pkg: classes of the memory-port unit testbench (one class per file).
package fv_mem_ut_pkg;

  import fv_mem_ut_params_pkg::*;

  typedef class fv_mem_ut_sb;

  `include "fv_mem_ut_ctx.svh"
  `include "fv_mem_ut_req.svh"
  `include "fv_mem_ut_ref.svh"
  `include "fv_mem_ut_gen.svh"
  `include "fv_mem_ut_axi_slave.svh"
  `include "fv_mem_ut_sch.svh"
  `include "fv_mem_ut_sb.svh"
  `include "fv_mem_ut_rd_drv.svh"
  `include "fv_mem_ut_wr_drv.svh"
  `include "fv_mem_ut_axi_obs.svh"
  `include "fv_mem_ut_env.svh"
  `include "fv_mem_ut_test.svh"

endpackage
