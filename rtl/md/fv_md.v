// fv_md: intra prediction and mode decision unit, stage 5 of the MB pipeline (doc/md.rst):
//   the F sub-stage (fv_md_f: entry, candidate predictions, skip test, SATD, MVPs, rates,
//   Intra16x16 and chroma decisions, F's best), the F to L buffer FLB and the L sub-stage
//   (fv_md_l: Intra4x4 loop, final decision, md to tq writes, FV_MDR, FV_NWM).
// Function: F takes an MB from fme when it is free and one of the two FLB halves is free,
//   writes the source and the chosen intra predictions into that half and pushes the F to L
//   record; L pops it, runs the Intra4x4 loop unless the skip test passed, decides and writes
//   the md to tq half; L returns the FLB half after the MB's last FLB read.
// Latency: F one MB at a time (doc/md.rst, Cycle budget); L one loop MB every 181 cycles; F
//   of MB p + 1 overlaps L of MB p.
// Handshakes: the ports of doc/interfaces.rst (fme to md, neighbor context, MVP queries,
//   ME-final write-back, belt reads, md to tq) and md_mc_crd of doc/md.rst; every output
//   valid and data from registers of the sub-units.
// Reset: rst_n (asynchronous, active low) resets both sub-stages; the FLB RAM is not reset
//   (every word is written before it is read).
module fv_md #(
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
  clk,
  rst_n,
  sch_ftab,
  sch_ftab_vld,
  fme_md_wr_en,
  fme_md_wr_half,
  fme_md_wr_addr,
  fme_md_wr_data,
  fme_md_rw_en,
  fme_md_rw_half,
  fme_md_rw_addr,
  fme_md_rw_data,
  fme_md_hdr_valid,
  fme_md_hdr_ready,
  fme_md_hdr_data,
  fme_md_rel,
  nbr_sb_cf_nxt,
  md_nbr_cq_valid,
  md_nbr_cq_ready,
  md_nbr_cq_data,
  md_nbr_cr_valid,
  md_nbr_cr_ready,
  md_nbr_cr_data,
  md_nbr_mq_valid,
  md_nbr_mq_ready,
  md_nbr_mq_data,
  md_nbr_mr_valid,
  md_nbr_mr_ready,
  md_nbr_mr_data,
  md_nbr_wm_valid,
  md_nbr_wm_ready,
  md_nbr_wm_data,
  md_rfc_brd_valid,
  md_rfc_brd_ready,
  md_rfc_brd_data,
  md_rfc_brd_rvalid,
  md_rfc_brd_rdata,
  md_mc_crd_valid,
  md_mc_crd_ready,
  md_mc_crd_data,
  md_mc_crd_rvalid,
  md_mc_crd_rdata,
  md_tq_wr_en,
  md_tq_wr_half,
  md_tq_wr_addr,
  md_tq_wr_data,
  md_tq_hdr_valid,
  md_tq_hdr_ready,
  md_tq_hdr_data,
  md_tq_rel
);

  localparam integer CFG_NUM_CH = NUM_CH;
  localparam integer CFG_MAX_WIDTH = MAX_WIDTH;
  localparam integer CFG_MAX_HEIGHT = MAX_HEIGHT;
  localparam integer CFG_P_SR_X = P_SR_X;
  localparam integer CFG_P_SR_Y = P_SR_Y;
  localparam integer CFG_B_SR_X = B_SR_X;
  localparam integer CFG_B_SR_Y = B_SR_Y;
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
  `include "fv_belt.vh"

  localparam integer MD_FLB_AW = 7;  // FLB address {half, word}: half 1 at 64..111
  localparam integer MD_FLB_DEPTH = 112;  // words
  localparam integer MD_CRQ_W = 1 + FV_TAG_W + 2 * (FV_PIX_X_W - 1);  // md_mc_crd request
  localparam integer MD_CRD_W = 144;  // md_mc_crd beat

  // Clock and reset
  input wire clk;  // core clock
  input wire rst_n;  // reset, active low, asynchronous
  // Frame-parameter table (sch)
  input wire [FV_TAG_N*FV_FTB_W-1:0] sch_ftab;  // entry t at [t FV_FTB_W +: FV_FTB_W]
  input wire [FV_TAG_N-1:0] sch_ftab_vld;  // entry t valid (md reads entries of MBs it holds)
  // fme to md handoff
  input wire fme_md_wr_en;  // FMB write strobe
  input wire fme_md_wr_half;  // FMB half
  input wire [FV_FMB_AW-1:0] fme_md_wr_addr;  // FMB word, FV_SRCW layout
  input wire [FV_BUF_W-1:0] fme_md_wr_data;  // FMB word data
  input wire fme_md_rw_en;  // FMR write strobe
  input wire fme_md_rw_half;  // FMR half
  input wire [FV_FMR_AW-1:0] fme_md_rw_addr;  // FMR entry (pidx)
  input wire [FV_FMR_W-1:0] fme_md_rw_data;  // FMR entry data
  input wire fme_md_hdr_valid;  // header offered
  output wire fme_md_hdr_ready;  // md takes the header
  input wire [FV_FMH_W-1:0] fme_md_hdr_data;  // FV_FMH
  output wire fme_md_rel;  // release of the oldest fme half (one cycle)
  // Neighbor context (nbr)
  input wire [FV_TAG_N*(FV_POS_W+1)-1:0] nbr_sb_cf_nxt;  // coding-final scoreboard
  output wire md_nbr_cq_valid;  // context query offered
  input wire md_nbr_cq_ready;  // nbr takes it
  output wire [FV_MBH_W-1:0] md_nbr_cq_data;  // MBH
  input wire md_nbr_cr_valid;  // context response offered
  output wire md_nbr_cr_ready;  // md takes it
  input wire [FV_NCR_W-1:0] md_nbr_cr_data;  // FV_NCR
  output wire md_nbr_mq_valid;  // MVP query offered
  input wire md_nbr_mq_ready;  // nbr takes it
  output wire [FV_NMQ_W-1:0] md_nbr_mq_data;  // FV_NMQ
  input wire md_nbr_mr_valid;  // MVP response offered
  output wire md_nbr_mr_ready;  // md takes it
  input wire [FV_NMR_W-1:0] md_nbr_mr_data;  // FV_NMR
  output wire md_nbr_wm_valid;  // ME-final write-back offered
  input wire md_nbr_wm_ready;  // nbr takes it
  output wire [FV_NWM_W-1:0] md_nbr_wm_data;  // FV_NWM
  // Belt block reads (rfc)
  output wire md_rfc_brd_valid;  // request offered
  input wire md_rfc_brd_ready;  // rfc takes it
  output wire [FV_BRQ_W-1:0] md_rfc_brd_data;  // FV_BRQ
  input wire md_rfc_brd_rvalid;  // response, in request order
  input wire [FV_BRD_W-1:0] md_rfc_brd_rdata;  // block, pixel (i, j) at [8 (FV_RD_BLK j + i)]
  // Chroma reference reads of the skip test (mc)
  output wire md_mc_crd_valid;  // request offered
  input wire md_mc_crd_ready;  // mc takes it
  output wire [MD_CRQ_W-1:0] md_mc_crd_data;  // LIST, TAG, CX, CY
  input wire md_mc_crd_rvalid;  // beat, nine per request in request order
  input wire [MD_CRD_W-1:0] md_mc_crd_rdata;  // Cb samples 0..8 at [71:0], Cr at [143:72]
  // md to tq handoff
  output wire md_tq_wr_en;  // buffer write strobe
  output wire md_tq_wr_half;  // half written
  output wire [FV_MDB_AW-1:0] md_tq_wr_addr;  // word in the half (FV_MDB map)
  output wire [FV_BUF_W-1:0] md_tq_wr_data;  // word data
  output wire md_tq_hdr_valid;  // header offered
  input wire md_tq_hdr_ready;  // tq takes it
  output wire [FV_MDR_W-1:0] md_tq_hdr_data;  // FV_MDR
  input wire md_tq_rel;  // tq releases md's oldest written half

  generate
    if ((FV_CFG_ERR != 0) || (FV_BELT_CFG_OK == 0) || ((CFG_FME_EN != 0) && (CFG_FME_EN != 1)) ||
        (FV_BUF_W != 128)) begin : g_bad_cfg
      $error("fv_md: configuration parameters out of range");
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // F to L buffer (FLB): written by F, read by L
  // ---------------------------------------------------------------------------------------
  wire                 md_flb_wr_en;
  wire [MD_FLB_AW-1:0] md_flb_wr_addr;
  wire [ FV_BUF_W-1:0] md_flb_wr_data;
  wire                 md_flb_rd_en;
  wire [MD_FLB_AW-1:0] md_flb_rd_addr;
  wire [ FV_BUF_W-1:0] md_flb_rd_data;
  wire                 md_flb_rel;

  fv_ram_1r1w #(
    .WIDTH (FV_BUF_W),
    .DEPTH (MD_FLB_DEPTH),
    .ADDR_W(MD_FLB_AW)
  ) u_flb (
    .clk    (clk),
    .wr_en  (md_flb_wr_en),
    .wr_addr(md_flb_wr_addr),
    .wr_data(md_flb_wr_data),
    .rd_en  (md_flb_rd_en),
    .rd_addr(md_flb_rd_addr),
    .rd_data(md_flb_rd_data)
  );

  // ---------------------------------------------------------------------------------------
  // F to L record
  // ---------------------------------------------------------------------------------------
  wire                 md_st_valid;
  wire                 md_st_ready;
  wire                 md_st_half;
  wire [ FV_MBH_W-1:0] md_st_mbh;
  wire                 md_ctx_valid;
  wire [         15:0] md_ctx_i4a;
  wire [         15:0] md_ctx_i4b;
  wire [        127:0] md_ctx_top;
  wire [         31:0] md_ctx_trt;
  wire [          7:0] md_ctx_tly;
  wire [        127:0] md_ctx_lft;
  wire                 md_push_valid;
  wire                 md_push_ready;
  wire                 md_push_skip;
  wire [ FV_MDR_W-1:0] md_push_best;
  wire [FV_COST_W-1:0] md_push_bj;

  fv_md_f #(
    .NUM_CH          (NUM_CH),
    .MAX_WIDTH       (MAX_WIDTH),
    .MAX_HEIGHT      (MAX_HEIGHT),
    .P_SR_X          (P_SR_X),
    .P_SR_Y          (P_SR_Y),
    .B_SR_X          (B_SR_X),
    .B_SR_Y          (B_SR_Y),
    .IME_CAND        (IME_CAND),
    .RFC_BANKS       (RFC_BANKS),
    .BELT_BYTES      (BELT_BYTES),
    .P_BELT_ROWS     (P_BELT_ROWS),
    .P_BELT_COLS     (P_BELT_COLS),
    .B_BELT_ROWS     (B_BELT_ROWS),
    .B_BELT_COLS     (B_BELT_COLS),
    .GROUP_ROWS      (GROUP_ROWS),
    .GROUP_SKEW      (GROUP_SKEW),
    .ROWS_IN_TURN    (ROWS_IN_TURN),
    .AXI_DATA_W      (AXI_DATA_W),
    .AXI_ADDR_W      (AXI_ADDR_W),
    .AXI_ID_W        (AXI_ID_W),
    .MAX_RD_OUT      (MAX_RD_OUT),
    .MAX_WR_OUT      (MAX_WR_OUT),
    .FRAMES_IN_FLIGHT(FRAMES_IN_FLIGHT),
    .FME_EN          (FME_EN)
  ) u_f (
    .clk              (clk),
    .rst_n            (rst_n),
    .sch_ftab         (sch_ftab),
    .fme_md_wr_en     (fme_md_wr_en),
    .fme_md_wr_half   (fme_md_wr_half),
    .fme_md_wr_addr   (fme_md_wr_addr),
    .fme_md_wr_data   (fme_md_wr_data),
    .fme_md_rw_en     (fme_md_rw_en),
    .fme_md_rw_half   (fme_md_rw_half),
    .fme_md_rw_addr   (fme_md_rw_addr),
    .fme_md_rw_data   (fme_md_rw_data),
    .fme_md_hdr_valid (fme_md_hdr_valid),
    .fme_md_hdr_ready (fme_md_hdr_ready),
    .fme_md_hdr_data  (fme_md_hdr_data),
    .fme_md_rel       (fme_md_rel),
    .nbr_sb_cf_nxt    (nbr_sb_cf_nxt),
    .md_nbr_cq_valid  (md_nbr_cq_valid),
    .md_nbr_cq_ready  (md_nbr_cq_ready),
    .md_nbr_cq_data   (md_nbr_cq_data),
    .md_nbr_cr_valid  (md_nbr_cr_valid),
    .md_nbr_cr_ready  (md_nbr_cr_ready),
    .md_nbr_cr_data   (md_nbr_cr_data),
    .md_nbr_mq_valid  (md_nbr_mq_valid),
    .md_nbr_mq_ready  (md_nbr_mq_ready),
    .md_nbr_mq_data   (md_nbr_mq_data),
    .md_nbr_mr_valid  (md_nbr_mr_valid),
    .md_nbr_mr_ready  (md_nbr_mr_ready),
    .md_nbr_mr_data   (md_nbr_mr_data),
    .md_rfc_brd_valid (md_rfc_brd_valid),
    .md_rfc_brd_ready (md_rfc_brd_ready),
    .md_rfc_brd_data  (md_rfc_brd_data),
    .md_rfc_brd_rvalid(md_rfc_brd_rvalid),
    .md_rfc_brd_rdata (md_rfc_brd_rdata),
    .md_mc_crd_valid  (md_mc_crd_valid),
    .md_mc_crd_ready  (md_mc_crd_ready),
    .md_mc_crd_data   (md_mc_crd_data),
    .md_mc_crd_rvalid (md_mc_crd_rvalid),
    .md_mc_crd_rdata  (md_mc_crd_rdata),
    .md_f_flb_wr_en   (md_flb_wr_en),
    .md_f_flb_wr_addr (md_flb_wr_addr),
    .md_f_flb_wr_data (md_flb_wr_data),
    .md_l_st_valid    (md_st_valid),
    .md_l_st_ready    (md_st_ready),
    .md_l_st_half     (md_st_half),
    .md_l_st_mbh      (md_st_mbh),
    .md_l_ctx_valid   (md_ctx_valid),
    .md_l_ctx_i4a     (md_ctx_i4a),
    .md_l_ctx_i4b     (md_ctx_i4b),
    .md_l_ctx_top     (md_ctx_top),
    .md_l_ctx_trt     (md_ctx_trt),
    .md_l_ctx_tly     (md_ctx_tly),
    .md_l_ctx_lft     (md_ctx_lft),
    .md_l_push_valid  (md_push_valid),
    .md_l_push_ready  (md_push_ready),
    .md_l_push_skip   (md_push_skip),
    .md_l_push_best   (md_push_best),
    .md_l_push_bj     (md_push_bj),
    .md_l_flb_rel     (md_flb_rel)
  );

  fv_md_l #(
    .NUM_CH          (NUM_CH),
    .MAX_WIDTH       (MAX_WIDTH),
    .MAX_HEIGHT      (MAX_HEIGHT),
    .P_SR_X          (P_SR_X),
    .P_SR_Y          (P_SR_Y),
    .B_SR_X          (B_SR_X),
    .B_SR_Y          (B_SR_Y),
    .IME_CAND        (IME_CAND),
    .RFC_BANKS       (RFC_BANKS),
    .BELT_BYTES      (BELT_BYTES),
    .P_BELT_ROWS     (P_BELT_ROWS),
    .P_BELT_COLS     (P_BELT_COLS),
    .B_BELT_ROWS     (B_BELT_ROWS),
    .B_BELT_COLS     (B_BELT_COLS),
    .GROUP_ROWS      (GROUP_ROWS),
    .GROUP_SKEW      (GROUP_SKEW),
    .ROWS_IN_TURN    (ROWS_IN_TURN),
    .AXI_DATA_W      (AXI_DATA_W),
    .AXI_ADDR_W      (AXI_ADDR_W),
    .AXI_ID_W        (AXI_ID_W),
    .MAX_RD_OUT      (MAX_RD_OUT),
    .MAX_WR_OUT      (MAX_WR_OUT),
    .FRAMES_IN_FLIGHT(FRAMES_IN_FLIGHT),
    .FME_EN          (FME_EN)
  ) u_l (
    .clk             (clk),
    .rst_n           (rst_n),
    .md_l_st_valid   (md_st_valid),
    .md_l_st_ready   (md_st_ready),
    .md_l_st_half    (md_st_half),
    .md_l_st_mbh     (md_st_mbh),
    .md_l_ctx_valid  (md_ctx_valid),
    .md_l_ctx_i4a    (md_ctx_i4a),
    .md_l_ctx_i4b    (md_ctx_i4b),
    .md_l_ctx_top    (md_ctx_top),
    .md_l_ctx_trt    (md_ctx_trt),
    .md_l_ctx_tly    (md_ctx_tly),
    .md_l_ctx_lft    (md_ctx_lft),
    .md_l_push_valid (md_push_valid),
    .md_l_push_ready (md_push_ready),
    .md_l_push_skip  (md_push_skip),
    .md_l_push_best  (md_push_best),
    .md_l_push_bj    (md_push_bj),
    .md_l_flb_rd_en  (md_flb_rd_en),
    .md_l_flb_rd_addr(md_flb_rd_addr),
    .md_l_flb_rd_data(md_flb_rd_data),
    .md_l_flb_rel    (md_flb_rel),
    .md_tq_wr_en     (md_tq_wr_en),
    .md_tq_wr_half   (md_tq_wr_half),
    .md_tq_wr_addr   (md_tq_wr_addr),
    .md_tq_wr_data   (md_tq_wr_data),
    .md_tq_hdr_valid (md_tq_hdr_valid),
    .md_tq_hdr_ready (md_tq_hdr_ready),
    .md_tq_hdr_data  (md_tq_hdr_data),
    .md_tq_rel       (md_tq_rel),
    .md_nbr_wm_valid (md_nbr_wm_valid),
    .md_nbr_wm_ready (md_nbr_wm_ready),
    .md_nbr_wm_data  (md_nbr_wm_data)
  );

  wire unused_md = |{sch_ftab_vld};

endmodule
