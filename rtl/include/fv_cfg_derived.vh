// Fulmar-VENC derived configuration values (localparams only).
//
// Inclusion scheme: include this file inside a module body, after localparams named CFG_*
// (all the names of fv_cfg_multicam.vh) are in scope, and before fv_defs.vh and fv_if.vh.
//  - The configuration wrappers (fv_venc_multicam, fv_venc_sensor) include their
//    fv_cfg_<config>.vh first.
//  - fv_venc and every unit module take the configuration as parameters named as the CFG_*
//    names without the prefix (NUM_CH, MAX_WIDTH, ...) and map each one before the include:
//        localparam integer CFG_NUM_CH = NUM_CH;   (one line per CFG_* name)
// The file is included once per module; it has no include guard.
// doc/interfaces.rst names these values; fv_belt.vh holds the belt geometry.

// Every module that includes this file uses only part of it: unused-localparam warnings
// are waived for the file's extent (lint_on restores them for the including module).
/* verilator lint_off UNUSEDPARAM */

// Channels and frames in flight
localparam integer FV_CH_W = (CFG_NUM_CH > 1) ? $clog2(CFG_NUM_CH) : 1;
localparam integer FV_TAG_N = CFG_FRAMES_IN_FLIGHT;            // frame tags
localparam integer FV_TAG_W = (CFG_FRAMES_IN_FLIGHT > 1) ? $clog2(CFG_FRAMES_IN_FLIGHT) : 1;
localparam integer FV_TAG_BE = CFG_FRAMES_IN_FLIGHT - 2;          // tags best-effort runs may hold

// Frame geometry in MBs
localparam integer FV_MAX_MBW = CFG_MAX_WIDTH / 16;            // MB columns (256 / 22)
localparam integer FV_MAX_MBH = CFG_MAX_HEIGHT / 16;           // MB rows (144 / 18)
localparam integer FV_MBX_W = $clog2(FV_MAX_MBW);              // MB column index (8 / 5)
localparam integer FV_MBY_W = $clog2(FV_MAX_MBH);              // MB row index (8 / 5)
localparam integer FV_MBCNT_W = $clog2(FV_MAX_MBW + 1);        // MB count in a row, 0..W (9 / 5)
localparam integer FV_POS_W = $clog2(FV_MAX_MBW * FV_MAX_MBH); // coding-order position (16 / 9)
localparam integer FV_BTOP_W = FV_MBY_W + 2;                   // signed belt top, in MB rows

// Pixel coordinates (signed; reach outside the frame by the search range and margins)
localparam integer FV_PIX_X_W = $clog2(CFG_MAX_WIDTH) + 2;     // 14 / 11
localparam integer FV_PIX_Y_W = $clog2(CFG_MAX_HEIGHT) + 2;    // 14 / 11
localparam integer FV_CROPW_W = $clog2(CFG_MAX_WIDTH + 1);     // unsigned size, 13 / 9
localparam integer FV_CROPH_W = $clog2(CFG_MAX_HEIGHT + 1);    // unsigned size, 12 / 9

// Belt read ports (doc/belt.rst and fv_belt.vh fix the belt itself): a block read returns
// FV_RD_BLK x FV_RD_BLK pixels, the partitions of one read of every bank
localparam integer FV_RFC_BANK_SIDE = (CFG_RFC_BANKS == 16) ? 4 : 2; // banks per axis
localparam integer FV_RD_BLK = 4 * FV_RFC_BANK_SIDE;           // block read side (16 / 8)
localparam integer FV_BRD_W = FV_RD_BLK * FV_RD_BLK * 8;       // block read data (2048 / 512)

// Subsampled store read port: partitions of 4x2 subsampled pixels (16x8 luma pixels)
localparam integer FV_SRD_PARTS = CFG_IME_CAND;                // partitions per read (16 / 4)
localparam integer FV_SPART_W = 48;                            // 8 pixels x 6 bits
localparam integer FV_SRD_W = FV_SRD_PARTS * FV_SPART_W;       // 768 / 192
localparam integer FV_SPX_W = FV_PIX_X_W - 4;                  // signed partition column
localparam integer FV_SPY_W = FV_PIX_Y_W - 3;                  // signed partition row

