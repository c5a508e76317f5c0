// Fulmar-VENC memory formats: byte offsets, bit positions and sizes (doc/formats.rst).
// All memory formats are little-endian. *_OFS are byte offsets inside the record; *_LSB and
// *_W give a field inside the 32-bit word at that offset; *_BIT a single-bit field.
// Addresses held in descriptor words are address bits 39:8 (256-byte aligned).

// Every module that includes this file uses only part of it: unused-localparam warnings
// are waived for the file's extent (lint_on restores them for the including module).
/* verilator lint_off UNUSEDPARAM */

// ---- Frame descriptor (128 bytes, ring entry) ------------------------------------------
localparam integer FV_DSC_BYTES         = 128;
localparam integer FV_DSC_LOG2          = 7;
localparam integer FV_DSC_ADDR_SHIFT    = 8;    // address word = address[39:8]
localparam integer FV_DSC_CTRL_OFS      = 'h00;
localparam integer FV_DSC_PIC_OFS       = 'h04;
localparam integer FV_DSC_DEADLINE_OFS  = 'h08;
localparam integer FV_DSC_QP_OFS        = 'h0C;
localparam integer FV_DSC_CROP_XY_OFS   = 'h10;
localparam integer FV_DSC_CROP_WH_OFS   = 'h14;
localparam integer FV_DSC_STRIDE_OFS    = 'h18;
localparam integer FV_DSC_STAB_N_OFS    = 'h1C;
localparam integer FV_DSC_SRC_Y_OFS     = 'h20;
localparam integer FV_DSC_SRC_CB_OFS    = 'h24;
localparam integer FV_DSC_SRC_CR_OFS    = 'h28;
localparam integer FV_DSC_STAB_OFS      = 'h2C;
localparam integer FV_DSC_L0_Y_OFS      = 'h30;
localparam integer FV_DSC_L0_C_OFS      = 'h34;
localparam integer FV_DSC_L0_COL_OFS    = 'h38;
localparam integer FV_DSC_L1_Y_OFS      = 'h40;
localparam integer FV_DSC_L1_C_OFS      = 'h44;
localparam integer FV_DSC_L1_COL_OFS    = 'h48;
localparam integer FV_DSC_REC_Y_OFS     = 'h50;
localparam integer FV_DSC_REC_C_OFS     = 'h54;
localparam integer FV_DSC_REC_COL_OFS   = 'h58;
localparam integer FV_DSC_STATUS_OFS    = 'h60; // status area written by hardware
localparam integer FV_DSC_STATUS_BYTES  = 32;
localparam integer FV_DSC_STAT0_OFS     = 'h60;
localparam integer FV_DSC_ERR_LO_OFS    = 'h64;
localparam integer FV_DSC_BYTES_OFS     = 'h68;
localparam integer FV_DSC_STAT3_OFS     = 'h6C;
localparam integer FV_DSC_T_START_OFS   = 'h70;
localparam integer FV_DSC_T_END_OFS     = 'h74;
localparam integer FV_DSC_RING_END_OFS  = 'h78;
// CTRL word
localparam integer FV_DSC_TYPE_LSB      = 0;
localparam integer FV_DSC_TYPE_W        = 2;
localparam integer FV_DSC_IDR_BIT       = 2;
localparam integer FV_DSC_SPSPPS_BIT    = 3;
localparam integer FV_DSC_FMT_BIT       = 4;
localparam integer FV_DSC_SLICE_H_LSB   = 8;
localparam integer FV_DSC_SLICE_H_W     = 2;
localparam integer FV_DSC_DBF_IDC_LSB   = 10;
localparam integer FV_DSC_DBF_IDC_W     = 2;
localparam integer FV_DSC_ALPHA_LSB     = 16;   // slice_alpha_c0_offset_div2, signed
localparam integer FV_DSC_ALPHA_W       = 4;
localparam integer FV_DSC_BETA_LSB      = 20;   // slice_beta_offset_div2, signed
localparam integer FV_DSC_BETA_W        = 4;
localparam integer FV_DSC_TYPE_I        = 0;
localparam integer FV_DSC_TYPE_P        = 1;
localparam integer FV_DSC_TYPE_B        = 2;
localparam integer FV_DSC_FMT_NV12      = 0;
localparam integer FV_DSC_FMT_I420      = 1;
localparam integer FV_DSC_SLICE_ROW     = 0;
localparam integer FV_DSC_SLICE_GROUP   = 1;
localparam integer FV_DSC_SLICE_FRAME   = 2;
localparam integer FV_DSC_SLICE_DEFAULT = 3;    // use CH_STREAM.SLICE_H
// PIC word
localparam integer FV_DSC_IDR_ID_LSB    = 0;
localparam integer FV_DSC_IDR_ID_W      = 16;
localparam integer FV_DSC_POC_LSB       = 16;
localparam integer FV_DSC_POC_W         = 16;
// QP word
localparam integer FV_DSC_QP_LSB        = 0;
localparam integer FV_DSC_QP_W          = 6;
localparam integer FV_DSC_QP_OVR_BIT    = 8;
// CROP_XY, CROP_WH, STRIDE, STAB_N words: two 16-bit halves
localparam integer FV_DSC_LO16_LSB      = 0;
localparam integer FV_DSC_HI16_LSB      = 16;
localparam integer FV_DSC_HALF_W        = 16;
// STAT0 word
localparam integer FV_DSC_CODE_LSB      = 0;
localparam integer FV_DSC_CODE_W        = 8;
localparam integer FV_DSC_CLIENT_LSB    = 8;
localparam integer FV_DSC_CLIENT_W      = 4;
localparam integer FV_DSC_RESP_LSB      = 12;
localparam integer FV_DSC_RESP_W        = 2;
localparam integer FV_DSC_WRITE_BIT     = 14;
localparam integer FV_DSC_ERR_HI_LSB    = 16;
localparam integer FV_DSC_ERR_HI_W      = 8;
localparam integer FV_DSC_DONE_BIT      = 31;
// STAT3 word
localparam integer FV_DSC_SLICES_LSB    = 0;
localparam integer FV_DSC_SLICES_W      = 16;
localparam integer FV_DSC_DSC_IDX_LSB   = 16;
localparam integer FV_DSC_DSC_IDX_W     = 16;

