// fv_tq_mb_defs_pkg: the project's localparam include files (multi-camera configuration) in
// a package, so that the tq MB testbench classes can pack and unpack the records of
// doc/interfaces.rst with the same field layouts as the RTL.
package fv_tq_mb_defs_pkg;
  `include "fv_cfg_multicam.vh"
  `include "fv_cfg_derived.vh"
  `include "fv_defs.vh"
  `include "fv_if.vh"
endpackage
