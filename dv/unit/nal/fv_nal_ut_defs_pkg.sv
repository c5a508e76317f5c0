// fv_nal_ut_defs_pkg: configuration of the NAL packer unit testbench. The shipped
// configuration's constants (sensor-node with +define+FV_NAL_UT_SENSOR, else multi-camera)
// and the derived widths, codes and record layouts of rtl/include, for the interface, the
// classes and the top.
package fv_nal_ut_defs_pkg;
  /* verilator lint_off UNUSEDPARAM */
`ifdef FV_NAL_UT_SENSOR
  `include "fv_cfg_sensor.vh"
`else
  `include "fv_cfg_multicam.vh"
`endif
  `include "fv_cfg_derived.vh"
  `include "fv_defs.vh"
  `include "fv_if.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int UT_NUM_CH = CFG_NUM_CH;  // channels of the packer
  localparam int UT_BEAT_B = FV_MEM_BEAT_B;  // bytes per memory beat
  localparam int UT_TAG_N = FV_TAG_N;  // frame tags
  localparam int UT_FT_I = int'(FV_FTYPE_I);  // frame types as integers
  localparam int UT_FT_P = int'(FV_FTYPE_P);
  localparam int UT_FT_B = int'(FV_FTYPE_B);
  localparam int UT_SLH_ROW = int'(FV_SLH_ROW);  // slice heights as integers
  localparam int UT_SLH_GROUP = int'(FV_SLH_GROUP);
  localparam int UT_SLH_FRAME = int'(FV_SLH_FRAME);
endpackage
