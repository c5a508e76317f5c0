// Fulmar-VENC sliding reference cache (belt) geometry, derived from the CFG_* values.
// Include after fv_cfg_multicam.vh or fv_cfg_sensor.vh. doc/belt.rst defines every name:
// tile columns (TC) are 16 pixels wide, tile rows (TR) 16 rows high; K is the reach of an
// MB's lease in tile columns on each side of its own column; FT = 2K+1 columns per lease.
// FV_BELT_CFG_OK is checked at elaboration by the belt modules.

// Every module that includes this file uses only part of it: unused-localparam warnings
// are waived for the file's extent (lint_on restores them for the including module).
/* verilator lint_off UNUSEDPARAM */

// ---- Units -----------------------------------------------------------------------------
localparam integer FV_BELT_TILE         = 16;  // tile edge in pixels (fill unit 16x16)
localparam integer FV_BELT_PART         = 4;   // partition edge in pixels (4x4, one word)
localparam integer FV_BELT_WORD_W       = 128; // one 4x4 partition of 8-bit pixels
localparam integer FV_BELT_PIX_W        = 8;
localparam integer FV_BELT_PARTS_TILE   = 16;  // partitions per tile
localparam integer FV_BELT_MARGIN_X     = 6;   // refinement +/-3 plus 6-tap margin 3
localparam integer FV_BELT_MARGIN_Y     = 5;   // refinement +/-2 plus 6-tap margin 3
localparam integer FV_BELT_REGION_W     = 28;  // refinement region per candidate
localparam integer FV_BELT_REGION_H     = 26;
localparam integer FV_BELT_GRID         = 4;   // coarse search center grid (full-pel)

// ---- Segment shape per configuration ---------------------------------------------------
// Segment: the MB rows coded against one belt position (a group, or one row in turn).
localparam integer FV_BELT_SEG_MBROWS   = (CFG_ROWS_IN_TURN != 0) ? 1 : CFG_GROUP_ROWS;
// MB columns of one segment in flight at once (wavefront span).
localparam integer FV_BELT_SPAN         = (CFG_ROWS_IN_TURN != 0) ? 1 :
                                          CFG_GROUP_SKEW * (CFG_GROUP_ROWS - 1) + 1;
// Slide room target used to choose K: at least this many tile columns.
localparam integer FV_BELT_SLIDE_MIN    = 2;

// ---- P frames: one belt ----------------------------------------------------------------
localparam integer FV_BELT_P_TR         = CFG_P_BELT_ROWS / FV_BELT_TILE;
localparam integer FV_BELT_P_TC         = CFG_P_BELT_COLS / FV_BELT_TILE;
localparam integer FV_BELT_P_K          = (FV_BELT_P_TC - FV_BELT_SPAN - FV_BELT_SLIDE_MIN) / 2;
localparam integer FV_BELT_P_FT         = 2 * FV_BELT_P_K + 1;
localparam integer FV_BELT_P_SLIDE      = FV_BELT_P_TC - FV_BELT_P_FT - FV_BELT_SPAN + 1;
localparam integer FV_BELT_P_CLAMP_X    = ((FV_BELT_TILE * FV_BELT_P_K - CFG_P_SR_X
                                           - FV_BELT_MARGIN_X) / FV_BELT_GRID) * FV_BELT_GRID;
localparam integer FV_BELT_P_CY_MIN     = ((CFG_P_SR_Y + FV_BELT_MARGIN_Y + FV_BELT_GRID - 1)
                                           / FV_BELT_GRID) * FV_BELT_GRID;
localparam integer FV_BELT_P_CY_MAX     = ((CFG_P_BELT_ROWS - FV_BELT_TILE - CFG_P_SR_Y
                                           - FV_BELT_MARGIN_Y) / FV_BELT_GRID) * FV_BELT_GRID;
localparam integer FV_BELT_P_TOP_OFS    = (CFG_P_BELT_ROWS - FV_BELT_TILE * FV_BELT_SEG_MBROWS)
                                          / 2;

// ---- B frames: two belts (L0, L1), same geometry each ----------------------------------
localparam integer FV_BELT_B_TR         = CFG_B_BELT_ROWS / FV_BELT_TILE;
localparam integer FV_BELT_B_TC         = CFG_B_BELT_COLS / FV_BELT_TILE;
localparam integer FV_BELT_B_K          = (FV_BELT_B_TC - FV_BELT_SPAN - FV_BELT_SLIDE_MIN) / 2;
localparam integer FV_BELT_B_FT         = 2 * FV_BELT_B_K + 1;
localparam integer FV_BELT_B_SLIDE      = FV_BELT_B_TC - FV_BELT_B_FT - FV_BELT_SPAN + 1;
localparam integer FV_BELT_B_CLAMP_X    = ((FV_BELT_TILE * FV_BELT_B_K - CFG_B_SR_X
                                           - FV_BELT_MARGIN_X) / FV_BELT_GRID) * FV_BELT_GRID;
