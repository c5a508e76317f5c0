// fv_src_ut_defs_pkg: the project's localparam include files in a package, so that the source
// fetch testbench classes pack and unpack the records of doc/interfaces.rst with the RTL's
// field layouts. FV_SRC_UT_SENSOR selects the sensor-node configuration (64-bit memory data),
// otherwise the multi-camera configuration (128-bit memory data).
package fv_src_ut_defs_pkg;
`ifdef FV_SRC_UT_SENSOR
  `include "fv_cfg_sensor.vh"
`else
  `include "fv_cfg_multicam.vh"
`endif
  `include "fv_cfg_derived.vh"
  `include "fv_defs.vh"
  `include "fv_if.vh"
endpackage
