// Fulmar-VENC interface constants and record layouts (localparams only).
// Include inside a module body after fv_cfg_derived.vh and fv_defs.vh; included once per
// module, no include guard. doc/interfaces.rst defines every signal and record named here.
// Record convention: field F of record R occupies bits [FV_R_F_LSB +: FV_R_F_W]; an array
// field has FV_R_F_N elements, element e at [FV_R_F_LSB + e * FV_R_F_W +: FV_R_F_W]; the
// record width is FV_R_W. A field named MBH holds a whole MB header (FV_MBH layout).
// Pixel arrays: element e = row * width + column (x fastest). MVs packed as in fv_defs.vh.
// Per-quadrant arrays (REF, MV): element 2q+l for 8x8 quadrant q (raster) and list l.
// Per-partition arrays (PD, MVD, MVP): element k or 2k+l for partition k in coding order.

// Every module that includes this file uses only part of it: unused-localparam warnings
// are waived for the file's extent (lint_on restores them for the including module).
/* verilator lint_off UNUSEDPARAM */

// Widths of fields that are not derived from the configuration
localparam integer FV_STRIDE_W = 16;            // source stride, bytes
localparam integer FV_STG_SLOT_W = 4;           // staging slot index (16 slots per channel)
localparam integer FV_STG_SZ_W = 20;            // staging slot size, bytes
localparam integer FV_ROW_BITS_W = 23;          // bit offset or count within a staging slot
localparam integer FV_RING_W = 28;              // bitstream ring offset, bytes (FV_BS_PTR_W)
localparam integer FV_PPX_W = FV_PIX_X_W - 2;   // signed partition column (4 px units)
localparam integer FV_PPY_W = FV_PIX_Y_W - 2;   // signed partition row (4 px units)

// Pipeline constants
localparam integer FV_SRC_SLOTS = 8;            // source queue slots
localparam integer FV_SRC_SLOT_W = 3;
localparam integer FV_SRC_RD_LAT = 1;           // source slot read data, cycles after rd_en
localparam integer FV_LEASE_DEPTH = 16;         // leases held at once
localparam integer FV_NREGION = 4;              // refinement regions per MB
localparam integer FV_NREGION_W = 2;
localparam integer FV_REGION_SIDE = 32;         // region buffer, 32x32 pixels
localparam integer FV_BUF_W = 128;              // ping-pong pixel buffer word, 16 bytes

// MB header flag bits (FV_MBH_FLG)
localparam integer FV_MBF_N = 12;
localparam integer FV_MBF_FRM_FIRST = 0;        // first MB of the frame (position 0)
localparam integer FV_MBF_FRM_LAST = 1;         // last MB of the frame
localparam integer FV_MBF_RUN_FIRST = 2;        // first MB of a run (groups dispatched together)
localparam integer FV_MBF_RUN_LAST = 3;         // last MB of a run
localparam integer FV_MBF_GRP_FIRST = 4;        // first MB of a group in coding order
localparam integer FV_MBF_GRP_LAST = 5;         // last MB of a group in coding order
localparam integer FV_MBF_ROW_FIRST = 6;        // MB column 0
localparam integer FV_MBF_ROW_LAST = 7;         // last MB column
localparam integer FV_MBF_SLC_FIRST = 8;        // first MB of the slice in raster order
localparam integer FV_MBF_SLC_LAST = 9;         // last MB of the slice in coding order
localparam integer FV_MBF_SLC_ROW0 = 10;        // MB lies in the first row of its slice
localparam integer FV_MBF_QPD = 11;             // column 0 of a later row: first carrier candidate

// Row-done flag bits (FV_ROWR_FLG)
localparam integer FV_RWF_N = 5;
localparam integer FV_RWF_SLC_ROW0 = 0;         // first row of its slice
localparam integer FV_RWF_SLC_LAST = 1;         // last row of its slice
localparam integer FV_RWF_FRM_LAST = 2;         // last row of the frame
localparam integer FV_RWF_RUN_LAST = 3;         // last row of the run
localparam integer FV_RWF_OVF = 4;              // the row overflowed its slot

// Integer-neighbor cost order (FV_RFR_NC): offsets (dx, dy) in full pels
localparam integer FV_NC_MM = 0;                // (-1, -1)
localparam integer FV_NC_ZM = 1;                // ( 0, -1)
localparam integer FV_NC_PM = 2;                // (+1, -1)
localparam integer FV_NC_MZ = 3;                // (-1,  0)
localparam integer FV_NC_PZ = 4;                // (+1,  0)
localparam integer FV_NC_MP = 5;                // (-1, +1)
localparam integer FV_NC_ZP = 6;                // ( 0, +1)
localparam integer FV_NC_PP = 7;                // (+1, +1)

// Neighbor total_coeff edge order (FV_NNR_NA, FV_NNR_NB, FV_TVH_NA, FV_TVH_NB)
localparam integer FV_NNR_Y0 = 0;               // luma 0..3
localparam integer FV_NNR_CB0 = 4;              // Cb 0..1
localparam integer FV_NNR_CR0 = 6;              // Cr 0..1
// Per-MB total_coeff order (FV_NWC_NNZ)
localparam integer FV_NZ24_Y0 = 0;              // luma4x4BlkIdx 0..15
localparam integer FV_NZ24_CB0 = 16;            // Cb chroma4x4BlkIdx 0..3
localparam integer FV_NZ24_CR0 = 20;            // Cr chroma4x4BlkIdx 0..3

// Source layout in 16-byte words (source slots and every copy of the source in a buffer)
localparam integer FV_SRCW_Y0 = 0;              // luma row j at word j, 16 words
localparam integer FV_SRCW_CB0 = 16;            // Cb rows 2k, 2k+1 at word 16+k, 4 words
localparam integer FV_SRCW_CR0 = 20;            // Cr rows 2k, 2k+1 at word 20+k, 4 words
localparam integer FV_SRCW_N = 24;
localparam integer FV_SRCW_AW = 5;

// Refinement-to-fractional buffers (per half)
localparam integer FV_RFB_SRC0 = 0;             // rfn to fme source buffer, FV_SRCW layout
localparam integer FV_RFB_WORDS = 24;
localparam integer FV_RFB_AW = 5;
localparam integer FV_RFG_NBS = FV_REGION_SIDE / FV_RD_BLK;  // region blocks per side (2 / 4)
localparam integer FV_RFG_NB = FV_RFG_NBS * FV_RFG_NBS;      // blocks per region (4 / 16)
localparam integer FV_RFG_WORDS = FV_NREGION * FV_RFG_NB;    // region words per half (16 / 64)
localparam integer FV_RFG_AW = 6;
localparam integer FV_RFG_W = FV_BRD_W;                      // one block read per word
localparam integer FV_RFR_ENTRIES = 18;         // result entry 9l+pidx
localparam integer FV_RFR_AW = 5;

// Fractional-to-mode-decision buffers (per half)
localparam integer FV_FMB_SRC0 = 0;             // source, FV_SRCW layout
localparam integer FV_FMB_WORDS = 24;
localparam integer FV_FMB_AW = 5;
localparam integer FV_FMR_ENTRIES = 9;          // entry pidx
localparam integer FV_FMR_AW = 4;

// Mode-decision-to-reconstruction buffer (per half)
localparam integer FV_MDB_SRC0 = 0;             // source, FV_SRCW layout
localparam integer FV_MDB_PRED0 = 24;           // intra prediction, FV_SRCW layout
localparam integer FV_MDB_WORDS = 48;
localparam integer FV_MDB_AW = 6;

// Reconstruction-to-CAVLC buffer (per half)
localparam integer FV_TVB_COEF0 = 0;            // block b coeffs 8c..8c+7 at word 2b+c
localparam integer FV_TVB_PCM0 = 0;             // I_PCM samples, FV_SRCW layout
localparam integer FV_TVB_WORDS = 54;
localparam integer FV_TVB_AW = 6;

// Reconstruction-to-deblocking buffer (per half)
localparam integer FV_TDB_Y0 = 0;               // luma row j at word j
localparam integer FV_TDB_C0 = 16;              // CbCr interleaved row j at word 16+j
localparam integer FV_TDB_WORDS = 24;
localparam integer FV_TDB_AW = 5;

// Record layouts

