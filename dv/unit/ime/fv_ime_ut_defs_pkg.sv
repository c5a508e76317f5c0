// fv_ime_ut_defs_pkg: configuration, shared definitions and record layouts of the coarse-search
// testbench. FV_IME_UT_SENSOR selects the sensor-node configuration, otherwise multi-camera;
// FV_IME_UT_SRD_LAT sets the subsampled read latency of the unit under test (default 1).
package fv_ime_ut_defs_pkg;
`ifdef FV_IME_UT_SENSOR
  `include "fv_cfg_sensor.vh"
`else
  `include "fv_cfg_multicam.vh"
`endif
  `include "fv_cfg_derived.vh"
  `include "fv_defs.vh"
  `include "fv_if.vh"
  `include "fv_belt.vh"
`ifdef FV_IME_UT_SRD_LAT
  localparam int UT_SRD_LAT = `FV_IME_UT_SRD_LAT;
`else
  localparam int UT_SRD_LAT = 1;
`endif
`ifdef FV_IME_UT_SENSOR
  localparam int UT_SENSOR = 1;
`else
  localparam int UT_SENSOR = 0;
`endif
  // Frame types as integers
  localparam int FT_I = int'(FV_FTYPE_I);
  localparam int FT_P = int'(FV_FTYPE_P);
  localparam int FT_B = int'(FV_FTYPE_B);
  // Search geometry in grid units (doc/ime.rst, parameters)
  localparam int UT_NPE = CFG_IME_CAND;
  localparam int UT_SX = CFG_P_SR_X / 4;
  localparam int UT_SY = CFG_P_SR_Y / 4;
  localparam int UT_SXB = CFG_B_SR_X / 4;
  localparam int UT_SYB = CFG_B_SR_Y / 4;
  localparam int UT_LOG2_NPE = $clog2(CFG_IME_CAND);
  // Evaluation cycles per list (doc/algorithms-me.rst, parallel diagonal scan)
  localparam int UT_E_P = (UT_SENSOR != 0) ? 9 : 82;
  localparam int UT_E_B = (UT_SENSOR != 0) ? 9 : 66;
  // Texture kinds of the picture generator (fv_ime_ut_dpi.cpp)
  localparam int TEX_FLAT = 0;
  localparam int TEX_NOISE = 1;
  localparam int TEX_SMOOTH = 2;
endpackage
