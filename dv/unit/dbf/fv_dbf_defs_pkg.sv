// fv_dbf_defs_pkg: the project's localparam include files in a package, so that the
// deblocking testbench classes pack and unpack the records of doc/interfaces.rst with the
// same field layouts and widths as the RTL: the sensor-node configuration when FV_CFG_SENSOR
// is defined, the multi-camera configuration otherwise.
package fv_dbf_defs_pkg;
`ifdef FV_CFG_SENSOR
  `include "fv_cfg_sensor.vh"
`else
  `include "fv_cfg_multicam.vh"
`endif
  `include "fv_cfg_derived.vh"
  `include "fv_defs.vh"
  `include "fv_if.vh"
endpackage