// MB header: MB command payload; first field of every stage header (FV_MBH)
localparam integer FV_MBH_TAG_W = FV_TAG_W; // frame tag (frame-parameter table index)
localparam integer FV_MBH_TAG_LSB = 0;
localparam integer FV_MBH_CH_W = FV_CH_W;                   // channel (copy of the table entry)
localparam integer FV_MBH_CH_LSB = FV_MBH_TAG_LSB + FV_MBH_TAG_W;
localparam integer FV_MBH_FT_W = FV_FTYPE_W;                // frame type FV_FTYPE_* (copy)
localparam integer FV_MBH_FT_LSB = FV_MBH_CH_LSB + FV_MBH_CH_W;
localparam integer FV_MBH_MBX_W = FV_MBX_W;                 // MB column
localparam integer FV_MBH_MBX_LSB = FV_MBH_FT_LSB + FV_MBH_FT_W;
localparam integer FV_MBH_MBY_W = FV_MBY_W;                 // MB row
localparam integer FV_MBH_MBY_LSB = FV_MBH_MBX_LSB + FV_MBH_MBX_W;
localparam integer FV_MBH_POS_W = FV_POS_W;                 // coding-order position in the frame
localparam integer FV_MBH_POS_LSB = FV_MBH_MBY_LSB + FV_MBH_MBY_W;
localparam integer FV_MBH_DEPV_W = 1; // 1: at least one neighbor A/B/C is available
localparam integer FV_MBH_DEPV_LSB = FV_MBH_POS_LSB + FV_MBH_POS_W;
localparam integer FV_MBH_DEP_W = FV_POS_W; // position of the latest-coded available neighbor
localparam integer FV_MBH_DEP_LSB = FV_MBH_DEPV_LSB + FV_MBH_DEPV_W;
localparam integer FV_MBH_GROW_W = FV_GROW_W;               // row within the group
localparam integer FV_MBH_GROW_LSB = FV_MBH_DEP_LSB + FV_MBH_DEP_W;
localparam integer FV_MBH_AVL_W = FV_AVL_W;                 // neighbor availability, FV_AVL_* bits
localparam integer FV_MBH_AVL_LSB = FV_MBH_GROW_LSB + FV_MBH_GROW_W;
localparam integer FV_MBH_FLG_W = FV_MBF_N;                 // flags, FV_MBF_* bits
localparam integer FV_MBH_FLG_LSB = FV_MBH_AVL_LSB + FV_MBH_AVL_W;
localparam integer FV_MBH_QP_W = FV_QP_W;                   // row QP
localparam integer FV_MBH_QP_LSB = FV_MBH_FLG_LSB + FV_MBH_FLG_W;
localparam integer FV_MBH_STG_W = FV_STG_SLOT_W;            // row staging slot of the MB's row
localparam integer FV_MBH_STG_LSB = FV_MBH_QP_LSB + FV_MBH_QP_W;
localparam integer FV_MBH_BTOP_W = FV_BTOP_W; // belt top per list used by the MB, signed, MB rows
localparam integer FV_MBH_BTOP_N = FV_NLIST;
localparam integer FV_MBH_BTOP_LSB = FV_MBH_STG_LSB + FV_MBH_STG_W;
localparam integer FV_MBH_W = FV_MBH_BTOP_LSB + FV_MBH_BTOP_N * FV_MBH_BTOP_W;

// group-start event (sch to rfc) (FV_GRP)
localparam integer FV_GRP_TAG_W = FV_TAG_W;                 // frame tag
localparam integer FV_GRP_TAG_LSB = 0;
localparam integer FV_GRP_CH_W = FV_CH_W;                   // channel
localparam integer FV_GRP_CH_LSB = FV_GRP_TAG_LSB + FV_GRP_TAG_W;
localparam integer FV_GRP_FT_W = FV_FTYPE_W;                // frame type
localparam integer FV_GRP_FT_LSB = FV_GRP_CH_LSB + FV_GRP_CH_W;
localparam integer FV_GRP_GY0_W = FV_MBY_W;                 // first MB row of the group
localparam integer FV_GRP_GY0_LSB = FV_GRP_FT_LSB + FV_GRP_FT_W;
localparam integer FV_GRP_ROWS_W = FV_NROWS_W;              // MB rows in the group, 1..4
localparam integer FV_GRP_ROWS_LSB = FV_GRP_GY0_LSB + FV_GRP_GY0_W;
localparam integer FV_GRP_BTOP_W = FV_BTOP_W; // belt top per list, signed, MB rows (16 luma rows)
localparam integer FV_GRP_BTOP_N = FV_NLIST;
localparam integer FV_GRP_BTOP_LSB = FV_GRP_ROWS_LSB + FV_GRP_ROWS_W;
localparam integer FV_GRP_RIT_W = 1; // 1: rows-in-turn row start (same belt offset)
localparam integer FV_GRP_RIT_LSB = FV_GRP_BTOP_LSB + FV_GRP_BTOP_N * FV_GRP_BTOP_W;
localparam integer FV_GRP_RROW_W = FV_GROW_W; // row being started (rows-in-turn), else 0
localparam integer FV_GRP_RROW_LSB = FV_GRP_RIT_LSB + FV_GRP_RIT_W;
localparam integer FV_GRP_RUNF_W = 1;                       // first group of a run
localparam integer FV_GRP_RUNF_LSB = FV_GRP_RROW_LSB + FV_GRP_RROW_W;
localparam integer FV_GRP_FRMF_W = 1;                       // first group of the frame
localparam integer FV_GRP_FRMF_LSB = FV_GRP_RUNF_LSB + FV_GRP_RUNF_W;
localparam integer FV_GRP_W = FV_GRP_FRMF_LSB + FV_GRP_FRMF_W;

