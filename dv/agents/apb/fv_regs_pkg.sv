// fv_regs_pkg: the register map's offsets, fields, reset values and access masks for the
// testbench. The constants are the generated localparams of rtl/include/fv_regs.vh, included
// here so that the RTL and the tests share one source (sw/regs/fv_venc_regs.csv).
package fv_regs_pkg;

  `include "fv_regs.vh"

endpackage