localparam integer FV_BELT_B_CY_MIN     = ((CFG_B_SR_Y + FV_BELT_MARGIN_Y + FV_BELT_GRID - 1)
                                           / FV_BELT_GRID) * FV_BELT_GRID;
localparam integer FV_BELT_B_CY_MAX     = ((CFG_B_BELT_ROWS - FV_BELT_TILE - CFG_B_SR_Y
                                           - FV_BELT_MARGIN_Y) / FV_BELT_GRID) * FV_BELT_GRID;
localparam integer FV_BELT_B_TOP_OFS    = (CFG_B_BELT_ROWS - FV_BELT_TILE * FV_BELT_SEG_MBROWS)
                                          / 2;

// ---- Belt position (vertical offset from the previous group's average vertical MV) ------
localparam integer FV_BELT_D16_W        = 4;   // signed offset in 16-row units
localparam integer FV_BELT_D16_MAX      = 6;   // |offset| limit in 16-row units
localparam integer FV_BELT_AVG_EXCL     = (CFG_ROWS_IN_TURN != 0) ? 8 : 32;
localparam integer FV_BELT_AVG_SUM_W    = 32;  // signed sum of quarter-pel vertical MVs
localparam integer FV_BELT_AVG_CNT_W    = 16;  // MBs counted

// ---- Full-resolution store: banks and words --------------------------------------------
localparam integer FV_BELT_BANKS        = CFG_RFC_BANKS;
// Bank of partition (px, py), D = FV_BELT_BANK_DIM: (px mod D) + D * (py mod D); multi-camera
// (16 banks, D = 4) (px & 3) + 4 (py & 3), sensor-node (4 banks, D = 2) (px & 1) + 2 (py & 1).
// Any D x D group of consecutive partitions reads one word from every bank (doc/belt.rst).
localparam integer FV_BELT_BANK_DIM     = (CFG_RFC_BANKS == 16) ? 4 : 2; // banks per axis
localparam integer FV_BELT_PPB          = FV_BELT_PARTS_TILE / CFG_RFC_BANKS; // words per
                                                                              // tile per bank
localparam integer FV_BELT_P_WORDS      = FV_BELT_P_TR * FV_BELT_P_TC * FV_BELT_PPB;
localparam integer FV_BELT_B_WORDS      = FV_BELT_B_TR * FV_BELT_B_TC * FV_BELT_PPB;
localparam integer FV_BELT_P_BASE       = 0;
localparam integer FV_BELT_B_L0_BASE    = 0;
localparam integer FV_BELT_B_L1_BASE    = FV_BELT_B_WORDS;
localparam integer FV_BELT_BANK_DEPTH   = (FV_BELT_P_WORDS > 2 * FV_BELT_B_WORDS) ?
                                          FV_BELT_P_WORDS : 2 * FV_BELT_B_WORDS;
localparam integer FV_BELT_BANK_AW      = (FV_BELT_BANK_DEPTH <= 128) ? 7 :
                                          (FV_BELT_BANK_DEPTH <= 256) ? 8 :
                                          (FV_BELT_BANK_DEPTH <= 512) ? 9 : 10;
localparam integer FV_BELT_TC_MAX       = (FV_BELT_P_TC > FV_BELT_B_TC) ? FV_BELT_P_TC :
                                          FV_BELT_B_TC;
localparam integer FV_BELT_SLOT_W       = (FV_BELT_TC_MAX <= 16) ? 4 :
                                          (FV_BELT_TC_MAX <= 32) ? 5 : 6;

// ---- Companion subsampled store (6-bit averages, 4x2 words) ----------------------------
localparam integer FV_SUB_PIX_W         = 6;
localparam integer FV_SUB_WORD_COLS     = 4;   // subsampled pixels per word, horizontally
localparam integer FV_SUB_WORD_ROWS     = 2;   // subsampled rows per word
localparam integer FV_SUB_WORD_W        = FV_SUB_PIX_W * FV_SUB_WORD_COLS * FV_SUB_WORD_ROWS;
// Subsampled bank and column set of a word: z = ring position of its tile column mod
// (FV_SUB_BANKS * FV_SUB_COLSETS); bank z mod FV_SUB_BANKS, column set z / FV_SUB_BANKS
// (doc/belt.rst). P and B (both lists, L1 at FV_SUB_B_L1_BASE) use the same banks.
localparam integer FV_SUB_BANKS         = CFG_IME_CAND;
localparam integer FV_SUB_BANK_LOG2     = (CFG_IME_CAND == 16) ? 4 :
                                          (CFG_IME_CAND == 8) ? 3 :
                                          (CFG_IME_CAND == 4) ? 2 : 1;