// frame-parameter table entry (sch writes; all units read by tag) (FV_FTB)
localparam integer FV_FTB_CH_W = FV_CH_W;                   // channel
localparam integer FV_FTB_CH_LSB = 0;
localparam integer FV_FTB_FT_W = FV_FTYPE_W;                // frame type FV_FTYPE_*
localparam integer FV_FTB_FT_LSB = FV_FTB_CH_LSB + FV_FTB_CH_W;
localparam integer FV_FTB_IDR_W = 1;                        // IDR picture
localparam integer FV_FTB_IDR_LSB = FV_FTB_FT_LSB + FV_FTB_FT_W;
localparam integer FV_FTB_HDR_W = 1;                        // SPS and PPS precede the frame
localparam integer FV_FTB_HDR_LSB = FV_FTB_IDR_LSB + FV_FTB_IDR_W;
localparam integer FV_FTB_CLS_W = FV_CLS_W;                 // channel class
localparam integer FV_FTB_CLS_LSB = FV_FTB_HDR_LSB + FV_FTB_HDR_W;
localparam integer FV_FTB_MBWM1_W = FV_MBX_W;               // width in MBs minus 1
localparam integer FV_FTB_MBWM1_LSB = FV_FTB_CLS_LSB + FV_FTB_CLS_W;
localparam integer FV_FTB_MBHM1_W = FV_MBY_W;               // height in MBs minus 1
localparam integer FV_FTB_MBHM1_LSB = FV_FTB_MBWM1_LSB + FV_FTB_MBWM1_W;
localparam integer FV_FTB_CROPX_W = FV_STRIDE_W;            // source crop origin x, pixels
localparam integer FV_FTB_CROPX_LSB = FV_FTB_MBHM1_LSB + FV_FTB_MBHM1_W;
localparam integer FV_FTB_CROPY_W = FV_STRIDE_W;            // source crop origin y, pixels
localparam integer FV_FTB_CROPY_LSB = FV_FTB_CROPX_LSB + FV_FTB_CROPX_W;
localparam integer FV_FTB_CROPW_W = FV_CROPW_W;             // source (display) width, pixels
localparam integer FV_FTB_CROPW_LSB = FV_FTB_CROPY_LSB + FV_FTB_CROPY_W;
localparam integer FV_FTB_CROPH_W = FV_CROPH_W;             // source (display) height, pixels
localparam integer FV_FTB_CROPH_LSB = FV_FTB_CROPW_LSB + FV_FTB_CROPW_W;
localparam integer FV_FTB_SFMT_W = FV_SFMT_W;               // source format FV_SFMT_*
localparam integer FV_FTB_SFMT_LSB = FV_FTB_CROPH_LSB + FV_FTB_CROPH_W;
localparam integer FV_FTB_SRCY_W = FV_MEM_ADDR_W;           // source luma base
localparam integer FV_FTB_SRCY_LSB = FV_FTB_SFMT_LSB + FV_FTB_SFMT_W;
localparam integer FV_FTB_SRCU_W = FV_MEM_ADDR_W;           // source CbCr (NV12) or Cb (I420) base
localparam integer FV_FTB_SRCU_LSB = FV_FTB_SRCY_LSB + FV_FTB_SRCY_W;
localparam integer FV_FTB_SRCV_W = FV_MEM_ADDR_W;           // source Cr base (I420)
localparam integer FV_FTB_SRCV_LSB = FV_FTB_SRCU_LSB + FV_FTB_SRCU_W;
localparam integer FV_FTB_SSTRY_W = FV_STRIDE_W;            // source luma stride, bytes
localparam integer FV_FTB_SSTRY_LSB = FV_FTB_SRCV_LSB + FV_FTB_SRCV_W;
localparam integer FV_FTB_SSTRC_W = FV_STRIDE_W;            // source chroma stride, bytes
localparam integer FV_FTB_SSTRC_LSB = FV_FTB_SSTRY_LSB + FV_FTB_SSTRY_W;
localparam integer FV_FTB_RECY_W = FV_MEM_ADDR_W;           // reconstruction luma tile base
localparam integer FV_FTB_RECY_LSB = FV_FTB_SSTRC_LSB + FV_FTB_SSTRC_W;
localparam integer FV_FTB_RECC_W = FV_MEM_ADDR_W;           // reconstruction chroma tile base
localparam integer FV_FTB_RECC_LSB = FV_FTB_RECY_LSB + FV_FTB_RECY_W;
localparam integer FV_FTB_REFY_W = FV_MEM_ADDR_W; // reference luma tile base, [0] L0, [1] L1
localparam integer FV_FTB_REFY_N = FV_NREF;
localparam integer FV_FTB_REFY_LSB = FV_FTB_RECC_LSB + FV_FTB_RECC_W;
localparam integer FV_FTB_REFC_W = FV_MEM_ADDR_W;           // reference chroma tile base
localparam integer FV_FTB_REFC_N = FV_NREF;
localparam integer FV_FTB_REFC_LSB = FV_FTB_REFY_LSB + FV_FTB_REFY_N * FV_FTB_REFY_W;
localparam integer FV_FTB_COLW_W = FV_MEM_ADDR_W;           // colocated write base (I, P frames)
localparam integer FV_FTB_COLW_LSB = FV_FTB_REFC_LSB + FV_FTB_REFC_N * FV_FTB_REFC_W;
localparam integer FV_FTB_COLR_W = FV_MEM_ADDR_W; // colocated read base (B frames: L1's data)
localparam integer FV_FTB_COLR_LSB = FV_FTB_COLW_LSB + FV_FTB_COLW_W;
localparam integer FV_FTB_QP_W = FV_QP_W;                   // descriptor QP
localparam integer FV_FTB_QP_LSB = FV_FTB_COLR_LSB + FV_FTB_COLR_W;
localparam integer FV_FTB_QPOVR_W = 1; // code the frame at QP (descriptor QP_OVR)
localparam integer FV_FTB_QPOVR_LSB = FV_FTB_QP_LSB + FV_FTB_QP_W;
localparam integer FV_FTB_RCM_W = FV_RCM_W;                 // rate-control mode
localparam integer FV_FTB_RCM_LSB = FV_FTB_QPOVR_LSB + FV_FTB_QPOVR_W;
localparam integer FV_FTB_SLH_W = FV_SLH_W;                 // slice height code
localparam integer FV_FTB_SLH_LSB = FV_FTB_RCM_LSB + FV_FTB_RCM_W;
localparam integer FV_FTB_DIDC_W = 2;                       // disable_deblocking_filter_idc
localparam integer FV_FTB_DIDC_LSB = FV_FTB_SLH_LSB + FV_FTB_SLH_W;
localparam integer FV_FTB_DALPHA_W = 4;                     // slice_alpha_c0_offset_div2, signed
localparam integer FV_FTB_DALPHA_LSB = FV_FTB_DIDC_LSB + FV_FTB_DIDC_W;
localparam integer FV_FTB_DBETA_W = 4;                      // slice_beta_offset_div2, signed
localparam integer FV_FTB_DBETA_LSB = FV_FTB_DALPHA_LSB + FV_FTB_DALPHA_W;
localparam integer FV_FTB_CQPO_W = 5;                       // chroma_qp_index_offset, signed
localparam integer FV_FTB_CQPO_LSB = FV_FTB_DBETA_LSB + FV_FTB_DBETA_W;
localparam integer FV_FTB_FNUM_W = 8;                       // frame_num
localparam integer FV_FTB_FNUM_LSB = FV_FTB_CQPO_LSB + FV_FTB_CQPO_W;
localparam integer FV_FTB_POC_W = 8;                        // pic_order_cnt_lsb
localparam integer FV_FTB_POC_LSB = FV_FTB_FNUM_LSB + FV_FTB_FNUM_W;
localparam integer FV_FTB_IDRID_W = 16;                     // idr_pic_id
localparam integer FV_FTB_IDRID_LSB = FV_FTB_POC_LSB + FV_FTB_POC_W;
localparam integer FV_FTB_LEVEL_W = 8;                      // level_idc
localparam integer FV_FTB_LEVEL_LSB = FV_FTB_IDRID_LSB + FV_FTB_IDRID_W;
localparam integer FV_FTB_STGB_W = FV_MEM_ADDR_W;           // row staging area base
localparam integer FV_FTB_STGB_LSB = FV_FTB_LEVEL_LSB + FV_FTB_LEVEL_W;
localparam integer FV_FTB_STGSZ_W = FV_STG_SZ_W;            // row staging slot size, bytes
localparam integer FV_FTB_STGSZ_LSB = FV_FTB_STGB_LSB + FV_FTB_STGB_W;
localparam integer FV_FTB_DBSV_W = FV_MEM_ADDR_W;           // deblocking save area base
localparam integer FV_FTB_DBSV_LSB = FV_FTB_STGSZ_LSB + FV_FTB_STGSZ_W;
localparam integer FV_FTB_RUNR_W = 1;                       // run resumes a preempted frame
localparam integer FV_FTB_RUNR_LSB = FV_FTB_DBSV_LSB + FV_FTB_DBSV_W;
localparam integer FV_FTB_RUNY0_W = FV_MBY_W;               // first MB row of the run
localparam integer FV_FTB_RUNY0_LSB = FV_FTB_RUNR_LSB + FV_FTB_RUNR_W;
localparam integer FV_FTB_FME_W = 1; // FME_ON: fractional search enabled for the frame
localparam integer FV_FTB_FME_LSB = FV_FTB_RUNY0_LSB + FV_FTB_RUNY0_W;
localparam integer FV_FTB_STAB_W = FV_MEM_ADDR_W;           // slice table base, byte address
localparam integer FV_FTB_STAB_LSB = FV_FTB_FME_LSB + FV_FTB_FME_W;
localparam integer FV_FTB_STABN_W = 16;                     // slice table entries (0: none)
localparam integer FV_FTB_STABN_LSB = FV_FTB_STAB_LSB + FV_FTB_STAB_W;
localparam integer FV_FTB_DIDX_W = 16;                      // ring index of the descriptor
localparam integer FV_FTB_DIDX_LSB = FV_FTB_STABN_LSB + FV_FTB_STABN_W;
localparam integer FV_FTB_SAMEREF_W = 1;  // B frame whose L0 and L1 are one picture (L0_Y = L1_Y)
localparam integer FV_FTB_SAMEREF_LSB = FV_FTB_DIDX_LSB + FV_FTB_DIDX_W;
localparam integer FV_FTB_W = FV_FTB_SAMEREF_LSB + FV_FTB_SAMEREF_W;

// memory-port read or write request (FV_MRQ)
localparam integer FV_MRQ_ADDR_W = FV_MEM_ADDR_W;           // byte address, beat aligned
localparam integer FV_MRQ_ADDR_LSB = 0;
localparam integer FV_MRQ_LEN_W = FV_MEM_LEN_W;             // burst length in beats minus 1
localparam integer FV_MRQ_LEN_LSB = FV_MRQ_ADDR_LSB + FV_MRQ_ADDR_W;
localparam integer FV_MRQ_CH_W = FV_CH_W;                   // channel (regulator, QoS)
localparam integer FV_MRQ_CH_LSB = FV_MRQ_LEN_LSB + FV_MRQ_LEN_W;
localparam integer FV_MRQ_TAG_W = FV_TAG_W;                 // frame tag
localparam integer FV_MRQ_TAG_LSB = FV_MRQ_CH_LSB + FV_MRQ_CH_W;
localparam integer FV_MRQ_TAGV_W = 1;                       // 1: request belongs to the frame TAG
localparam integer FV_MRQ_TAGV_LSB = FV_MRQ_TAG_LSB + FV_MRQ_TAG_W;
localparam integer FV_MRQ_CLI_W = FV_CLI_W;                 // client FV_CLI_* (constant per port)
localparam integer FV_MRQ_CLI_LSB = FV_MRQ_TAGV_LSB + FV_MRQ_TAGV_W;
localparam integer FV_MRQ_W = FV_MRQ_CLI_LSB + FV_MRQ_CLI_W;