// ---- Slice record (16 bytes per slice, in the descriptor's slice table) ------------------
localparam integer FV_SLT_BYTES         = 16;
localparam integer FV_SLT_LOG2          = 4;
localparam integer FV_SLT_RING_OFS_OFS  = 'h0;
localparam integer FV_SLT_LEN_OFS       = 'h4;
localparam integer FV_SLT_MB_OFS        = 'h8;  // FIRST_MB [15:0], MB_COUNT [31:16]
localparam integer FV_SLT_INFO_OFS      = 'hC;
localparam integer FV_SLT_QP_LSB        = 0;
localparam integer FV_SLT_QP_W          = 6;
localparam integer FV_SLT_SPSPPS_BIT    = 8;
localparam integer FV_SLT_LAST_BIT      = 9;
localparam integer FV_SLT_IDX_LSB       = 16;
localparam integer FV_SLT_IDX_W         = 16;

// ---- Tiled reconstruction and colocated data -------------------------------------------
localparam integer FV_REC_Y_TILE_BYTES  = 256;  // 16x16 luma, raster inside the tile
localparam integer FV_REC_Y_TILE_LOG2   = 8;
localparam integer FV_REC_C_TILE_BYTES  = 128;  // 8 rows x 16 bytes, Cb Cr interleaved
localparam integer FV_REC_C_TILE_LOG2   = 7;
localparam integer FV_REC_ROW_BYTES     = 16;   // one tile row, one 128-bit beat
localparam integer FV_REC_Y_ROWS        = 16;
localparam integer FV_REC_C_ROWS        = 8;
localparam integer FV_COL_MB_BYTES      = 16;   // colocated data per MB
localparam integer FV_COL_MB_LOG2       = 4;
localparam integer FV_COL_CORNER_BYTES  = 4;    // one word per corner 4x4 block
localparam integer FV_COL_MVX_LSB       = 0;
localparam integer FV_COL_MVX_W         = 14;
localparam integer FV_COL_MVY_LSB       = 14;
localparam integer FV_COL_MVY_W         = 14;
localparam integer FV_COL_L0_BIT        = 28;   // refIdxL0 = 0 (0: refIdxCol = -1)
localparam integer FV_COL_INTRA_BIT     = 29;

// ---- Row staging slot ------------------------------------------------------------------
localparam integer FV_STG_HDR_BYTES     = 32;   // header at offset 0
localparam integer FV_STG_PCM_OFS       = 32;   // I_PCM point table, 4-byte entries
localparam integer FV_STG_PCM_ENT_BYTES = 4;    // entry: body bit offset of a byte-align point
localparam integer FV_STG_PCM_ENT_ALIGN = 4;    // table capacity: W_mb rounded up to 4 entries;
                                                // body at 32 + 16 * ceil(W_mb / 4)
