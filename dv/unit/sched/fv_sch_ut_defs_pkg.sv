// fv_sch_ut_defs_pkg: the project's localparam include files in a package, so that the command
// processor testbench classes pack and unpack the records of doc/interfaces.rst with the shared
// field layouts. FV_SCH_UT_SENSOR selects the sensor-node configuration, otherwise the
// multi-camera configuration.
package fv_sch_ut_defs_pkg;
`ifdef FV_SCH_UT_SENSOR
  `include "fv_cfg_sensor.vh"
`else
  `include "fv_cfg_multicam.vh"
`endif
  `include "fv_cfg_derived.vh"
  `include "fv_defs.vh"
  `include "fv_if.vh"
endpackage