// memory-port error report (mem to sch) (FV_MERR)
localparam integer FV_MERR_CLI_W = FV_CLI_W;                // client
localparam integer FV_MERR_CLI_LSB = 0;
localparam integer FV_MERR_CH_W = FV_CH_W;                  // channel
localparam integer FV_MERR_CH_LSB = FV_MERR_CLI_LSB + FV_MERR_CLI_W;
localparam integer FV_MERR_TAG_W = FV_TAG_W;                // frame tag
localparam integer FV_MERR_TAG_LSB = FV_MERR_CH_LSB + FV_MERR_CH_W;
localparam integer FV_MERR_TAGV_W = 1;                      // tag valid
localparam integer FV_MERR_TAGV_LSB = FV_MERR_TAG_LSB + FV_MERR_TAG_W;
localparam integer FV_MERR_WR_W = 1;                        // 1: write response, 0: read data
localparam integer FV_MERR_WR_LSB = FV_MERR_TAGV_LSB + FV_MERR_TAGV_W;
localparam integer FV_MERR_RESP_W = FV_MRSP_W;              // FV_MRSP_SLVERR or FV_MRSP_DECERR
localparam integer FV_MERR_RESP_LSB = FV_MERR_WR_LSB + FV_MERR_WR_W;
localparam integer FV_MERR_ADDR_W = FV_MEM_ADDR_W;          // request address
localparam integer FV_MERR_ADDR_LSB = FV_MERR_RESP_LSB + FV_MERR_RESP_W;
localparam integer FV_MERR_W = FV_MERR_ADDR_LSB + FV_MERR_ADDR_W;

// source to coarse search: subsampled current MB (FV_SUBMB)
localparam integer FV_SUBMB_MBH_W = FV_MBH_W;               // MB header
localparam integer FV_SUBMB_MBH_LSB = 0;
localparam integer FV_SUBMB_SLOT_W = FV_SRC_SLOT_W;         // source queue slot
localparam integer FV_SUBMB_SLOT_LSB = FV_SUBMB_MBH_LSB + FV_SUBMB_MBH_W;
localparam integer FV_SUBMB_SUB_W = FV_SUBPIX_W; // pixel (i,j) of the 4x4 at element 4j+i
localparam integer FV_SUBMB_SUB_N = 16;
localparam integer FV_SUBMB_SUB_LSB = FV_SUBMB_SLOT_LSB + FV_SUBMB_SLOT_W;
localparam integer FV_SUBMB_W = FV_SUBMB_SUB_LSB + FV_SUBMB_SUB_N * FV_SUBMB_SUB_W;

// lease acquire (ime to rfc) (FV_LSQ)
localparam integer FV_LSQ_TAG_W = FV_TAG_W;                 // frame tag
localparam integer FV_LSQ_TAG_LSB = 0;
localparam integer FV_LSQ_POS_W = FV_POS_W;                 // coding-order position
localparam integer FV_LSQ_POS_LSB = FV_LSQ_TAG_LSB + FV_LSQ_TAG_W;
localparam integer FV_LSQ_MBX_W = FV_MBX_W;                 // MB column
localparam integer FV_LSQ_MBX_LSB = FV_LSQ_POS_LSB + FV_LSQ_POS_W;
localparam integer FV_LSQ_MBY_W = FV_MBY_W;                 // MB row
localparam integer FV_LSQ_MBY_LSB = FV_LSQ_MBX_LSB + FV_LSQ_MBX_W;
localparam integer FV_LSQ_W = FV_LSQ_MBY_LSB + FV_LSQ_MBY_W;

// lease release (mc to rfc) (FV_LSR)
localparam integer FV_LSR_TAG_W = FV_TAG_W;                 // frame tag
localparam integer FV_LSR_TAG_LSB = 0;
localparam integer FV_LSR_POS_W = FV_POS_W;                 // coding-order position
localparam integer FV_LSR_POS_LSB = FV_LSR_TAG_LSB + FV_LSR_TAG_W;
localparam integer FV_LSR_W = FV_LSR_POS_LSB + FV_LSR_POS_W;

// belt block read request (rfn, md, mc to rfc) (FV_BRQ)
localparam integer FV_BRQ_LIST_W = 1;                       // belt: 0 L0 (or P), 1 L1
localparam integer FV_BRQ_LIST_LSB = 0;
localparam integer FV_BRQ_PX_W = FV_PPX_W; // left partition column, signed, frame units of 4 px
localparam integer FV_BRQ_PX_LSB = FV_BRQ_LIST_LSB + FV_BRQ_LIST_W;
localparam integer FV_BRQ_PY_W = FV_PPY_W; // top partition row, signed, frame units of 4 px
localparam integer FV_BRQ_PY_LSB = FV_BRQ_PX_LSB + FV_BRQ_PX_W;
localparam integer FV_BRQ_W = FV_BRQ_PY_LSB + FV_BRQ_PY_W;

// subsampled store read request (ime to rfc) (FV_SRQ)
localparam integer FV_SRQ_LIST_W = 1;                       // belt
localparam integer FV_SRQ_LIST_LSB = 0;
localparam integer FV_SRQ_SPX_W = FV_SPX_W; // partition column of element 0, signed, units of 16 px
localparam integer FV_SRQ_SPX_LSB = FV_SRQ_LIST_LSB + FV_SRQ_LIST_W;
localparam integer FV_SRQ_SPY_W = FV_SPY_W; // row of element k, signed, units of 8 px
localparam integer FV_SRQ_SPY_N = FV_SRD_PARTS;
localparam integer FV_SRQ_SPY_LSB = FV_SRQ_SPX_LSB + FV_SRQ_SPX_W;
localparam integer FV_SRQ_W = FV_SRQ_SPY_LSB + FV_SRQ_SPY_N * FV_SRQ_SPY_W;

// 16x16 predictor response (nbr to ime) (FV_NPR)
localparam integer FV_NPR_PMV_W = FV_MV2_W; // 16x16 predictor for ref_idx 0, per list
localparam integer FV_NPR_PMV_N = FV_NLIST;
localparam integer FV_NPR_PMV_LSB = 0;
localparam integer FV_NPR_FIN_W = 1;                        // 1: computed from final neighbors
localparam integer FV_NPR_FIN_LSB = FV_NPR_PMV_LSB + FV_NPR_PMV_N * FV_NPR_PMV_W;
localparam integer FV_NPR_W = FV_NPR_FIN_LSB + FV_NPR_FIN_W;