localparam integer FV_STG_BITS_OFS      = 'h00; // body length in bits
localparam integer FV_STG_SKIP_OFS      = 'h04; // LEAD_SKIP [15:0], TRAIL_SKIP [31:16]
localparam integer FV_STG_MBS_OFS       = 'h08; // MB_COUNT [15:0], ROW [23:16], TAG [25:24]
localparam integer FV_STG_QPD_OFS       = 'h0C; // QPD_POS: bit offset of mb_qp_delta
localparam integer FV_STG_INFO_OFS      = 'h10;
localparam integer FV_STG_SEQ_OFS       = 'h14; // SEQ [15:0]: channel row sequence number
localparam integer FV_STG_PCMN_OFS      = 'h18; // PCM_COUNT [15:0]: entries in the PCM table
localparam integer FV_STG_ROW_LSB       = 16;
localparam integer FV_STG_ROW_W         = 8;
localparam integer FV_STG_TAG_LSB       = 24;
localparam integer FV_STG_TAG_W         = 2;
localparam integer FV_STG_ROW_QP_LSB    = 0;
localparam integer FV_STG_END_QP_LSB    = 8;
localparam integer FV_STG_QP_W          = 6;
localparam integer FV_STG_CARRIER_BIT   = 16;
localparam integer FV_STG_FIRST_BIT     = 17;   // row is the first row of its slice
localparam integer FV_STG_LAST_BIT      = 18;   // row is the last row of its slice
localparam integer FV_STG_BITS_W        = 32;
localparam integer FV_STG_SKIP_W        = 16;
localparam integer FV_STG_MIN_SLOTS     = 4;

// ---- Bitstream ring --------------------------------------------------------------------
localparam integer FV_BS_ALIGN          = 256;  // base and size alignment, burst boundary
localparam integer FV_BS_PTR_W          = 28;   // byte offsets in the ring
localparam integer FV_BS_BURST_MAX      = 256;  // bytes per write burst, never crosses 256

// ---- Deblocking save area (per MB column of the last row of the preempted group) --------
localparam integer FV_SAV_MB_BYTES      = 128;
localparam integer FV_SAV_MB_LOG2       = 7;
localparam integer FV_SAV_Y_OFS         = 0;    // luma rows 12..15, 16 bytes each
localparam integer FV_SAV_Y_BYTES       = 64;
localparam integer FV_SAV_Y_ROW0        = 12;
localparam integer FV_SAV_C_OFS         = 64;   // CbCr rows 6..7, 16 bytes each
localparam integer FV_SAV_C_BYTES       = 32;
localparam integer FV_SAV_C_ROW0        = 6;
localparam integer FV_SAV_D_OFS         = 96;   // 128-bit deblocking data word
localparam integer FV_SAV_D_QP_LSB      = 0;    // qP used by deblocking (0 for I_PCM)
localparam integer FV_SAV_D_QP_W        = 6;
localparam integer FV_SAV_D_INTRA_BIT   = 6;
localparam integer FV_SAV_D_NZ_LSB      = 7;    // bottom 4x4 blocks, left to right
localparam integer FV_SAV_D_NZ_W        = 4;
localparam integer FV_SAV_D_Q0_LSB      = 11;   // bottom-left 8x8 motion record
localparam integer FV_SAV_D_Q1_LSB      = 69;   // bottom-right 8x8 motion record
localparam integer FV_SAV_D_Q_W         = 58;
localparam integer FV_SAV_Q_PL0_BIT     = 0;    // offsets inside a motion record
localparam integer FV_SAV_Q_PL1_BIT     = 1;
localparam integer FV_SAV_Q_L0X_LSB     = 2;
localparam integer FV_SAV_Q_L0Y_LSB     = 16;
localparam integer FV_SAV_Q_L1X_LSB     = 30;
localparam integer FV_SAV_Q_L1Y_LSB     = 44;
localparam integer FV_SAV_Q_MV_W        = 14;

