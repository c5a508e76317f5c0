// fv_fme_ut_defs_pkg: configuration and shared definitions of the fractional-search
// testbench. FV_FME_UT_SENSOR selects the sensor-node configuration, otherwise multi-camera.
package fv_fme_ut_defs_pkg;
`ifdef FV_FME_UT_SENSOR
  `include "fv_cfg_sensor.vh"
`else
  `include "fv_cfg_multicam.vh"
`endif
  `include "fv_cfg_derived.vh"
  `include "fv_defs.vh"
  `include "fv_if.vh"
`ifdef FV_FME_UT_SENSOR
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
  // Region blocks (doc/fme.rst, handoff from refinement): side, blocks per side and per region
  localparam int UT_BLK = FV_RD_BLK;
  localparam int UT_NBS = FV_RFG_NBS;
  localparam int UT_NB = FV_RFG_NB;
  // Texture kinds of the picture generator (fv_fme_ut_dpi.cpp)
  localparam int TEX_FLAT = 0;
  localparam int TEX_NOISE = 1;
  localparam int TEX_SMOOTH = 2;
  // Stage budget (doc/architecture.rst, MB pipeline)
  localparam int UT_STAGE_BUDGET = 200;
  // Bypass: from the start-eligible cycle to the FV_FMH header offer, 28 cycles per MB with md
  // taking the header at once (doc/fme.rst, fractional cycles per MB)
  localparam int UT_BYP_CYCLES = 28;
  // Fractional path (FME_ON = 1), cycles per MB with md taking the header at once
  // (doc/fme.rst, fractional cycles per MB): P 88 multi-camera, 89 sensor-node; B 171, 178
  localparam int UT_FRAC_P_CYCLES = (UT_SENSOR != 0) ? 89 : 88;
  localparam int UT_FRAC_B_CYCLES = (UT_SENSOR != 0) ? 178 : 171;
endpackage