// context response (nbr to md) (FV_NCR)
localparam integer FV_NCR_FIN_W = 1; // 1: computed from coding-final neighbors
localparam integer FV_NCR_FIN_LSB = 0;
localparam integer FV_NCR_SKMV_W = FV_MV2_W;                // P_Skip MV
localparam integer FV_NCR_SKMV_LSB = FV_NCR_FIN_LSB + FV_NCR_FIN_W;
localparam integer FV_NCR_DREF_W = FV_REFIDX_W; // spatial direct refIdxL0/L1 (-1 unused)
localparam integer FV_NCR_DREF_N = FV_NLIST;
localparam integer FV_NCR_DREF_LSB = FV_NCR_SKMV_LSB + FV_NCR_SKMV_W;
localparam integer FV_NCR_DMV_W = FV_MV2_W; // direct MV, element 2q+l (quadrant q, list l)
localparam integer FV_NCR_DMV_N = 8;
localparam integer FV_NCR_DMV_LSB = FV_NCR_DREF_LSB + FV_NCR_DREF_N * FV_NCR_DREF_W;
localparam integer FV_NCR_I4A_W = FV_I4M_W; // Intra4x4 modes of A's right column, top down
localparam integer FV_NCR_I4A_N = 4;
localparam integer FV_NCR_I4A_LSB = FV_NCR_DMV_LSB + FV_NCR_DMV_N * FV_NCR_DMV_W;
localparam integer FV_NCR_I4B_W = FV_I4M_W; // Intra4x4 modes of B's bottom row, left to right
localparam integer FV_NCR_I4B_N = 4;
localparam integer FV_NCR_I4B_LSB = FV_NCR_I4A_LSB + FV_NCR_I4A_N * FV_NCR_I4A_W;
localparam integer FV_NCR_TOP_W = FV_PIX_W;                 // B bottom row, luma
localparam integer FV_NCR_TOP_N = 16;
localparam integer FV_NCR_TOP_LSB = FV_NCR_I4B_LSB + FV_NCR_I4B_N * FV_NCR_I4B_W;
localparam integer FV_NCR_TRT_W = FV_PIX_W;                 // C bottom row, first 4 luma
localparam integer FV_NCR_TRT_N = 4;
localparam integer FV_NCR_TRT_LSB = FV_NCR_TOP_LSB + FV_NCR_TOP_N * FV_NCR_TOP_W;
localparam integer FV_NCR_TLY_W = FV_PIX_W;                 // D bottom-right luma
localparam integer FV_NCR_TLY_LSB = FV_NCR_TRT_LSB + FV_NCR_TRT_N * FV_NCR_TRT_W;
localparam integer FV_NCR_LFT_W = FV_PIX_W;                 // A right column, luma, top down
localparam integer FV_NCR_LFT_N = 16;
localparam integer FV_NCR_LFT_LSB = FV_NCR_TLY_LSB + FV_NCR_TLY_W;
localparam integer FV_NCR_TCB_W = FV_PIX_W;                 // B bottom row, Cb
localparam integer FV_NCR_TCB_N = 8;
localparam integer FV_NCR_TCB_LSB = FV_NCR_LFT_LSB + FV_NCR_LFT_N * FV_NCR_LFT_W;
localparam integer FV_NCR_TCR_W = FV_PIX_W;                 // B bottom row, Cr
localparam integer FV_NCR_TCR_N = 8;
localparam integer FV_NCR_TCR_LSB = FV_NCR_TCB_LSB + FV_NCR_TCB_N * FV_NCR_TCB_W;
localparam integer FV_NCR_LCB_W = FV_PIX_W;                 // A right column, Cb
localparam integer FV_NCR_LCB_N = 8;
localparam integer FV_NCR_LCB_LSB = FV_NCR_TCR_LSB + FV_NCR_TCR_N * FV_NCR_TCR_W;
localparam integer FV_NCR_LCR_W = FV_PIX_W;                 // A right column, Cr
localparam integer FV_NCR_LCR_N = 8;
localparam integer FV_NCR_LCR_LSB = FV_NCR_LCB_LSB + FV_NCR_LCB_N * FV_NCR_LCB_W;
localparam integer FV_NCR_TLCB_W = FV_PIX_W;                // D bottom-right Cb
localparam integer FV_NCR_TLCB_LSB = FV_NCR_LCR_LSB + FV_NCR_LCR_N * FV_NCR_LCR_W;
localparam integer FV_NCR_TLCR_W = FV_PIX_W;                // D bottom-right Cr
localparam integer FV_NCR_TLCR_LSB = FV_NCR_TLCB_LSB + FV_NCR_TLCB_W;
localparam integer FV_NCR_W = FV_NCR_TLCR_LSB + FV_NCR_TLCR_W;

// MVP query (md to nbr) (FV_NMQ)
localparam integer FV_NMQ_MBH_W = FV_MBH_W;                 // MB header
localparam integer FV_NMQ_MBH_LSB = 0;
localparam integer FV_NMQ_PT_W = FV_PT_W;                   // partition type
localparam integer FV_NMQ_PT_LSB = FV_NMQ_MBH_LSB + FV_NMQ_MBH_W;
localparam integer FV_NMQ_REF_W = FV_REFIDX_W;              // ref_idx, element 2q+l
localparam integer FV_NMQ_REF_N = 8;
localparam integer FV_NMQ_REF_LSB = FV_NMQ_PT_LSB + FV_NMQ_PT_W;
localparam integer FV_NMQ_MV_W = FV_MV2_W;                  // MV, element 2q+l
localparam integer FV_NMQ_MV_N = 8;
localparam integer FV_NMQ_MV_LSB = FV_NMQ_REF_LSB + FV_NMQ_REF_N * FV_NMQ_REF_W;
localparam integer FV_NMQ_W = FV_NMQ_MV_LSB + FV_NMQ_MV_N * FV_NMQ_MV_W;

// MVP response (nbr to md) (FV_NMR)
localparam integer FV_NMR_MVP_W = FV_MV2_W; // MV predictor, element 2k+l (partition k, list l)
localparam integer FV_NMR_MVP_N = 8;
localparam integer FV_NMR_MVP_LSB = 0;
localparam integer FV_NMR_W = FV_NMR_MVP_LSB + FV_NMR_MVP_N * FV_NMR_MVP_W;

// ME-final write-back (md to nbr) (FV_NWM)
localparam integer FV_NWM_MBH_W = FV_MBH_W;                 // MB header
localparam integer FV_NWM_MBH_LSB = 0;
localparam integer FV_NWM_MBK_W = FV_MBK_W;                 // MB kind chosen by mode decision
localparam integer FV_NWM_MBK_LSB = FV_NWM_MBH_LSB + FV_NWM_MBH_W;
localparam integer FV_NWM_REF_W = FV_REFIDX_W;              // ref_idx, element 2q+l
localparam integer FV_NWM_REF_N = 8;
localparam integer FV_NWM_REF_LSB = FV_NWM_MBK_LSB + FV_NWM_MBK_W;
localparam integer FV_NWM_MV_W = FV_MV2_W;                  // MV, element 2q+l
localparam integer FV_NWM_MV_N = 8;
localparam integer FV_NWM_MV_LSB = FV_NWM_REF_LSB + FV_NWM_REF_N * FV_NWM_REF_W;
localparam integer FV_NWM_I4M_W = FV_I4M_W;                 // Intra4x4 modes, luma4x4BlkIdx order
localparam integer FV_NWM_I4M_N = 16;
localparam integer FV_NWM_I4M_LSB = FV_NWM_MV_LSB + FV_NWM_MV_N * FV_NWM_MV_W;
localparam integer FV_NWM_W = FV_NWM_I4M_LSB + FV_NWM_I4M_N * FV_NWM_I4M_W;

// coding-final write-back (tq to nbr) (FV_NWC)
localparam integer FV_NWC_MBH_W = FV_MBH_W;                 // MB header
localparam integer FV_NWC_MBH_LSB = 0;
localparam integer FV_NWC_PCM_W = 1; // 1: coded as I_PCM (fallback or chosen)
localparam integer FV_NWC_PCM_LSB = FV_NWC_MBH_LSB + FV_NWC_MBH_W;
localparam integer FV_NWC_NNZ_W = FV_NNZ_W; // total_coeff: luma 0..15, Cb 16..19, Cr 20..23
localparam integer FV_NWC_NNZ_N = 24;
localparam integer FV_NWC_NNZ_LSB = FV_NWC_PCM_LSB + FV_NWC_PCM_W;
localparam integer FV_NWC_EBY_W = FV_PIX_W;                 // bottom row, luma
localparam integer FV_NWC_EBY_N = 16;
localparam integer FV_NWC_EBY_LSB = FV_NWC_NNZ_LSB + FV_NWC_NNZ_N * FV_NWC_NNZ_W;
localparam integer FV_NWC_ERY_W = FV_PIX_W;                 // right column, luma, top down
localparam integer FV_NWC_ERY_N = 16;
localparam integer FV_NWC_ERY_LSB = FV_NWC_EBY_LSB + FV_NWC_EBY_N * FV_NWC_EBY_W;
localparam integer FV_NWC_EBCB_W = FV_PIX_W;                // bottom row, Cb
localparam integer FV_NWC_EBCB_N = 8;
localparam integer FV_NWC_EBCB_LSB = FV_NWC_ERY_LSB + FV_NWC_ERY_N * FV_NWC_ERY_W;
localparam integer FV_NWC_EBCR_W = FV_PIX_W;                // bottom row, Cr
localparam integer FV_NWC_EBCR_N = 8;
localparam integer FV_NWC_EBCR_LSB = FV_NWC_EBCB_LSB + FV_NWC_EBCB_N * FV_NWC_EBCB_W;
localparam integer FV_NWC_ERCB_W = FV_PIX_W;                // right column, Cb
localparam integer FV_NWC_ERCB_N = 8;
localparam integer FV_NWC_ERCB_LSB = FV_NWC_EBCR_LSB + FV_NWC_EBCR_N * FV_NWC_EBCR_W;
localparam integer FV_NWC_ERCR_W = FV_PIX_W;                // right column, Cr
localparam integer FV_NWC_ERCR_N = 8;
localparam integer FV_NWC_ERCR_LSB = FV_NWC_ERCB_LSB + FV_NWC_ERCB_N * FV_NWC_ERCB_W;
localparam integer FV_NWC_W = FV_NWC_ERCR_LSB + FV_NWC_ERCR_N * FV_NWC_ERCR_W;

