// Fulmar-VENC configuration constants: sensor-node.
// Included inside the fv_venc_sensor wrapper; fv_cfg_multicam.vh defines the same
// names for the multi-camera configuration. Derived values sit in fv_cfg_derived.vh.

// A module that includes this file uses only part of it: unused-localparam warnings
// are waived for the file's extent (lint_on restores them for the including module).
/* verilator lint_off UNUSEDPARAM */
localparam integer CFG_NUM_CH           = 2;     // channels (descriptor rings)
localparam integer CFG_MAX_WIDTH        = 352;   // luma pixels, coded width limit
localparam integer CFG_MAX_HEIGHT       = 288;   // luma pixels, coded height limit
localparam integer CFG_P_SR_X           = 16;    // P search range, +/- full-pel
localparam integer CFG_P_SR_Y           = 8;
localparam integer CFG_B_SR_X           = 8;     // B search range per reference
localparam integer CFG_B_SR_Y           = 4;
localparam integer CFG_IME_CAND         = 4;     // coarse candidates per cycle
localparam integer CFG_RFC_BANKS        = 4;     // belt banks (4x4 partitions)
localparam integer CFG_BELT_BYTES       = 8192;  // luma belt store
localparam integer CFG_P_BELT_ROWS      = 48;    // P belt: rows x pixels
localparam integer CFG_P_BELT_COLS      = 160;
localparam integer CFG_B_BELT_ROWS      = 48;    // B belts (L0, L1), each rows x pixels
localparam integer CFG_B_BELT_COLS      = 80;
localparam integer CFG_GROUP_ROWS       = 4;     // MB rows per group
localparam integer CFG_GROUP_SKEW       = 0;     // wavefront skew in MB columns
localparam integer CFG_ROWS_IN_TURN     = 1;     // 1: code the rows of a group in turn
localparam integer CFG_AXI_DATA_W       = 64;
localparam integer CFG_AXI_ADDR_W       = 40;
localparam integer CFG_AXI_ID_W         = 4;
localparam integer CFG_MAX_RD_OUT       = 4;     // AXI reads outstanding
localparam integer CFG_MAX_WR_OUT       = 4;     // AXI writes outstanding
localparam integer CFG_FRAMES_IN_FLIGHT = 4;
localparam integer CFG_FME_EN           = 1;     // 1: fractional search built (0: bypass only)

/* verilator lint_on UNUSEDPARAM */
