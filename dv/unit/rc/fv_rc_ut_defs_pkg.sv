// fv_rc_ut_defs_pkg: the project's localparam include files (multi-camera configuration) in a
// package, so that the rate-control testbench classes pack the records of doc/interfaces.rst
// with the RTL's field layouts.
package fv_rc_ut_defs_pkg;
  `include "fv_cfg_multicam.vh"
  `include "fv_cfg_derived.vh"
  `include "fv_defs.vh"
  `include "fv_if.vh"
endpackage