// neighbor total_coeff response (nbr to tq) (FV_NNR)
localparam integer FV_NNR_NA_W = FV_NNZ_W; // A: luma rows 0..3, Cb rows 0..1, Cr rows 0..1
localparam integer FV_NNR_NA_N = 8;
localparam integer FV_NNR_NA_LSB = 0;
localparam integer FV_NNR_NB_W = FV_NNZ_W; // B: luma cols 0..3, Cb cols 0..1, Cr cols 0..1
localparam integer FV_NNR_NB_N = 8;
localparam integer FV_NNR_NB_LSB = FV_NNR_NA_LSB + FV_NNR_NA_N * FV_NNR_NA_W;
localparam integer FV_NNR_W = FV_NNR_NB_LSB + FV_NNR_NB_N * FV_NNR_NB_W;

// MB motion report (nbr to sch) (FV_MOT)
localparam integer FV_MOT_TAG_W = FV_TAG_W;                 // frame tag
localparam integer FV_MOT_TAG_LSB = 0;
localparam integer FV_MOT_POS_W = FV_POS_W;                 // coding-order position
localparam integer FV_MOT_POS_LSB = FV_MOT_TAG_LSB + FV_MOT_TAG_W;
localparam integer FV_MOT_MBY_W = FV_MBY_W;                 // MB row
localparam integer FV_MOT_MBY_LSB = FV_MOT_POS_LSB + FV_MOT_POS_W;
localparam integer FV_MOT_INTER_W = 1;                      // 1: inter MB in its final coded form
localparam integer FV_MOT_INTER_LSB = FV_MOT_MBY_LSB + FV_MOT_MBY_W;
localparam integer FV_MOT_PF_W = FV_NLIST; // predFlagL0/L1 of the top-left 4x4 block
localparam integer FV_MOT_PF_LSB = FV_MOT_INTER_LSB + FV_MOT_INTER_W;
localparam integer FV_MOT_MVY_W = FV_MV_W; // vertical MV of the top-left 4x4 block, per list
localparam integer FV_MOT_MVY_N = FV_NLIST;
localparam integer FV_MOT_MVY_LSB = FV_MOT_PF_LSB + FV_MOT_PF_W;
localparam integer FV_MOT_W = FV_MOT_MVY_LSB + FV_MOT_MVY_N * FV_MOT_MVY_W;

// coarse search to refinement record (FV_IRC)
localparam integer FV_IRC_MBH_W = FV_MBH_W;                 // MB header
localparam integer FV_IRC_MBH_LSB = 0;
localparam integer FV_IRC_SLOT_W = FV_SRC_SLOT_W;           // source queue slot
localparam integer FV_IRC_SLOT_LSB = FV_IRC_MBH_LSB + FV_IRC_MBH_W;
localparam integer FV_IRC_LUSE_W = FV_NLIST;                // lists searched
localparam integer FV_IRC_LUSE_LSB = FV_IRC_SLOT_LSB + FV_IRC_SLOT_W;
localparam integer FV_IRC_PMV_W = FV_MV2_W; // 16x16 predictor (unclamped), quarter-pel
localparam integer FV_IRC_PMV_N = FV_NLIST;
localparam integer FV_IRC_PMV_LSB = FV_IRC_LUSE_LSB + FV_IRC_LUSE_W;
localparam integer FV_IRC_CTR_W = FV_MV2_W; // clamped search center, full-pel, quarter units
localparam integer FV_IRC_CTR_N = FV_NLIST;
localparam integer FV_IRC_CTR_LSB = FV_IRC_PMV_LSB + FV_IRC_PMV_N * FV_IRC_PMV_W;
localparam integer FV_IRC_CVLD_W = 1;                       // candidate valid, element 2l+k
localparam integer FV_IRC_CVLD_N = 4;
localparam integer FV_IRC_CVLD_LSB = FV_IRC_CTR_LSB + FV_IRC_CTR_N * FV_IRC_CTR_W;
localparam integer FV_IRC_CMV_W = FV_MV2_W;                 // candidate MV, full-pel, element 2l+k
localparam integer FV_IRC_CMV_N = 4;
localparam integer FV_IRC_CMV_LSB = FV_IRC_CVLD_LSB + FV_IRC_CVLD_N * FV_IRC_CVLD_W;
localparam integer FV_IRC_CCOST_W = FV_COST_W;              // candidate coarse cost, element 2l+k
localparam integer FV_IRC_CCOST_N = 4;
localparam integer FV_IRC_CCOST_LSB = FV_IRC_CMV_LSB + FV_IRC_CMV_N * FV_IRC_CMV_W;
localparam integer FV_IRC_W = FV_IRC_CCOST_LSB + FV_IRC_CCOST_N * FV_IRC_CCOST_W;

// refinement to fractional header (FV_RFH)
localparam integer FV_RFH_MBH_W = FV_MBH_W;                 // MB header
localparam integer FV_RFH_MBH_LSB = 0;
localparam integer FV_RFH_LUSE_W = FV_NLIST;                // lists searched
localparam integer FV_RFH_LUSE_LSB = FV_RFH_MBH_LSB + FV_RFH_MBH_W;
localparam integer FV_RFH_TYP_W = FV_PT_W; // the two partition types kept by the mode filter
localparam integer FV_RFH_TYP_N = 2;
localparam integer FV_RFH_TYP_LSB = FV_RFH_LUSE_LSB + FV_RFH_LUSE_W;
localparam integer FV_RFH_PMV_W = FV_MV2_W;                 // 16x16 predictor
localparam integer FV_RFH_PMV_N = FV_NLIST;
localparam integer FV_RFH_PMV_LSB = FV_RFH_TYP_LSB + FV_RFH_TYP_N * FV_RFH_TYP_W;
localparam integer FV_RFH_RVLD_W = 1;                       // region loaded
localparam integer FV_RFH_RVLD_N = FV_NREGION;
localparam integer FV_RFH_RVLD_LSB = FV_RFH_PMV_LSB + FV_RFH_PMV_N * FV_RFH_PMV_W;
localparam integer FV_RFH_RLST_W = 1;                       // region belt list
localparam integer FV_RFH_RLST_N = FV_NREGION;
localparam integer FV_RFH_RLST_LSB = FV_RFH_RVLD_LSB + FV_RFH_RVLD_N * FV_RFH_RVLD_W;
localparam integer FV_RFH_RX_W = FV_PIX_X_W; // region origin x, frame pixels, multiple of 4
localparam integer FV_RFH_RX_N = FV_NREGION;
localparam integer FV_RFH_RX_LSB = FV_RFH_RLST_LSB + FV_RFH_RLST_N * FV_RFH_RLST_W;
localparam integer FV_RFH_RY_W = FV_PIX_Y_W; // region origin y, frame pixels, multiple of 4
localparam integer FV_RFH_RY_N = FV_NREGION;
localparam integer FV_RFH_RY_LSB = FV_RFH_RX_LSB + FV_RFH_RX_N * FV_RFH_RX_W;
localparam integer FV_RFH_W = FV_RFH_RY_LSB + FV_RFH_RY_N * FV_RFH_RY_W;

// refinement result word (entry 9l+pidx) (FV_RFR)
localparam integer FV_RFR_VLD_W = 1;                        // entry valid
localparam integer FV_RFR_VLD_LSB = 0;
localparam integer FV_RFR_REG_W = FV_NREGION_W; // region holding the best MV's block and margin
localparam integer FV_RFR_REG_LSB = FV_RFR_VLD_LSB + FV_RFR_VLD_W;
localparam integer FV_RFR_MV_W = FV_MV2_W;                  // best integer MV, quarter units
localparam integer FV_RFR_MV_LSB = FV_RFR_REG_LSB + FV_RFR_REG_W;
localparam integer FV_RFR_COST_W = FV_COST_W;               // cost at MV
localparam integer FV_RFR_COST_LSB = FV_RFR_MV_LSB + FV_RFR_MV_W;
localparam integer FV_RFR_NC_W = FV_COST_W; // costs of the 8 integer neighbors (FV_NC_* order)
localparam integer FV_RFR_NC_N = 8;
localparam integer FV_RFR_NC_LSB = FV_RFR_COST_LSB + FV_RFR_COST_W;
localparam integer FV_RFR_W = FV_RFR_NC_LSB + FV_RFR_NC_N * FV_RFR_NC_W;

