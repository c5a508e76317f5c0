// fv_dbf_mbp: MB parameters of the deblocking filter: header fields, qP, intra flag, NZ bits
//   in raster order, motion records, the right and bottom data words (doc/formats.rst,
//   deblocking save area), the frame-parameter entry of the MB's tag, the edge flags FL, FT,
//   FI, HOLD, the save and restore decisions and the six tile addresses (doc/dbf.rst, inputs
//   of an MB; transactions of one MB).
// Function: dbf_hdr_ld registers the FV_TDH header; in the first prepare cycle (dbf_prep0)
//   the entry of the header's tag is registered; in each prepare cycle (dbf_prep) the address
//   chain advances: cycle 1 y W + x, cycle 2 the left and top MB addresses, cycle 3 the tile
//   addresses. Fields are held until the next header.
// Latency: header fields one cycle after dbf_hdr_ld; entry fields and flags one cycle after
//   dbf_prep0; tile addresses after four prepare cycles.
// Handshakes: none (the caller loads a header only while no MB is in progress).
// Reset: none (datapath registers with enables).
module fv_dbf_mbp #(
  parameter integer NUM_CH           = 8,
  parameter integer MAX_WIDTH        = 4096,
  parameter integer MAX_HEIGHT       = 2304,
  parameter integer P_SR_X           = 128,
  parameter integer P_SR_Y           = 64,
  parameter integer B_SR_X           = 64,
  parameter integer B_SR_Y           = 32,
  parameter integer IME_CAND         = 16,
  parameter integer RFC_BANKS        = 16,
  parameter integer BELT_BYTES       = 131072,
  parameter integer P_BELT_ROWS      = 256,
  parameter integer P_BELT_COLS      = 512,
  parameter integer B_BELT_ROWS      = 160,
  parameter integer B_BELT_COLS      = 400,
  parameter integer GROUP_ROWS       = 4,
  parameter integer GROUP_SKEW       = 2,
  parameter integer ROWS_IN_TURN     = 0,
  parameter integer AXI_DATA_W       = 128,
  parameter integer AXI_ADDR_W       = 40,
  parameter integer AXI_ID_W         = 4,
  parameter integer MAX_RD_OUT       = 32,
  parameter integer MAX_WR_OUT       = 16,
  parameter integer FRAMES_IN_FLIGHT = 4,
  parameter integer FME_EN           = 1
) (
  // Clock
  clk,
  // Header and frame-parameter table
  dbf_hdr_ld,
  dbf_hdr_data,
  sch_ftab,
  dbf_prep,
  dbf_prep0,
  // MB fields
  dbf_tag,
  dbf_x,
  dbf_grow,
  dbf_qp,
  dbf_intra,
  dbf_nz,
  dbf_mot,
  dbf_bot_info,
  dbf_rgt_info,
  // Frame fields
  dbf_w,
  dbf_dbsv,
  dbf_aoff,
  dbf_boff,
  dbf_cqpo,
  dbf_ch,
  dbf_sameref,
  // Edge flags and decisions
  dbf_xz,
  dbf_rowl,
  dbf_fl,
  dbf_ft,
  dbf_fi,
  dbf_hold,
  dbf_run_last,
  dbf_save,
  dbf_rest,
  // Tile addresses
  dbf_ay_q,
  dbf_ac_q,
  dbf_ayl_q,
  dbf_acl_q,
  dbf_ayt_q,
  dbf_act_q
);

  localparam integer CFG_NUM_CH = NUM_CH;
  localparam integer CFG_MAX_WIDTH = MAX_WIDTH;
  localparam integer CFG_MAX_HEIGHT = MAX_HEIGHT;
  localparam integer CFG_IME_CAND = IME_CAND;
  localparam integer CFG_RFC_BANKS = RFC_BANKS;
  localparam integer CFG_BELT_BYTES = BELT_BYTES;
  localparam integer CFG_P_BELT_ROWS = P_BELT_ROWS;
  localparam integer CFG_P_BELT_COLS = P_BELT_COLS;
  localparam integer CFG_B_BELT_ROWS = B_BELT_ROWS;
  localparam integer CFG_B_BELT_COLS = B_BELT_COLS;
  localparam integer CFG_GROUP_ROWS = GROUP_ROWS;
  localparam integer CFG_GROUP_SKEW = GROUP_SKEW;
  localparam integer CFG_ROWS_IN_TURN = ROWS_IN_TURN;
  localparam integer CFG_AXI_DATA_W = AXI_DATA_W;
  localparam integer CFG_AXI_ADDR_W = AXI_ADDR_W;
  localparam integer CFG_AXI_ID_W = AXI_ID_W;
  localparam integer CFG_MAX_RD_OUT = MAX_RD_OUT;
  localparam integer CFG_MAX_WR_OUT = MAX_WR_OUT;
  localparam integer CFG_FRAMES_IN_FLIGHT = FRAMES_IN_FLIGHT;
  localparam integer CFG_FME_EN = FME_EN;

  `include "fv_cfg_derived.vh"
  `include "fv_defs.vh"
  `include "fv_if.vh"

  localparam integer MOT_W = 58;  // motion record (doc/formats.rst, save area)
  localparam integer XW = FV_MBX_W;
  localparam integer YW = FV_MBY_W;
  localparam integer AW = FV_MEM_ADDR_W;
  localparam integer MA_W = FV_POS_W + 1;  // MB address y W + x

  // Clock
  input wire clk;  // clock
  // Header and frame-parameter table
  input wire dbf_hdr_ld;  // register the header (its transfer)
  input wire [FV_TDH_W-1:0] dbf_hdr_data;  // FV_TDH record
  input wire [FV_TAG_N*FV_FTB_W-1:0] sch_ftab;  // entries by tag
  input wire dbf_prep;  // prepare cycle (four per MB)
  input wire dbf_prep0;  // first prepare cycle: register the entry
  // MB fields
  output wire [FV_TAG_W-1:0] dbf_tag;  // frame tag
  output wire [XW-1:0] dbf_x;  // MB column
  output wire [1:0] dbf_grow;  // row in the group
  output wire [5:0] dbf_qp;  // qP for the filter (0 for I_PCM)
  output wire dbf_intra;  // intra MB (I_PCM included)
  output reg [15:0] dbf_nz;  // bit 4 y4 + x4: block has non-zero coefficients
  output reg [4*MOT_W-1:0] dbf_mot;  // motion record of quadrant q at [58 q +: 58]
  output wire [127:0] dbf_bot_info;  // bottom data word (save-area layout)
  output wire [127:0] dbf_rgt_info;  // right data word (same layout, right column)
  // Frame fields
  output wire [XW:0] dbf_w;  // width in MBs
  output wire [AW-1:0] dbf_dbsv;  // save-area base
  output wire [3:0] dbf_aoff;  // slice_alpha_c0_offset_div2
  output wire [3:0] dbf_boff;  // slice_beta_offset_div2
  output wire [4:0] dbf_cqpo;  // chroma_qp_index_offset
  output wire [FV_CH_W-1:0] dbf_ch;  // channel
  output wire dbf_sameref;  // L0 and L1 are one picture (B frames)
  // Edge flags and decisions
  output wire dbf_xz;  // MB column 0
  output wire dbf_rowl;  // last MB column
  output wire dbf_fl;  // filterLeftMbEdgeFlag
  output wire dbf_ft;  // filterTopMbEdgeFlag
  output wire dbf_fi;  // filterInternalEdgesFlag
  output wire dbf_hold;  // bottom rows wait for the MB below
  output wire dbf_run_last;  // last MB of the run
  output wire dbf_save;  // save the line buffer after this MB
  output wire dbf_rest;  // restore the line buffer before this MB
  // Tile addresses
  output reg [AW-1:0] dbf_ay_q;  // luma tile of the MB
  output reg [AW-1:0] dbf_ac_q;  // CbCr tile of the MB
  output reg [AW-1:0] dbf_ayl_q;  // luma tile of the left MB
  output reg [AW-1:0] dbf_acl_q;  // CbCr tile of the left MB
  output reg [AW-1:0] dbf_ayt_q;  // luma rows 12..15 of the top MB
  output reg [AW-1:0] dbf_act_q;  // CbCr rows 6, 7 of the top MB

  // ---------------------------------------------------------------- MB header
  reg [FV_TDH_W-1:0] dbf_hdr_q;

  always @(posedge clk) begin
    if (dbf_hdr_ld) dbf_hdr_q <= dbf_hdr_data;
  end

  assign dbf_tag = dbf_hdr_q[FV_TDH_MBH_LSB+FV_MBH_TAG_LSB+:FV_TAG_W];
  assign dbf_x   = dbf_hdr_q[FV_TDH_MBH_LSB+FV_MBH_MBX_LSB+:XW];
  wire [YW-1:0] dbf_y = dbf_hdr_q[FV_TDH_MBH_LSB+FV_MBH_MBY_LSB+:YW];
  assign dbf_grow = dbf_hdr_q[FV_TDH_MBH_LSB+FV_MBH_GROW_LSB+:2];
  wire [FV_MBF_N-1:0] dbf_flg = dbf_hdr_q[FV_TDH_MBH_LSB+FV_MBH_FLG_LSB+:FV_MBF_N];
  wire [         5:0] dbf_qpy = dbf_hdr_q[FV_TDH_MBH_LSB+FV_MBH_QP_LSB+:6];
  wire [FV_MBK_W-1:0] dbf_mbk = dbf_hdr_q[FV_TDH_MBK_LSB+:FV_MBK_W];
  assign dbf_intra = (dbf_mbk < FV_MBK_P_SKIP);
  assign dbf_qp    = (dbf_mbk == FV_MBK_IPCM) ? 6'd0 : dbf_qpy;

  // non-zero flags in raster order (bit 4 y4 + x4) from luma4x4BlkIdx order
  integer b;
  always @(*) begin
    for (b = 0; b < 16; b = b + 1) begin
      dbf_nz[4*(2*(b/8)+(b/2)%2)+2*((b/4)%2)+b%2] = dbf_hdr_q[FV_TDH_NZ_LSB+b];
    end
  end

  // motion records of the four quadrants
  integer q;
  always @(*) begin
    for (q = 0; q < 4; q = q + 1) begin
      dbf_mot[MOT_W*q+:MOT_W] = {MOT_W{1'b0}};
      if (!dbf_intra) begin
        if (dbf_hdr_q[FV_TDH_REF_LSB+(2*q)*FV_REFIDX_W+1] == 1'b0) begin
          dbf_mot[MOT_W*q+0]     = 1'b1;
          dbf_mot[MOT_W*q+2+:28] = dbf_hdr_q[FV_TDH_MV_LSB+(2*q)*FV_MV2_W+:FV_MV2_W];
        end
        if (dbf_hdr_q[FV_TDH_REF_LSB+(2*q+1)*FV_REFIDX_W+1] == 1'b0) begin
          dbf_mot[MOT_W*q+1]      = 1'b1;
          dbf_mot[MOT_W*q+30+:28] = dbf_hdr_q[FV_TDH_MV_LSB+(2*q+1)*FV_MV2_W+:FV_MV2_W];
        end
      end
    end
  end

  // data words: bottom (save-area layout: quadrants 2, 3, blocks (4k, 12)) and right
  // (same layout: quadrants 1, 3, blocks (12, 4k))
  assign dbf_bot_info = {
    1'b0, dbf_mot[3*MOT_W+:MOT_W], dbf_mot[2*MOT_W+:MOT_W], dbf_nz[15:12], dbf_intra, dbf_qp
  };
  assign dbf_rgt_info = {
    1'b0,
    dbf_mot[3*MOT_W+:MOT_W],
    dbf_mot[1*MOT_W+:MOT_W],
    dbf_nz[15],
    dbf_nz[11],
    dbf_nz[7],
    dbf_nz[3],
    dbf_intra,
    dbf_qp
  };

  // ---------------------------------------------------------------- frame parameters
  reg     [FV_FTB_W-1:0] dbf_ftb_q;
  reg     [FV_FTB_W-1:0] dbf_ftb;
  integer                t;
  always @(*) begin
    dbf_ftb = {FV_FTB_W{1'b0}};
    for (t = 0; t < FV_TAG_N; t = t + 1) begin
      if (dbf_tag == t[FV_TAG_W-1:0]) dbf_ftb = sch_ftab[t*FV_FTB_W+:FV_FTB_W];
    end
  end
  always @(posedge clk) begin
    if (dbf_prep0) dbf_ftb_q <= dbf_ftb;
  end
  wire [XW-1:0] dbf_wm1 = dbf_ftb_q[FV_FTB_MBWM1_LSB+:XW];
  wire [YW-1:0] dbf_hm1 = dbf_ftb_q[FV_FTB_MBHM1_LSB+:YW];
  wire [AW-1:0] dbf_recy = dbf_ftb_q[FV_FTB_RECY_LSB+:AW];
  wire [AW-1:0] dbf_recc = dbf_ftb_q[FV_FTB_RECC_LSB+:AW];
  assign dbf_dbsv = dbf_ftb_q[FV_FTB_DBSV_LSB+:AW];
  wire [1:0] dbf_didc = dbf_ftb_q[FV_FTB_DIDC_LSB+:2];
  assign dbf_aoff = dbf_ftb_q[FV_FTB_DALPHA_LSB+:4];
  assign dbf_boff = dbf_ftb_q[FV_FTB_DBETA_LSB+:4];
  assign dbf_cqpo = dbf_ftb_q[FV_FTB_CQPO_LSB+:5];
  wire [FV_SLH_W-1:0] dbf_slh = dbf_ftb_q[FV_FTB_SLH_LSB+:FV_SLH_W];
  wire                dbf_runr = dbf_ftb_q[FV_FTB_RUNR_LSB];
  assign dbf_ch      = dbf_ftb_q[FV_FTB_CH_LSB+:FV_CH_W];
  assign dbf_sameref = dbf_ftb_q[FV_FTB_SAMEREF_LSB];

  // ---------------------------------------------------------------- edge flags
  assign dbf_xz      = (dbf_x == {XW{1'b0}});
  wire dbf_yz = (dbf_y == {YW{1'b0}});
  assign dbf_rowl = (dbf_x == dbf_wm1);
  assign dbf_fl   = !dbf_xz && (dbf_didc != 2'd1);
  assign dbf_fi   = (dbf_didc != 2'd1);
  // idc 2: the first row of a slice is not filtered against the slice above
  wire dbf_slc_top = (dbf_didc == 2'd2) && dbf_flg[FV_MBF_SLC_ROW0];
  assign dbf_ft = !dbf_yz && (dbf_didc != 2'd1) && !dbf_slc_top;
  // the row is the last of its slice, with idc 2 its bottom rows are final at once
  wire dbf_slc_last = (dbf_slh == FV_SLH_ROW) || ((dbf_slh == FV_SLH_GROUP) && (&dbf_y[1:0]));
  // hold: the MB below filters its top edge, so the bottom rows wait in the line buffer
  assign dbf_hold = (dbf_y != dbf_hm1) &&
    ((dbf_didc == 2'd0) || ((dbf_didc == 2'd2) && !dbf_slc_last));
  assign dbf_run_last = dbf_flg[FV_MBF_RUN_LAST];
  assign dbf_save = dbf_run_last && !dbf_flg[FV_MBF_FRM_LAST] && (dbf_didc == 2'd0);
  assign dbf_rest = dbf_flg[FV_MBF_RUN_FIRST] && dbf_runr && (dbf_didc == 2'd0);

  // ---------------------------------------------------------------- tile addresses
  reg [MA_W-1:0] dbf_ma_q;  // y W + x
  reg [MA_W-1:0] dbf_mat_q;  // (y - 1) W + x
  reg [MA_W-1:0] dbf_mal_q;  // y W + x - 1

  assign dbf_w = {1'b0, dbf_wm1} + {{XW{1'b0}}, 1'b1};
  always @(posedge clk) begin
    if (dbf_prep) begin
      // cycle 1: y W + x (the table entry is registered in cycle 0)
      dbf_ma_q  <= ({{(MA_W - YW) {1'b0}}, dbf_y} * {{(MA_W - XW - 1) {1'b0}}, dbf_w}) +
        {{(MA_W - XW) {1'b0}}, dbf_x};
      // cycle 2
      dbf_mat_q <= dbf_ma_q - {{(MA_W - XW - 1) {1'b0}}, dbf_w};
      dbf_mal_q <= dbf_ma_q - {{(MA_W - 1) {1'b0}}, 1'b1};
      // cycle 3
      dbf_ay_q <= dbf_recy + {{(AW - MA_W - 8) {1'b0}}, dbf_ma_q, 8'd0};
      dbf_ac_q <= dbf_recc + {{(AW - MA_W - 7) {1'b0}}, dbf_ma_q, 7'd0};
      dbf_ayl_q <= dbf_recy + {{(AW - MA_W - 8) {1'b0}}, dbf_mal_q, 8'd0};
      dbf_acl_q <= dbf_recc + {{(AW - MA_W - 7) {1'b0}}, dbf_mal_q, 7'd0};
      dbf_ayt_q <= dbf_recy + {{(AW - MA_W - 8) {1'b0}}, dbf_mat_q, 8'd192};
      dbf_act_q <= dbf_recc + {{(AW - MA_W - 7) {1'b0}}, dbf_mat_q, 7'd96};
    end
  end


  // header fields and entry fields not used by the filter
  wire dbf_mbp_unused = &{1'b0, dbf_hdr_q, dbf_ftb_q, P_SR_X[0], P_SR_Y[0], B_SR_X[0], B_SR_Y[0],
                          CFG_FME_EN[0]};

endmodule