// ---- Context RAM record (per channel, 8 words of 128 bits) ------------------------------
localparam integer FV_CTX_WORD_W        = 128;
localparam integer FV_CTX_WORDS         = 8;
localparam integer FV_CTX_W             = FV_CTX_WORD_W * FV_CTX_WORDS;
// Bit positions in the 1024-bit record (word n holds bits 128n+127..128n).
// Word 0: frame and sequence
localparam integer FV_CTX_DESC_IDX_LSB  = 0;
localparam integer FV_CTX_DESC_IDX_W    = 16;
localparam integer FV_CTX_ACTIVE_BIT    = 16;
localparam integer FV_CTX_NEED_IDR_BIT  = 17;
localparam integer FV_CTX_NEXT_ROW_LSB  = 18;
localparam integer FV_CTX_NEXT_ROW_W    = 8;
localparam integer FV_CTX_FRAME_NUM_LSB = 26;
localparam integer FV_CTX_FRAME_NUM_W   = 8;
localparam integer FV_CTX_POC_LSB       = 34;
localparam integer FV_CTX_POC_W         = 16;
localparam integer FV_CTX_WMB_M1_LSB    = 50;
localparam integer FV_CTX_HMB_M1_LSB    = 58;
localparam integer FV_CTX_MB_M1_W       = 8;
localparam integer FV_CTX_SLICE_IDX_LSB = 66;
localparam integer FV_CTX_SLICE_IDX_W   = 16;
localparam integer FV_CTX_SEQ_OK_BIT    = 82;
localparam integer FV_CTX_FME_ON_BIT    = 83;   // FME_ON sampled at the frame's first MB
localparam integer FV_CTX_T_START_LSB   = 96;
localparam integer FV_CTX_T_START_W     = 32;
// Word 1: belt position and staging
localparam integer FV_CTX_D16_L0_LSB    = 128;
localparam integer FV_CTX_D16_L1_LSB    = 132;
localparam integer FV_CTX_D16_W         = 4;
localparam integer FV_CTX_STG_WR_LSB    = 136;
localparam integer FV_CTX_STG_RD_LSB    = 144;
localparam integer FV_CTX_STG_SLOT_W    = 8;
localparam integer FV_CTX_STG_USED_LSB  = 152;
localparam integer FV_CTX_STG_USED_W    = 9;
localparam integer FV_CTX_STG_SEQ_LSB   = 161;
localparam integer FV_CTX_STG_SEQ_W     = 16;
// Word 2: rate state (doc/algorithms-coding.rst, rate control); SIZE_Q is held by rc
localparam integer FV_CTX_RC_VBUF_LSB   = 256;  // VBUF: buffer deviation, signed, 1/16 bit
localparam integer FV_CTX_RC_VBUF_W     = 36;
localparam integer FV_CTX_RC_NDONE_LSB  = 292;  // N_DONE: MBs counted since the last reset
localparam integer FV_CTX_RC_NDISP_LSB  = 308;  // N_DISP: index of the next MB to dispatch
localparam integer FV_CTX_RC_N_W        = 16;
localparam integer FV_CTX_RC_QPPREV_LSB = 324;  // QP_PREV: QP of the previous row
localparam integer FV_CTX_RC_QPSLC_LSB  = 330;  // QP_SLICE: QP of the slice's first row
localparam integer FV_CTX_RC_QP_W       = 6;
localparam integer FV_CTX_RC_FIRST_BIT  = 336;  // FIRST: the next row is a frame's first
// Words 4..6: packer state
localparam integer FV_CTX_PK_WP_LSB     = 512;
localparam integer FV_CTX_PK_SSTART_LSB = 540;
localparam integer FV_CTX_PK_FBYTES_LSB = 568;
localparam integer FV_CTX_PK_FBYTES_W   = 32;
localparam integer FV_CTX_PK_SLOT_LSB   = 600;
localparam integer FV_CTX_PK_ROWS_LSB   = 608;
localparam integer FV_CTX_PK_ROWS_W     = 8;
localparam integer FV_CTX_PK_SKIP_LSB   = 616;
localparam integer FV_CTX_PK_SKIP_W     = 16;
localparam integer FV_CTX_PK_QP_LSB     = 632;
localparam integer FV_CTX_PK_QP_W       = 6;
localparam integer FV_CTX_PK_ZEROS_LSB  = 638;
localparam integer FV_CTX_PK_ZEROS_W    = 2;
localparam integer FV_CTX_PK_BITPOS_LSB = 640;
localparam integer FV_CTX_PK_BITPOS_W   = 27;
localparam integer FV_CTX_PK_ACC_LSB    = 667;
localparam integer FV_CTX_PK_ACC_W      = 7;
localparam integer FV_CTX_PK_ACCN_LSB   = 674;
localparam integer FV_CTX_PK_ACCN_W     = 3;
localparam integer FV_CTX_PK_STATE_LSB  = 677;
localparam integer FV_CTX_PK_STATE_W    = 4;
localparam integer FV_CTX_PK_BEATN_LSB  = 681;
localparam integer FV_CTX_PK_BEATN_W    = 5;
localparam integer FV_CTX_PK_INSL_BIT   = 686;
localparam integer FV_CTX_PK_QPDONE_BIT = 687;
localparam integer FV_CTX_PK_PCMI_LSB   = 688;  // next PCM table entry of the row in progress
localparam integer FV_CTX_PK_PCMI_W     = 9;
localparam integer FV_CTX_PK_BEAT_LSB   = 768;  // word 6: partial output beat
localparam integer FV_CTX_PK_BEAT_W     = 128;

/* verilator lint_on UNUSEDPARAM */