// fractional to mode decision header (FV_FMH)
localparam integer FV_FMH_MBH_W = FV_MBH_W;                 // MB header
localparam integer FV_FMH_MBH_LSB = 0;
localparam integer FV_FMH_LUSE_W = FV_NLIST;                // lists searched
localparam integer FV_FMH_LUSE_LSB = FV_FMH_MBH_LSB + FV_FMH_MBH_W;
localparam integer FV_FMH_TYP_W = FV_PT_W;                  // the two delivered partition types
localparam integer FV_FMH_TYP_N = 2;
localparam integer FV_FMH_TYP_LSB = FV_FMH_LUSE_LSB + FV_FMH_LUSE_W;
localparam integer FV_FMH_PMV_W = FV_MV2_W;                 // 16x16 predictor
localparam integer FV_FMH_PMV_N = FV_NLIST;
localparam integer FV_FMH_PMV_LSB = FV_FMH_TYP_LSB + FV_FMH_TYP_N * FV_FMH_TYP_W;
localparam integer FV_FMH_W = FV_FMH_PMV_LSB + FV_FMH_PMV_N * FV_FMH_PMV_W;

// fractional result word (entry pidx) (FV_FMR)
localparam integer FV_FMR_VLD_W = 1; // entry valid (partition of a delivered type)
localparam integer FV_FMR_VLD_LSB = 0;
localparam integer FV_FMR_PD_W = FV_PD_W;                   // prediction direction L0, L1 or BI
localparam integer FV_FMR_PD_LSB = FV_FMR_VLD_LSB + FV_FMR_VLD_W;
localparam integer FV_FMR_MV_W = FV_MV2_W; // quarter-pel MV per list (zero for an unused list)
localparam integer FV_FMR_MV_N = FV_NLIST;
localparam integer FV_FMR_MV_LSB = FV_FMR_PD_LSB + FV_FMR_PD_W;
localparam integer FV_FMR_COST_W = FV_COST_W;               // cost of the chosen direction
localparam integer FV_FMR_COST_LSB = FV_FMR_MV_LSB + FV_FMR_MV_N * FV_FMR_MV_W;
localparam integer FV_FMR_W = FV_FMR_COST_LSB + FV_FMR_COST_W;

// mode decision to reconstruction header (FV_MDR)
localparam integer FV_MDR_MBH_W = FV_MBH_W;                 // MB header
localparam integer FV_MDR_MBH_LSB = 0;
localparam integer FV_MDR_MBK_W = FV_MBK_W;                 // MB kind
localparam integer FV_MDR_MBK_LSB = FV_MDR_MBH_LSB + FV_MDR_MBH_W;
localparam integer FV_MDR_PT_W = FV_PT_W;                   // partition type (inter)
localparam integer FV_MDR_PT_LSB = FV_MDR_MBK_LSB + FV_MDR_MBK_W;
localparam integer FV_MDR_PD_W = FV_PD_W;                   // prediction direction of partition k
localparam integer FV_MDR_PD_N = 4;
localparam integer FV_MDR_PD_LSB = FV_MDR_PT_LSB + FV_MDR_PT_W;
localparam integer FV_MDR_SPT_W = FV_SPT_W;                 // sub-partition of 8x8 k
localparam integer FV_MDR_SPT_N = 4;
localparam integer FV_MDR_SPT_LSB = FV_MDR_PD_LSB + FV_MDR_PD_N * FV_MDR_PD_W;
localparam integer FV_MDR_REF_W = FV_REFIDX_W;              // ref_idx, element 2q+l
localparam integer FV_MDR_REF_N = 8;
localparam integer FV_MDR_REF_LSB = FV_MDR_SPT_LSB + FV_MDR_SPT_N * FV_MDR_SPT_W;
localparam integer FV_MDR_MV_W = FV_MV2_W;                  // MV, element 2q+l
localparam integer FV_MDR_MV_N = 8;
localparam integer FV_MDR_MV_LSB = FV_MDR_REF_LSB + FV_MDR_REF_N * FV_MDR_REF_W;
localparam integer FV_MDR_MVD_W = FV_MVD2_W;                // MV difference, element 2k+l
localparam integer FV_MDR_MVD_N = 8;
localparam integer FV_MDR_MVD_LSB = FV_MDR_MV_LSB + FV_MDR_MV_N * FV_MDR_MV_W;
localparam integer FV_MDR_I16M_W = FV_I16M_W;               // Intra16x16 mode
localparam integer FV_MDR_I16M_LSB = FV_MDR_MVD_LSB + FV_MDR_MVD_N * FV_MDR_MVD_W;
localparam integer FV_MDR_I4C_W = FV_I4C_W; // coded Intra4x4 modes, luma4x4BlkIdx order
localparam integer FV_MDR_I4C_N = 16;
localparam integer FV_MDR_I4C_LSB = FV_MDR_I16M_LSB + FV_MDR_I16M_W;
localparam integer FV_MDR_CIM_W = FV_CIM_W;                 // intra chroma mode
localparam integer FV_MDR_CIM_LSB = FV_MDR_I4C_LSB + FV_MDR_I4C_N * FV_MDR_I4C_W;
localparam integer FV_MDR_W = FV_MDR_CIM_LSB + FV_MDR_CIM_W;

// reconstruction to CAVLC header (FV_TVH)
localparam integer FV_TVH_MBH_W = FV_MBH_W;                 // MB header
localparam integer FV_TVH_MBH_LSB = 0;
localparam integer FV_TVH_MBK_W = FV_MBK_W;                 // final MB kind
localparam integer FV_TVH_MBK_LSB = FV_TVH_MBH_LSB + FV_TVH_MBH_W;
localparam integer FV_TVH_PT_W = FV_PT_W;                   // partition type
localparam integer FV_TVH_PT_LSB = FV_TVH_MBK_LSB + FV_TVH_MBK_W;
localparam integer FV_TVH_PD_W = FV_PD_W;                   // prediction direction of partition k
localparam integer FV_TVH_PD_N = 4;
localparam integer FV_TVH_PD_LSB = FV_TVH_PT_LSB + FV_TVH_PT_W;
localparam integer FV_TVH_SPT_W = FV_SPT_W;                 // sub-partition of 8x8 k
localparam integer FV_TVH_SPT_N = 4;
localparam integer FV_TVH_SPT_LSB = FV_TVH_PD_LSB + FV_TVH_PD_N * FV_TVH_PD_W;
localparam integer FV_TVH_REF_W = FV_REFIDX_W;              // ref_idx, element 2q+l
localparam integer FV_TVH_REF_N = 8;
localparam integer FV_TVH_REF_LSB = FV_TVH_SPT_LSB + FV_TVH_SPT_N * FV_TVH_SPT_W;
localparam integer FV_TVH_MVD_W = FV_MVD2_W;                // MV difference, element 2k+l
localparam integer FV_TVH_MVD_N = 8;
localparam integer FV_TVH_MVD_LSB = FV_TVH_REF_LSB + FV_TVH_REF_N * FV_TVH_REF_W;
localparam integer FV_TVH_I16M_W = FV_I16M_W;               // Intra16x16 mode
localparam integer FV_TVH_I16M_LSB = FV_TVH_MVD_LSB + FV_TVH_MVD_N * FV_TVH_MVD_W;
localparam integer FV_TVH_I4C_W = FV_I4C_W;                 // coded Intra4x4 modes
localparam integer FV_TVH_I4C_N = 16;
localparam integer FV_TVH_I4C_LSB = FV_TVH_I16M_LSB + FV_TVH_I16M_W;
localparam integer FV_TVH_CIM_W = FV_CIM_W;                 // intra chroma mode
localparam integer FV_TVH_CIM_LSB = FV_TVH_I4C_LSB + FV_TVH_I4C_N * FV_TVH_I4C_W;
localparam integer FV_TVH_CBP_W = FV_CBP_W;                 // coded_block_pattern
localparam integer FV_TVH_CBP_LSB = FV_TVH_CIM_LSB + FV_TVH_CIM_W;
localparam integer FV_TVH_NNZ_W = FV_NNZ_W; // total_coeff per coefficient block FV_CBLK_*
localparam integer FV_TVH_NNZ_N = FV_NCBLK;
localparam integer FV_TVH_NNZ_LSB = FV_TVH_CBP_LSB + FV_TVH_CBP_W;
localparam integer FV_TVH_NA_W = FV_NNZ_W;                  // left total_coeff, FV_NNR_NA order
localparam integer FV_TVH_NA_N = 8;
localparam integer FV_TVH_NA_LSB = FV_TVH_NNZ_LSB + FV_TVH_NNZ_N * FV_TVH_NNZ_W;
localparam integer FV_TVH_NB_W = FV_NNZ_W;                  // top total_coeff, FV_NNR_NB order
localparam integer FV_TVH_NB_N = 8;
localparam integer FV_TVH_NB_LSB = FV_TVH_NA_LSB + FV_TVH_NA_N * FV_TVH_NA_W;
localparam integer FV_TVH_W = FV_TVH_NB_LSB + FV_TVH_NB_N * FV_TVH_NB_W;