// Memory port
localparam integer FV_MEM_ADDR_W = CFG_AXI_ADDR_W;
localparam integer FV_MEM_DATA_W = CFG_AXI_DATA_W;
localparam integer FV_MEM_STRB_W = CFG_AXI_DATA_W / 8;
localparam integer FV_MEM_BEAT_B = CFG_AXI_DATA_W / 8;         // bytes per beat (16 / 8)
localparam integer FV_MEM_SIZE = $clog2(CFG_AXI_DATA_W / 8);   // AxSIZE (4 / 3)
localparam integer FV_MEM_LEN_W = 5;                           // beats - 1 (1..32 beats)
localparam integer FV_MEM_RD_CNT_W = $clog2(CFG_MAX_RD_OUT + 1);
localparam integer FV_MEM_WR_CNT_W = $clog2(CFG_MAX_WR_OUT + 1);
localparam integer FV_WR_RSV_REC = (CFG_MAX_WR_OUT >= 8) ? CFG_MAX_WR_OUT / 4 : 1;
localparam integer FV_WR_RSV_BS = (CFG_MAX_WR_OUT >= 8) ? CFG_MAX_WR_OUT / 4 : 1;
localparam integer FV_TILE_Y_BEATS = 256 / FV_MEM_BEAT_B;      // luma tile burst (16 / 32)
localparam integer FV_TILE_C_BEATS = 128 / FV_MEM_BEAT_B;      // CbCr tile burst (8 / 16)

// Coding-order skew: effective wavefront skew in MB columns. Rows-in-turn codes the rows of a
// group one after the other, which is the wavefront formula with the skew equal to the
// frame width in MBs (doc/architecture.rst); FV_SKEW_RIT marks that case.
localparam integer FV_SKEW_RIT = CFG_ROWS_IN_TURN;
localparam integer FV_SKEW = CFG_GROUP_SKEW;
localparam integer FV_NROWS_W = $clog2(CFG_GROUP_ROWS + 1);  // 1..4 rows (3)
localparam integer FV_GROW_W = $clog2(CFG_GROUP_ROWS);          // row in group (2)

// Elaboration checks: each bit set marks a violated constraint; fv_venc stops elaboration
// when FV_CFG_ERR is not zero.
localparam integer FV_CFG_ERR =
    ((CFG_NUM_CH < 1 || CFG_NUM_CH > 8) ? 1 : 0) +
    ((CFG_FRAMES_IN_FLIGHT != 4) ? 2 : 0) +
    ((CFG_RFC_BANKS != 16 && CFG_RFC_BANKS != 4) ? 4 : 0) +
    ((CFG_MAX_WIDTH % 16 != 0 || CFG_MAX_HEIGHT % 16 != 0) ? 8 : 0) +
    ((CFG_P_BELT_ROWS * CFG_P_BELT_COLS > CFG_BELT_BYTES) ? 16 : 0) +
    ((2 * CFG_B_BELT_ROWS * CFG_B_BELT_COLS > CFG_BELT_BYTES) ? 32 : 0) +
    ((CFG_P_BELT_ROWS % 16 != 0 || CFG_B_BELT_ROWS % 16 != 0) ? 64 : 0) +
    ((CFG_P_BELT_COLS % 16 != 0 || CFG_B_BELT_COLS % 16 != 0) ? 128 : 0) +
    ((CFG_GROUP_ROWS != 4) ? 256 : 0) +
    ((CFG_ROWS_IN_TURN == 0 && CFG_GROUP_SKEW < 2) ? 512 : 0) +
    ((CFG_AXI_DATA_W != 128 && CFG_AXI_DATA_W != 64) ? 1024 : 0) +
    ((CFG_AXI_ID_W < 4) ? 2048 : 0) +
    ((CFG_MAX_RD_OUT < 1 || CFG_MAX_WR_OUT < 4) ? 4096 : 0);

/* verilator lint_on UNUSEDPARAM */
