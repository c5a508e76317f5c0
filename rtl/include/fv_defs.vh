// Fulmar-VENC encodings (localparams only): frame, slice and MB types, partitions, intra
// modes, memory-port clients and responses, status codes, slice heights, channel classes,
// rate-control modes. Independent of the configuration; included inside module bodies
// (after fv_cfg_derived.vh by convention, though it uses none of its values).
// doc/interfaces.rst gives the meaning of each value; doc/algorithms-coding.rst maps the
// internal MB types to the standard's mb_type and sub_mb_type values.

// Every module that includes this file uses only part of it: unused-localparam warnings
// are waived for the file's extent (lint_on restores them for the including module).
/* verilator lint_off UNUSEDPARAM */

// Numeric conventions
localparam integer FV_MV_W = 14;                // MV component, quarter-pel, two's complement
localparam integer FV_MV2_W = 2 * FV_MV_W;      // packed MV: x at [13:0], y at [27:14]
localparam integer FV_MV_X_LSB = 0;
localparam integer FV_MV_Y_LSB = FV_MV_W;
localparam integer FV_MVD_W = 15;               // MV difference component
localparam integer FV_MVD2_W = 2 * FV_MVD_W;    // packed MVD: x low, y high
localparam integer FV_COST_W = 20;              // unsigned, saturating at all ones
localparam [FV_COST_W-1:0] FV_COST_MAX = {FV_COST_W{1'b1}};
localparam integer FV_QP_W = 6;                 // 0..51
localparam integer FV_QP_MAX = 51;
localparam integer FV_PIX_W = 8;                // full-resolution sample
localparam integer FV_SUBPIX_W = 6;             // subsampled 4x4 average, 6 bits
localparam integer FV_NNZ_W = 5;                // total_coeff of a 4x4 block, 0..16
localparam integer FV_LEVEL_W = 16;             // coefficient level, two's complement
localparam integer FV_REFIDX_W = 2;             // ref_idx, two's complement; -1 = list unused
localparam [FV_REFIDX_W-1:0] FV_REFIDX_NONE = 2'b11;
localparam integer FV_NLIST = 2;                // L0, L1
localparam integer FV_LIST_L0 = 0;
localparam integer FV_LIST_L1 = 1;
localparam integer FV_NREF = 2;                 // reference slots in the frame table (L0, L1)
localparam integer FV_MB_BITS_W = 12;           // bits of one macroblock_layer (<= 3,200)
localparam integer FV_MB_BITS_MAX = 3200;       // 128 + RawMbBits, Main profile

// Frame types (frame-parameter table FT); the same codes as the descriptor's CTRL.TYPE
localparam integer FV_FTYPE_W = 2;
localparam [FV_FTYPE_W-1:0] FV_FTYPE_I = 2'd0;
localparam [FV_FTYPE_W-1:0] FV_FTYPE_P = 2'd1;
localparam [FV_FTYPE_W-1:0] FV_FTYPE_B = 2'd2;

// slice_type values written in slice headers
localparam integer FV_SLT_P = 5;
localparam integer FV_SLT_B = 6;
localparam integer FV_SLT_I = 7;

// nal_unit_type and nal_ref_idc values
localparam integer FV_NUT_SLICE = 1;
localparam integer FV_NUT_IDR = 5;
localparam integer FV_NUT_SPS = 7;
localparam integer FV_NUT_PPS = 8;
localparam integer FV_NRI_HDR = 3;              // SPS, PPS, IDR slices
localparam integer FV_NRI_P = 2;
localparam integer FV_NRI_B = 0;

// Internal MB kinds (MBK). Intra kinds are the values below FV_MBK_P_SKIP.
localparam integer FV_MBK_W = 4;
localparam [FV_MBK_W-1:0] FV_MBK_I4 = 4'd0;     // I_NxN (Intra4x4)
localparam [FV_MBK_W-1:0] FV_MBK_I16 = 4'd1;    // I_16x16_<mode>_<cbp>
localparam [FV_MBK_W-1:0] FV_MBK_IPCM = 4'd2;   // I_PCM
localparam [FV_MBK_W-1:0] FV_MBK_P_SKIP = 4'd3; // P_Skip
localparam [FV_MBK_W-1:0] FV_MBK_P_INTER = 4'd4; // P_L0_16x16, P_L0_L0_16x8/8x16, P_8x8
localparam [FV_MBK_W-1:0] FV_MBK_B_SKIP = 4'd5; // B_Skip
localparam [FV_MBK_W-1:0] FV_MBK_B_DIRECT = 4'd6; // B_Direct_16x16
localparam [FV_MBK_W-1:0] FV_MBK_B_INTER = 4'd7; // B_<pd>_16x16, B_<pd>_<pd>_16x8/8x16, B_8x8

// Partition types (PT) of inter MBs
localparam integer FV_PT_W = 2;
localparam [FV_PT_W-1:0] FV_PT_16X16 = 2'd0;
localparam [FV_PT_W-1:0] FV_PT_16X8 = 2'd1;
localparam [FV_PT_W-1:0] FV_PT_8X16 = 2'd2;
localparam [FV_PT_W-1:0] FV_PT_8X8 = 2'd3;

// Prediction direction (PD) of a partition or 8x8 sub-MB
localparam integer FV_PD_W = 2;
localparam [FV_PD_W-1:0] FV_PD_L0 = 2'd0;
localparam [FV_PD_W-1:0] FV_PD_L1 = 2'd1;
localparam [FV_PD_W-1:0] FV_PD_BI = 2'd2;
localparam [FV_PD_W-1:0] FV_PD_DIRECT = 2'd3;   // B_Direct_8x8 sub-MB only

// Sub-partition size (SPT) of an 8x8 sub-MB; this release searches and codes 8x8 only
localparam integer FV_SPT_W = 2;
localparam [FV_SPT_W-1:0] FV_SPT_8X8 = 2'd0;
localparam [FV_SPT_W-1:0] FV_SPT_8X4 = 2'd1;
localparam [FV_SPT_W-1:0] FV_SPT_4X8 = 2'd2;
localparam [FV_SPT_W-1:0] FV_SPT_4X4 = 2'd3;

// Partition result index (PIDX) in the refinement and fractional records
localparam integer FV_NPIDX = 9;
localparam integer FV_PIDX_16X16 = 0;
localparam integer FV_PIDX_16X8_0 = 1;          // top
localparam integer FV_PIDX_16X8_1 = 2;          // bottom
localparam integer FV_PIDX_8X16_0 = 3;          // left
localparam integer FV_PIDX_8X16_1 = 4;          // right
localparam integer FV_PIDX_8X8_0 = 5;           // quadrants 0..3 in raster order: 5..8

// Intra4x4 prediction modes (standard numbering)
localparam integer FV_I4M_W = 4;
localparam [FV_I4M_W-1:0] FV_I4_V = 4'd0;
localparam [FV_I4M_W-1:0] FV_I4_H = 4'd1;
localparam [FV_I4M_W-1:0] FV_I4_DC = 4'd2;
localparam [FV_I4M_W-1:0] FV_I4_DDL = 4'd3;
localparam [FV_I4M_W-1:0] FV_I4_DDR = 4'd4;
localparam [FV_I4M_W-1:0] FV_I4_VR = 4'd5;
localparam [FV_I4M_W-1:0] FV_I4_HD = 4'd6;
localparam [FV_I4M_W-1:0] FV_I4_VL = 4'd7;
localparam [FV_I4M_W-1:0] FV_I4_HU = 4'd8;
// Coded Intra4x4 mode (I4C): bit 3 prev_intra4x4_pred_mode_flag, bits 2:0 rem_intra4x4_pred_mode
localparam integer FV_I4C_W = 4;

// Intra16x16 prediction modes (standard numbering)
localparam integer FV_I16M_W = 2;
localparam [FV_I16M_W-1:0] FV_I16_V = 2'd0;
localparam [FV_I16M_W-1:0] FV_I16_H = 2'd1;
localparam [FV_I16M_W-1:0] FV_I16_DC = 2'd2;
localparam [FV_I16M_W-1:0] FV_I16_PLANE = 2'd3;

// Intra chroma prediction modes (standard numbering)
localparam integer FV_CIM_W = 2;
localparam [FV_CIM_W-1:0] FV_CIM_DC = 2'd0;
localparam [FV_CIM_W-1:0] FV_CIM_H = 2'd1;
localparam [FV_CIM_W-1:0] FV_CIM_V = 2'd2;
localparam [FV_CIM_W-1:0] FV_CIM_PLANE = 2'd3;

// Coefficient block numbers (CBLK) in the reconstruction-to-CAVLC buffer and NNZ arrays
localparam integer FV_NCBLK = 27;
localparam integer FV_CBLK_Y0 = 0;              // luma 4x4 blocks 0..15, luma4x4BlkIdx order
localparam integer FV_CBLK_YDC = 16;            // Intra16x16 luma DC
localparam integer FV_CBLK_CBDC = 17;           // Cb DC (4 coefficients)
localparam integer FV_CBLK_CRDC = 18;           // Cr DC (4 coefficients)
localparam integer FV_CBLK_CB0 = 19;            // Cb AC blocks 19..22, chroma4x4BlkIdx order
localparam integer FV_CBLK_CR0 = 23;            // Cr AC blocks 23..26
localparam integer FV_CBP_W = 6;                // coded_block_pattern: [3:0] luma, [5:4] chroma

// Neighbor availability bits (MB header AVL)
localparam integer FV_AVL_W = 4;
localparam integer FV_AVL_A = 0;                // left
localparam integer FV_AVL_B = 1;                // top
localparam integer FV_AVL_C = 2;                // top-right
localparam integer FV_AVL_D = 3;                // top-left

// Memory-port clients; the AXI ID of a request is its client number, which STAT0.CLIENT and
// CH_ERR_INFO.CLIENT report
localparam integer FV_NUM_CLI = 11;
localparam integer FV_CLI_W = 4;
localparam [FV_CLI_W-1:0] FV_CLI_DESC = 4'd0;   // sch: descriptor read, status write
localparam [FV_CLI_W-1:0] FV_CLI_SRC = 4'd1;    // src: source frame read
localparam [FV_CLI_W-1:0] FV_CLI_FILL = 4'd2;   // rfc: belt fill read (luma reference)
localparam [FV_CLI_W-1:0] FV_CLI_CFETCH = 4'd3; // mc: chroma reference read
localparam [FV_CLI_W-1:0] FV_CLI_COLR = 4'd4;   // nbr: colocated data read (B frames)
localparam [FV_CLI_W-1:0] FV_CLI_COLW = 4'd5;   // nbr: colocated data write (I, P frames)
localparam [FV_CLI_W-1:0] FV_CLI_RECW = 4'd6;   // dbf: reconstructed tile write
localparam [FV_CLI_W-1:0] FV_CLI_DBSV = 4'd7;   // dbf: deblocking save and restore
localparam [FV_CLI_W-1:0] FV_CLI_STGW = 4'd8;   // vlc: row staging write
localparam [FV_CLI_W-1:0] FV_CLI_STGR = 4'd9;   // nal: row staging read
localparam [FV_CLI_W-1:0] FV_CLI_BSW = 4'd10;   // nal: bitstream ring write

// Memory-port response codes (read data and write response); non-zero is an error
localparam integer FV_MRSP_W = 2;
localparam [FV_MRSP_W-1:0] FV_MRSP_OKAY = 2'd0;
localparam [FV_MRSP_W-1:0] FV_MRSP_DROP = 2'd1; // aborted frame, completed without AXI
localparam [FV_MRSP_W-1:0] FV_MRSP_SLVERR = 2'd2;
localparam [FV_MRSP_W-1:0] FV_MRSP_DECERR = 2'd3;

// Frame status codes (descriptor STAT0.CODE, doc/formats.rst); the same values as the
// register map's FSTAT codes (fv_regs.vh FV_FSTAT_*, CH_STATUS.LAST_STATUS)
localparam integer FV_ST_W = 8;
localparam [FV_ST_W-1:0] FV_ST_OK = 8'd0;
localparam [FV_ST_W-1:0] FV_ST_BUS_ERR = 8'd1;  // SLVERR or DECERR on a request of the frame
localparam [FV_ST_W-1:0] FV_ST_ABORTED = 8'd2;  // software abort of the channel
localparam [FV_ST_W-1:0] FV_ST_STG_OVF = 8'd3;  // row staging slot overflow
localparam [FV_ST_W-1:0] FV_ST_BAD_DESC = 8'd4; // descriptor check failed, nothing coded
localparam [FV_ST_W-1:0] FV_ST_NEED_IDR = 8'd5; // non-IDR frame while an IDR frame is needed
localparam [FV_ST_W-1:0] FV_ST_SKIPPED_LATE = 8'd6; // skipped by the deadline policy

// Slice height codes (descriptor CTRL.SLICE_H 0..2; code 3 there selects CH_STREAM.SLICE_H)
localparam integer FV_SLH_W = 2;
localparam [FV_SLH_W-1:0] FV_SLH_ROW = 2'd0;    // one MB row
localparam [FV_SLH_W-1:0] FV_SLH_GROUP = 2'd1;  // one group (four MB rows)
localparam [FV_SLH_W-1:0] FV_SLH_FRAME = 2'd2;  // whole frame (real-time channels only)

// Channel classes; the same codes as CH_CLASS.CLASS (fv_regs.vh FV_CLASS_*)
localparam integer FV_CLS_W = 1;
localparam [FV_CLS_W-1:0] FV_CLS_BE = 1'b0;     // best-effort: weighted round-robin
localparam [FV_CLS_W-1:0] FV_CLS_RT = 1'b1;     // real-time: earliest deadline first

// Rate-control modes (CH_RC_MODE.MODE; 3 is refused by the register with PSLVERR)
localparam integer FV_RCM_W = 2;
localparam [FV_RCM_W-1:0] FV_RCM_FIXED = 2'd0;
localparam [FV_RCM_W-1:0] FV_RCM_CBR = 2'd1;
localparam [FV_RCM_W-1:0] FV_RCM_VBR = 2'd2;

// Source formats
localparam integer FV_SFMT_W = 1;
localparam [FV_SFMT_W-1:0] FV_SFMT_NV12 = 1'b0;
localparam [FV_SFMT_W-1:0] FV_SFMT_I420 = 1'b1;

// Rate control: a row's QP uses the coded sizes of MBs at least this many coding-order
// positions earlier (doc/algorithms-coding.rst states the rule; the values must agree)
localparam integer FV_RC_K = 32;

/* verilator lint_on UNUSEDPARAM */
