// fv_rfn_ut_defs_pkg: configuration and shared definitions of the refinement testbench.
// FV_RFN_UT_SENSOR selects the sensor-node configuration, otherwise multi-camera.
package fv_rfn_ut_defs_pkg;
`ifdef FV_RFN_UT_SENSOR
  `include "fv_cfg_sensor.vh"
`else
  `include "fv_cfg_multicam.vh"
`endif
  `include "fv_cfg_derived.vh"
  `include "fv_defs.vh"
  `include "fv_if.vh"
`ifdef FV_RFN_UT_SENSOR
  localparam int UT_SENSOR = 1;
  localparam int UT_LEVEL = 30;  // level_idc of the stimulus (at least 11 at sensor-node)
`else
  localparam int UT_SENSOR = 0;
  localparam int UT_LEVEL = 40;  // level_idc of the stimulus (at least 21 at multi-camera)
`endif
  // Frame types as integers
  localparam int FT_I = int'(FV_FTYPE_I);
  localparam int FT_P = int'(FV_FTYPE_P);
  localparam int FT_B = int'(FV_FTYPE_B);
  // Region blocks (doc/fme.rst, handoff): side, blocks per side and per region
  localparam int UT_BLK = FV_RD_BLK;
  localparam int UT_NBS = FV_RFG_NBS;
  localparam int UT_NB = FV_RFG_NB;
  // Belt block-read latency: response at edge t + 7 after the request transfer at edge t,
  // t + 8 when a fill write won the bank arbitration (doc/refc.rst, what was run)
  localparam int UT_BRD_LAT = 7;
  // Texture kinds of the picture generator (fv_rfn_ut_dpi.cpp)
  localparam int TEX_FLAT = 0;
  localparam int TEX_NOISE = 1;
  localparam int TEX_SMOOTH = 2;
  // Stage budget (doc/architecture.rst, MB pipeline)
  localparam int UT_STAGE_BUDGET = 200;
endpackage