// reconstruction to deblocking header (FV_TDH)
localparam integer FV_TDH_MBH_W = FV_MBH_W;                 // MB header
localparam integer FV_TDH_MBH_LSB = 0;
localparam integer FV_TDH_MBK_W = FV_MBK_W;                 // final MB kind
localparam integer FV_TDH_MBK_LSB = FV_TDH_MBH_LSB + FV_TDH_MBH_W;
localparam integer FV_TDH_REF_W = FV_REFIDX_W;              // ref_idx, element 2q+l
localparam integer FV_TDH_REF_N = 8;
localparam integer FV_TDH_REF_LSB = FV_TDH_MBK_LSB + FV_TDH_MBK_W;
localparam integer FV_TDH_MV_W = FV_MV2_W;                  // MV, element 2q+l
localparam integer FV_TDH_MV_N = 8;
localparam integer FV_TDH_MV_LSB = FV_TDH_REF_LSB + FV_TDH_REF_N * FV_TDH_REF_W;
localparam integer FV_TDH_NZ_W = 1; // luma 4x4 block has non-zero coefficients, BlkIdx order
localparam integer FV_TDH_NZ_N = 16;
localparam integer FV_TDH_NZ_LSB = FV_TDH_MV_LSB + FV_TDH_MV_N * FV_TDH_MV_W;
localparam integer FV_TDH_W = FV_TDH_NZ_LSB + FV_TDH_NZ_N * FV_TDH_NZ_W;

// row done (vlc to nal) (FV_ROWR)
localparam integer FV_ROWR_TAG_W = FV_TAG_W;                // frame tag
localparam integer FV_ROWR_TAG_LSB = 0;
localparam integer FV_ROWR_CH_W = FV_CH_W;                  // channel
localparam integer FV_ROWR_CH_LSB = FV_ROWR_TAG_LSB + FV_ROWR_TAG_W;
localparam integer FV_ROWR_MBY_W = FV_MBY_W;                // MB row
localparam integer FV_ROWR_MBY_LSB = FV_ROWR_CH_LSB + FV_ROWR_CH_W;
localparam integer FV_ROWR_STG_W = FV_STG_SLOT_W;           // staging slot
localparam integer FV_ROWR_STG_LSB = FV_ROWR_MBY_LSB + FV_ROWR_MBY_W;
localparam integer FV_ROWR_NBITS_W = FV_ROW_BITS_W;         // bits written in the slot
localparam integer FV_ROWR_NBITS_LSB = FV_ROWR_STG_LSB + FV_ROWR_STG_W;
localparam integer FV_ROWR_LEAD_W = FV_MBCNT_W;             // skipped MBs before the first coded MB
localparam integer FV_ROWR_LEAD_LSB = FV_ROWR_NBITS_LSB + FV_ROWR_NBITS_W;
localparam integer FV_ROWR_TRAIL_W = FV_MBCNT_W;            // skipped MBs after the last coded MB
localparam integer FV_ROWR_TRAIL_LSB = FV_ROWR_LEAD_LSB + FV_ROWR_LEAD_W;
localparam integer FV_ROWR_CARR_W = 1; // 1: the row has a carrier (packer inserts mb_qp_delta)
localparam integer FV_ROWR_CARR_LSB = FV_ROWR_TRAIL_LSB + FV_ROWR_TRAIL_W;
localparam integer FV_ROWR_QPDP_W = FV_ROW_BITS_W; // body bit offset of the insertion point
localparam integer FV_ROWR_QPDP_LSB = FV_ROWR_CARR_LSB + FV_ROWR_CARR_W;
localparam integer FV_ROWR_PCMN_W = FV_MBCNT_W; // entries of the slot's I_PCM point table
localparam integer FV_ROWR_PCMN_LSB = FV_ROWR_QPDP_LSB + FV_ROWR_QPDP_W;
localparam integer FV_ROWR_QP_W = FV_QP_W;                  // row QP
localparam integer FV_ROWR_QP_LSB = FV_ROWR_PCMN_LSB + FV_ROWR_PCMN_W;
localparam integer FV_ROWR_ENDQP_W = FV_QP_W;               // equal to QP (slot END_QP)
localparam integer FV_ROWR_ENDQP_LSB = FV_ROWR_QP_LSB + FV_ROWR_QP_W;
localparam integer FV_ROWR_FLG_W = FV_RWF_N;                // flags, FV_RWF_* bits
localparam integer FV_ROWR_FLG_LSB = FV_ROWR_ENDQP_LSB + FV_ROWR_ENDQP_W;
localparam integer FV_ROWR_W = FV_ROWR_FLG_LSB + FV_ROWR_FLG_W;

// row QP request (sch to rc) (FV_RCQ)
localparam integer FV_RCQ_TAG_W = FV_TAG_W;                 // frame tag
localparam integer FV_RCQ_TAG_LSB = 0;
localparam integer FV_RCQ_CH_W = FV_CH_W;                   // channel
localparam integer FV_RCQ_CH_LSB = FV_RCQ_TAG_LSB + FV_RCQ_TAG_W;
localparam integer FV_RCQ_FT_W = FV_FTYPE_W;                // frame type
localparam integer FV_RCQ_FT_LSB = FV_RCQ_CH_LSB + FV_RCQ_CH_W;
localparam integer FV_RCQ_POS_W = FV_POS_W;                 // position of the row's first MB
localparam integer FV_RCQ_POS_LSB = FV_RCQ_FT_LSB + FV_RCQ_FT_W;
localparam integer FV_RCQ_MBY_W = FV_MBY_W;                 // MB row
localparam integer FV_RCQ_MBY_LSB = FV_RCQ_POS_LSB + FV_RCQ_POS_W;
localparam integer FV_RCQ_FRM0_W = 1;                       // first row of the frame
localparam integer FV_RCQ_FRM0_LSB = FV_RCQ_MBY_LSB + FV_RCQ_MBY_W;
localparam integer FV_RCQ_SLC0_W = 1;                       // first row of a slice
localparam integer FV_RCQ_SLC0_LSB = FV_RCQ_FRM0_LSB + FV_RCQ_FRM0_W;
localparam integer FV_RCQ_W = FV_RCQ_SLC0_LSB + FV_RCQ_SLC0_W;

// coded-size report (vlc to rc) (FV_RCS)
localparam integer FV_RCS_TAG_W = FV_TAG_W;                 // frame tag
localparam integer FV_RCS_TAG_LSB = 0;
localparam integer FV_RCS_CH_W = FV_CH_W;                   // channel
localparam integer FV_RCS_CH_LSB = FV_RCS_TAG_LSB + FV_RCS_TAG_W;
localparam integer FV_RCS_POS_W = FV_POS_W;                 // coding-order position
localparam integer FV_RCS_POS_LSB = FV_RCS_CH_LSB + FV_RCS_CH_W;
localparam integer FV_RCS_BITS_W = FV_MB_BITS_W;            // macroblock_layer bits (0: skipped)
localparam integer FV_RCS_BITS_LSB = FV_RCS_POS_LSB + FV_RCS_POS_W;
localparam integer FV_RCS_W = FV_RCS_BITS_LSB + FV_RCS_BITS_W;

// slice done (nal to sch) (FV_SDN)
localparam integer FV_SDN_CH_W = FV_CH_W;                   // channel
localparam integer FV_SDN_CH_LSB = 0;
localparam integer FV_SDN_TAG_W = FV_TAG_W;                 // frame tag
localparam integer FV_SDN_TAG_LSB = FV_SDN_CH_LSB + FV_SDN_CH_W;
localparam integer FV_SDN_WPTR_W = FV_RING_W; // ring write offset after the slice, bytes
localparam integer FV_SDN_WPTR_LSB = FV_SDN_TAG_LSB + FV_SDN_TAG_W;
localparam integer FV_SDN_RLAST_W = 1;                      // last slice of the run
localparam integer FV_SDN_RLAST_LSB = FV_SDN_WPTR_LSB + FV_SDN_WPTR_W;
localparam integer FV_SDN_ABT_W = 1;                        // frame aborted: nothing written
localparam integer FV_SDN_ABT_LSB = FV_SDN_RLAST_LSB + FV_SDN_RLAST_W;
localparam integer FV_SDN_W = FV_SDN_ABT_LSB + FV_SDN_ABT_W;

/* verilator lint_on UNUSEDPARAM */
