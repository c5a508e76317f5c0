// fv_mc_ut_defs_pkg: configuration, shared definitions and timing figures of the motion
// compensation testbench. FV_MC_UT_SENSOR selects the sensor-node configuration, otherwise
// multi-camera. Geometry and latency figures are those of doc/mc.rst, doc/belt.rst and
// doc/refc.rst; nothing here is taken from the design.
package fv_mc_ut_defs_pkg;
`ifdef FV_MC_UT_SENSOR
  `include "fv_cfg_sensor.vh"
  localparam string CFG_NAME = "sensor-node";
`else
  `include "fv_cfg_multicam.vh"
  localparam string CFG_NAME = "multi-camera";
`endif
  `include "fv_cfg_derived.vh"
  `include "fv_defs.vh"
  `include "fv_if.vh"
  `include "fv_belt.vh"

  // md's chroma read port of fv_mc (doc/mc.rst, Chroma reads for mode decision)
  localparam int CRQ_W = 1 + FV_TAG_W + 2 * (FV_PIX_X_W - 1);
  localparam int CRD_W = 144;
  // Frame types and MB kinds as integers
  localparam int FT_I = int'(FV_FTYPE_I);
  localparam int FT_P = int'(FV_FTYPE_P);
  localparam int FT_B = int'(FV_FTYPE_B);
  localparam int MBK_I4 = int'(FV_MBK_I4);
  localparam int MBK_I16 = int'(FV_MBK_I16);
  localparam int MBK_IPCM = int'(FV_MBK_IPCM);
  localparam int MBK_P_SKIP = int'(FV_MBK_P_SKIP);
  localparam int MBK_P_INTER = int'(FV_MBK_P_INTER);
  localparam int MBK_B_SKIP = int'(FV_MBK_B_SKIP);
  localparam int MBK_B_DIRECT = int'(FV_MBK_B_DIRECT);
  localparam int MBK_B_INTER = int'(FV_MBK_B_INTER);
  localparam int REF_NONE = -1;
  // Belt geometry per frame kind (0: P, 1: B): lease half-width K in tile columns and belt
  // rows (doc/belt.rst, Geometry; doc/interfaces.rst, Lease interface)
  localparam int GEO_K[2] = '{FV_BELT_P_K, FV_BELT_B_K};
  localparam int GEO_ROWS[2] = '{CFG_P_BELT_ROWS, CFG_B_BELT_ROWS};
  localparam int SEG_ROWS = FV_BELT_SEG_MBROWS;
  // Block reads: response sampled at edge t + 7 when granted at once; one more cycle when a
  // fill write wins the arbitration (doc/refc.rst, Read pipeline)
  localparam int BRD_LAT = 7;
  // Reads per luma job: one FV_RD_BLK block (16) or four (8) (doc/mc.rst, Luma reads)
  localparam int RD_PER_JOB = (FV_RD_BLK == 16) ? 1 : 4;
  // Memory beat and the 4 KB rule (doc/interfaces.rst, Memory-port client interface)
  localparam int BEAT_B = FV_MEM_BEAT_B;
  localparam longint PAGE_B = 4096;
  // Chroma bytes per inter MB at most (doc/mc.rst, Chroma fetch plan: 80 beats of 16 bytes)
  localparam int CF_MB_BYTES_MAX = 1280;
  // Bytes per md chroma read at most: a 9 x 9 area in at most two tile columns, 9 whole tile
  // rows of 16 bytes each (doc/mc.rst, Chroma reads for mode decision)
  localparam int CRD_BYTES_MAX = 288;
  // Stage budget in cycles per MB (doc/architecture.rst)
  localparam int MB_BUDGET = 200;
endpackage