localparam integer FV_SUB_NCS_P         = (FV_BELT_P_TC + FV_SUB_BANKS - 1) / FV_SUB_BANKS;
localparam integer FV_SUB_NCS_B         = (FV_BELT_B_TC + FV_SUB_BANKS - 1) / FV_SUB_BANKS;
localparam integer FV_SUB_NCS           = (FV_SUB_NCS_P > FV_SUB_NCS_B) ? FV_SUB_NCS_P :
                                          FV_SUB_NCS_B;
localparam integer FV_SUB_COLSETS       = (FV_SUB_NCS <= 1) ? 1 : (FV_SUB_NCS <= 2) ? 2 :
                                          (FV_SUB_NCS <= 4) ? 4 : 8;
localparam integer FV_SUB_COLSET_LOG2   = (FV_SUB_COLSETS == 1) ? 0 : (FV_SUB_COLSETS == 2) ? 1 :
                                          (FV_SUB_COLSETS == 4) ? 2 : 3;
localparam integer FV_SUB_POS_W         = FV_SUB_BANK_LOG2 + FV_SUB_COLSET_LOG2; // z bits
localparam integer FV_SUB_P_WROWS       = CFG_P_BELT_ROWS / 8;
localparam integer FV_SUB_B_WROWS       = CFG_B_BELT_ROWS / 8;
localparam integer FV_SUB_P_BASE        = 0;
localparam integer FV_SUB_B_L0_BASE     = 0;
localparam integer FV_SUB_B_L1_BASE     = FV_SUB_B_WROWS * FV_SUB_COLSETS;
localparam integer FV_SUB_BANK_DEPTH    = (FV_SUB_P_WROWS > 2 * FV_SUB_B_WROWS) ?
                                          FV_SUB_P_WROWS * FV_SUB_COLSETS :
                                          2 * FV_SUB_B_WROWS * FV_SUB_COLSETS;
localparam integer FV_SUB_BANK_AW       = (FV_SUB_BANK_DEPTH <= 64) ? 6 :
                                          (FV_SUB_BANK_DEPTH <= 128) ? 7 : 8;

// Lowest level_idc whose vertical MV range holds every usable vector (doc/belt.rst).
localparam integer FV_BELT_LEVEL_MIN    = (CFG_ROWS_IN_TURN != 0) ? 11 : 21;

// ---- Elaboration check -----------------------------------------------------------------
localparam integer FV_BELT_CFG_OK = (
    (CFG_P_BELT_ROWS % FV_BELT_TILE == 0) && (CFG_P_BELT_COLS % FV_BELT_TILE == 0) &&
    (CFG_B_BELT_ROWS % FV_BELT_TILE == 0) && (CFG_B_BELT_COLS % FV_BELT_TILE == 0) &&
    (CFG_RFC_BANKS == 16 || CFG_RFC_BANKS == 4) &&
    (FV_BELT_P_K >= 1) && (FV_BELT_B_K >= 1) &&
    (FV_BELT_P_CLAMP_X >= 0) && (FV_BELT_B_CLAMP_X >= 0) &&
    (FV_BELT_TILE * FV_BELT_P_K >= FV_BELT_P_CLAMP_X + CFG_P_SR_X + FV_BELT_MARGIN_X) &&
    (FV_BELT_TILE * FV_BELT_B_K >= FV_BELT_B_CLAMP_X + CFG_B_SR_X + FV_BELT_MARGIN_X) &&
    (FV_BELT_P_SLIDE >= 1) && (FV_BELT_B_SLIDE >= 1) &&
    (FV_BELT_P_CY_MIN <= FV_BELT_P_TOP_OFS) &&
    (FV_BELT_P_TOP_OFS + FV_BELT_TILE * (FV_BELT_SEG_MBROWS - 1) <= FV_BELT_P_CY_MAX) &&
    (FV_BELT_B_CY_MIN <= FV_BELT_B_TOP_OFS) &&
    (FV_BELT_B_TOP_OFS + FV_BELT_TILE * (FV_BELT_SEG_MBROWS - 1) <= FV_BELT_B_CY_MAX) &&
    (FV_BELT_BANK_DEPTH * CFG_RFC_BANKS * (FV_BELT_WORD_W / 8) <= CFG_BELT_BYTES) &&
    (FV_BELT_BANK_DEPTH <= (1 << FV_BELT_BANK_AW)) &&
    (FV_SUB_BANK_DEPTH <= (1 << FV_SUB_BANK_AW)) &&
    (FV_BELT_TC_MAX <= (1 << FV_BELT_SLOT_W)) &&
    (FV_BELT_TC_MAX <= (1 << FV_SUB_POS_W))) ? 1 : 0;

/* verilator lint_on UNUSEDPARAM */
