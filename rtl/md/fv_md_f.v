// fv_md_f: the F sub-stage of mode decision (doc/md.rst, F: candidates, F as built): entry,
//   candidate predictions, skip test, SATD, MVPs, rates, intra decisions and F's best.
// Function: fv_md_fin takes the MB (copy into the source registers and the FLB half, context);
//   then fv_md_intra runs, fv_md_reach tests slot 0, fv_md_fjob sends the prediction jobs of
//   the three slots to two fv_md_breg and fv_md_interp per list (fv_md_brarb shares the block
//   port) into fv_md_pst; fv_md_cla and fv_md_crq read and predict slot 0's chroma at each
//   context response (one MB ahead, fv_md_fin's look-ahead); fv_md_satd takes each
//   slot once its prediction is complete, fv_md_skip tests slot 0, fv_md_mvp sends the MVP
//   jobs (plain types and P_Skip at once, B_8x8 after its SATDs), fv_md_rate costs the plain
//   types, fv_md_dec decides without Intra4x4; the F to L record is pushed with the best, and
//   the push frees fv_md_fin for the next header.
// Latency: MB dependent (doc/md.rst, Cycle budget); one MB at a time.
// Handshakes: the streams of doc/interfaces.rst (fme to md, context, MVP, belt reads) and the
//   md_mc_crd port of doc/md.rst; the push stream to L; md_l_flb_rel returns an FLB half.
// Reset: rst_n resets every state flag, counter and valid; data registers use enables.
module fv_md_f #(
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
  md_f_flb_wr_en,
  md_f_flb_wr_addr,
  md_f_flb_wr_data,
  md_l_st_valid,
  md_l_st_ready,
  md_l_st_half,
  md_l_st_mbh,
  md_l_ctx_valid,
  md_l_ctx_i4a,
  md_l_ctx_i4b,
  md_l_ctx_top,
  md_l_ctx_trt,
  md_l_ctx_tly,
  md_l_ctx_lft,
  md_l_push_valid,
  md_l_push_ready,
  md_l_push_skip,
  md_l_push_best,
  md_l_push_bj,
  md_l_flb_rel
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

  localparam integer MW = FV_MV2_W;
  localparam integer RW = FV_REFIDX_W;
  localparam integer CW = FV_COST_W;
  localparam integer MD_FLB_AW = 7;  // FLB address {half, word}
  localparam integer MD_CRQ_W = 1 + FV_TAG_W + 2 * (FV_PIX_X_W - 1);
  localparam integer JSB_W = 7;  // job sideband {slot, px2, py2, h16, w16, bi}
  localparam [2:0] WIN_SKIP = 3'd0;  // fv_md_dec winner codes (MD_WIN_*)
  localparam [2:0] WIN_DIR = 3'd1;
  localparam [2:0] WIN_T0 = 3'd2;
  localparam [2:0] WIN_T1 = 3'd3;

  // Clock and reset
  input wire clk;  // clock
  input wire rst_n;  // reset, active low, asynchronous
  // Frame-parameter table
  input wire [FV_TAG_N*FV_FTB_W-1:0] sch_ftab;  // entry t at [t FV_FTB_W +: FV_FTB_W]
  // fme to md handoff
  input wire fme_md_wr_en;  // FMB write strobe
  input wire fme_md_wr_half;  // FMB half
  input wire [FV_FMB_AW-1:0] fme_md_wr_addr;  // FMB word
  input wire [FV_BUF_W-1:0] fme_md_wr_data;  // FMB data
  input wire fme_md_rw_en;  // FMR write strobe
  input wire fme_md_rw_half;  // FMR half
  input wire [FV_FMR_AW-1:0] fme_md_rw_addr;  // FMR entry
  input wire [FV_FMR_W-1:0] fme_md_rw_data;  // FMR data
  input wire fme_md_hdr_valid;  // header offered
  output wire fme_md_hdr_ready;  // F free and an FLB half free
  input wire [FV_FMH_W-1:0] fme_md_hdr_data;  // FV_FMH
  output wire fme_md_rel;  // release of the oldest fme half
  // Neighbor context (nbr)
  input wire [FV_TAG_N*(FV_POS_W+1)-1:0] nbr_sb_cf_nxt;  // coding-final scoreboard
  output wire md_nbr_cq_valid;  // context query
  input wire md_nbr_cq_ready;
  output wire [FV_MBH_W-1:0] md_nbr_cq_data;
  input wire md_nbr_cr_valid;  // context response
  output wire md_nbr_cr_ready;
  input wire [FV_NCR_W-1:0] md_nbr_cr_data;
  output wire md_nbr_mq_valid;  // MVP query
  input wire md_nbr_mq_ready;
  output wire [FV_NMQ_W-1:0] md_nbr_mq_data;
  input wire md_nbr_mr_valid;  // MVP response
  output wire md_nbr_mr_ready;
  input wire [FV_NMR_W-1:0] md_nbr_mr_data;
  // Belt block reads (rfc)
  output wire md_rfc_brd_valid;  // request
  input wire md_rfc_brd_ready;
  output wire [FV_BRQ_W-1:0] md_rfc_brd_data;
  input wire md_rfc_brd_rvalid;  // response (in order)
  input wire [FV_BRD_W-1:0] md_rfc_brd_rdata;
  // Chroma reference reads (mc)
  output wire md_mc_crd_valid;  // request
  input wire md_mc_crd_ready;
  output wire [MD_CRQ_W-1:0] md_mc_crd_data;
  input wire md_mc_crd_rvalid;  // beat
  input wire [143:0] md_mc_crd_rdata;
  // FLB write port
  output wire md_f_flb_wr_en;  // write strobe
  output wire [MD_FLB_AW-1:0] md_f_flb_wr_addr;  // {half, word}
  output wire [FV_BUF_W-1:0] md_f_flb_wr_data;  // word
  // F to L loop start (once the MB's source is in the FLB) and the MB's context
  output wire md_l_st_valid;  // start offered (one cycle, only while ready)
  input wire md_l_st_ready;  // L takes the start (from L's registers)
  output wire md_l_st_half;  // FLB half
  output wire [FV_MBH_W-1:0] md_l_st_mbh;  // MB header
  output wire md_l_ctx_valid;  // the context of the MB in F is present
  output wire [15:0] md_l_ctx_i4a;  // context I4A
  output wire [15:0] md_l_ctx_i4b;  // context I4B
  output wire [127:0] md_l_ctx_top;  // context TOP
  output wire [31:0] md_l_ctx_trt;  // context TRT
  output wire [7:0] md_l_ctx_tly;  // context TLY
  output wire [127:0] md_l_ctx_lft;  // context LFT
  // F to L result
  output reg md_l_push_valid;  // result offered
  input wire md_l_push_ready;  // L's result FIFO has room
  output reg md_l_push_skip;  // skip test passed
  output reg [FV_MDR_W-1:0] md_l_push_best;  // F's best as FV_MDR
  output reg [FV_COST_W-1:0] md_l_push_bj;  // its cost
  input wire md_l_flb_rel;  // L frees its oldest FLB half

  generate
    if ((FV_CFG_ERR != 0) || (FV_BELT_CFG_OK == 0) || ((CFG_FME_EN != 0) && (CFG_FME_EN != 1)) ||
        (FV_I4M_W != 4) || (FV_PIX_W != 8)) begin : g_bad_cfg
      $error("fv_md_f: configuration parameters out of range");
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // FLB halves: two, claimed by a header transfer, returned by L
  // ---------------------------------------------------------------------------------------
  reg  [1:0] md_f_flb_free_q;
  reg        md_f_fh_q;  // half of the MB in F
  wire       md_f_hdr_ok = (md_f_flb_free_q != 2'd0);
  wire       md_f_fin_hdr_ready;
  wire       md_f_claim = fme_md_hdr_valid && fme_md_hdr_ready;
  wire       md_f_push = md_l_push_valid && md_l_push_ready;

  assign fme_md_hdr_ready = md_f_fin_hdr_ready && md_f_hdr_ok;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_f_flb_free_q <= 2'd2;
      md_f_fh_q       <= 1'b0;
    end else begin
      md_f_flb_free_q <= md_f_flb_free_q - {1'b0, md_f_claim} + {1'b0, md_l_flb_rel};
      if (md_f_push) begin
        md_f_fh_q <= !md_f_fh_q;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Entry
  // ---------------------------------------------------------------------------------------
  wire                               md_f_fin_wr_en;
  wire [             FV_SRCW_AW-1:0] md_f_fin_wr_addr;
  wire [               FV_BUF_W-1:0] md_f_fin_wr_data;
  wire                               md_f_mbv;
  wire [               FV_FMH_W-1:0] md_f_hdr;
  wire [     FV_SRCW_N*FV_BUF_W-1:0] md_f_src;
  wire [FV_FMR_ENTRIES*FV_FMR_W-1:0] md_f_fmr;
  wire [               FV_NCR_W-1:0] md_f_ctx;
  wire                               md_f_srcv;  // fv_md_fin: source copy complete
  wire                               md_f_cr_take;  // fv_md_fin: context response taken
  wire                               md_f_cx_take;  // fv_md_fin: a response taken (any MB)
  wire [               FV_MBH_W-1:0] md_f_cx_mbh;  // fv_md_fin: MBH of that response's MB
  wire                               md_f_cla_idle;
  wire                               md_f_cq_idle;

  fv_md_fin #(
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
  ) u_fin (
    .clk               (clk),
    .rst_n             (rst_n),
    .fme_md_wr_en      (fme_md_wr_en),
    .fme_md_wr_half    (fme_md_wr_half),
    .fme_md_wr_addr    (fme_md_wr_addr),
    .fme_md_wr_data    (fme_md_wr_data),
    .fme_md_rw_en      (fme_md_rw_en),
    .fme_md_rw_half    (fme_md_rw_half),
    .fme_md_rw_addr    (fme_md_rw_addr),
    .fme_md_rw_data    (fme_md_rw_data),
    .fme_md_hdr_valid  (fme_md_hdr_valid && md_f_hdr_ok),
    .fme_md_hdr_ready  (md_f_fin_hdr_ready),
    .fme_md_hdr_data   (fme_md_hdr_data),
    .fme_md_rel        (fme_md_rel),
    .nbr_sb_cf_nxt     (nbr_sb_cf_nxt),
    .md_nbr_cq_valid   (md_nbr_cq_valid),
    .md_nbr_cq_ready   (md_nbr_cq_ready),
    .md_nbr_cq_data    (md_nbr_cq_data),
    .md_nbr_cr_valid   (md_nbr_cr_valid),
    .md_nbr_cr_ready   (md_nbr_cr_ready),
    .md_nbr_cr_data    (md_nbr_cr_data),
    .md_fin_flb_wr_en  (md_f_fin_wr_en),
    .md_fin_flb_wr_addr(md_f_fin_wr_addr),
    .md_fin_flb_wr_data(md_f_fin_wr_data),
    .md_fin_mb_valid   (md_f_mbv),
    .md_fin_src_valid  (md_f_srcv),
    .md_fin_cr_take    (md_f_cr_take),
    .md_fin_nxt_valid  (fme_md_hdr_valid),
    .md_fin_cx_ok      (md_f_cla_idle && md_f_cq_idle),
    .md_fin_cx_take    (md_f_cx_take),
    .md_fin_cx_mbh     (md_f_cx_mbh),
    .md_fin_hdr        (md_f_hdr),
    .md_fin_src        (md_f_src),
    .md_fin_fmr        (md_f_fmr),
    .md_fin_ctx        (md_f_ctx),
    .md_fin_done       (md_f_push)
  );

  // MB fields
  wire    [  FV_MBH_W-1:0] md_f_mbh = md_f_hdr[FV_FMH_MBH_LSB+:FV_FMH_MBH_W];
  wire    [FV_FTYPE_W-1:0] md_f_ft = md_f_mbh[FV_MBH_FT_LSB+:FV_MBH_FT_W];
  wire    [   FV_QP_W-1:0] md_f_qp = md_f_mbh[FV_MBH_QP_LSB+:FV_MBH_QP_W];
  wire    [  FV_TAG_W-1:0] md_f_tag = md_f_mbh[FV_MBH_TAG_LSB+:FV_MBH_TAG_W];
  wire    [  FV_MBX_W-1:0] md_f_mbx = md_f_mbh[FV_MBH_MBX_LSB+:FV_MBH_MBX_W];
  wire    [  FV_MBY_W-1:0] md_f_mby = md_f_mbh[FV_MBH_MBY_LSB+:FV_MBH_MBY_W];
  wire    [  FV_AVL_W-1:0] md_f_avl = md_f_mbh[FV_MBH_AVL_LSB+:FV_MBH_AVL_W];
  wire                     md_f_isb = (md_f_ft == FV_FTYPE_B);
  wire                     md_f_isp = (md_f_ft == FV_FTYPE_P);

  // ---------------------------------------------------------------------------------------
  // MB control: start, frame-table fields, slot-0 reachability, the slots' start
  // ---------------------------------------------------------------------------------------
  reg                      md_f_act_q;  // the MB in fv_md_fin is being processed
  reg                      md_f_t1_q;  // start + 1: reachability request
  reg                      md_f_s0v_q;  // slot-0 reachability known
  reg                      md_f_mot_q;  // slots started: fv_md_fjob and fv_md_crq hold this MB
  reg                      md_f_mst_q;  // slots' start pulse
  reg                      md_f_s0ok_q;  // slot 0 MC-reachable
  reg     [           7:0] md_f_level_q;  // level_idc of the frame
  reg     [           4:0] md_f_cqpo_q;  // chroma_qp_index_offset
  // The loop of the MB starts once its source is in the FLB (fv_md_fin's copy) and L can take
  // it; F's own work starts with the context, not before the loop start
  reg                      md_f_lst_q;  // the loop of the MB in fv_md_fin has started
  wire                     md_f_lst_fire = md_f_srcv && !md_f_lst_q && md_l_st_ready;
  wire                     md_f_start = md_f_mbv && !md_f_act_q && (md_f_lst_q || md_f_lst_fire);
  wire                     md_f_rc_valid;
  wire                     md_f_rc_ok;
  wire    [           7:0] md_f_rc_each;
  reg     [  FV_FTB_W-1:0] md_f_ftab_e;
  integer                  kt;

  always @* begin
    md_f_ftab_e = sch_ftab[0+:FV_FTB_W];
    for (kt = 1; kt < FV_TAG_N; kt = kt + 1) begin
      if (md_f_tag == kt[FV_TAG_W-1:0]) begin
        md_f_ftab_e = sch_ftab[kt*FV_FTB_W+:FV_FTB_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_f_act_q <= 1'b0;
      md_f_lst_q <= 1'b0;
      md_f_t1_q  <= 1'b0;
      md_f_s0v_q <= 1'b0;
      md_f_mot_q <= 1'b0;
      md_f_mst_q <= 1'b0;
    end else begin
      md_f_t1_q  <= md_f_start;
      md_f_mst_q <= md_f_rc_valid;
      if (md_f_start) begin
        md_f_act_q <= 1'b1;
      end else if (md_f_push) begin
        md_f_act_q <= 1'b0;
      end
      if (md_f_lst_fire) begin
        md_f_lst_q <= 1'b1;
      end else if (md_f_push) begin
        md_f_lst_q <= 1'b0;
      end
      // The costs see the slots one cycle after the slots' start, when fv_md_fjob and
      // fv_md_crq no longer show the previous MB's completion
      if (md_f_rc_valid) begin
        md_f_s0v_q <= 1'b1;
      end else if (md_f_push) begin
        md_f_s0v_q <= 1'b0;
      end
      if (md_f_mst_q) begin
        md_f_mot_q <= 1'b1;
      end else if (md_f_push) begin
        md_f_mot_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (md_f_start) begin
      md_f_level_q <= md_f_ftab_e[FV_FTB_LEVEL_LSB+:FV_FTB_LEVEL_W];
      md_f_cqpo_q  <= md_f_ftab_e[FV_FTB_CQPO_LSB+:FV_FTB_CQPO_W];
    end
    if (md_f_rc_valid) begin
      md_f_s0ok_q <= md_f_rc_ok;
    end
  end

  // Slot motion
  wire [            2:0] md_f_svalid;
  wire [  3*FV_PT_W-1:0] md_f_spt;
  wire [3*4*FV_PD_W-1:0] md_f_spd;
  wire [     3*8*MW-1:0] md_f_smv;
  wire [     3*8*RW-1:0] md_f_qref;
  wire [     3*8*MW-1:0] md_f_qmv;
  wire [            1:0] md_f_merge;
  wire [            1:0] md_f_duse;
  wire [       8*MW-1:0] md_f_rcmv;
  wire [            7:0] md_f_rcuse;

  fv_md_fmot #(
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
  ) u_mot (
    .md_fm_ft    (md_f_ft),
    .md_fm_hdr   (md_f_hdr),
    .md_fm_fmr   (md_f_fmr),
    .md_fm_ctx   (md_f_ctx),
    .md_fm_s0ok  (md_f_s0ok_q && md_f_s0v_q),
    .md_fm_svalid(md_f_svalid),
    .md_fm_spt   (md_f_spt),
    .md_fm_spd   (md_f_spd),
    .md_fm_smv   (md_f_smv),
    .md_fm_qref  (md_f_qref),
    .md_fm_qmv   (md_f_qmv),
    .md_fm_merge (md_f_merge),
    .md_fm_duse  (md_f_duse),
    .md_fm_rc_mv (md_f_rcmv),
    .md_fm_rc_use(md_f_rcuse)
  );

  fv_md_reach #(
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
  ) u_reach (
    .clk            (clk),
    .rst_n          (rst_n),
    .md_rc_in_valid (md_f_t1_q),
    .md_rc_in_b     (md_f_isb),
    .md_rc_in_mby   (md_f_mby),
    .md_rc_in_btop  (md_f_mbh[FV_MBH_BTOP_LSB+:2*FV_BTOP_W]),
    .md_rc_in_level (md_f_level_q),
    .md_rc_in_mv    (md_f_rcmv),
    .md_rc_in_use   (md_f_rcuse),
    .md_rc_out_valid(md_f_rc_valid),
    .md_rc_out_ok   (md_f_rc_ok),
    .md_rc_out_each (md_f_rc_each)
  );

  // ---------------------------------------------------------------------------------------
  // Intra16x16 and chroma intra decisions (start with the MB)
  // ---------------------------------------------------------------------------------------
  reg           md_f_in_pend_q;  // start not yet taken
  reg           md_f_in_done_q;
  reg  [CW-1:0] md_f_j16_q;
  reg  [   1:0] md_f_m16_q;
  reg  [   1:0] md_f_cim_q;
  wire          md_f_in_ready;
  wire          md_f_in_wr_en;
  wire [   4:0] md_f_in_wr_addr;
  wire [ 127:0] md_f_in_wr_data;
  wire          md_f_in_dv;
  wire [  19:0] md_f_in_j16;
  wire [   1:0] md_f_in_m16;
  wire [   1:0] md_f_in_cim;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_f_in_pend_q <= 1'b0;
      md_f_in_done_q <= 1'b0;
    end else begin
      if (md_f_start) begin
        md_f_in_pend_q <= 1'b1;
      end else if (md_f_in_ready) begin
        md_f_in_pend_q <= 1'b0;
      end
      if (md_f_in_dv) begin
        md_f_in_done_q <= 1'b1;
      end else if (md_f_push) begin
        md_f_in_done_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (md_f_in_dv) begin
      md_f_j16_q <= md_f_in_j16;
      md_f_m16_q <= md_f_in_m16;
      md_f_cim_q <= md_f_in_cim;
    end
  end

  fv_md_intra u_intra (
    .clk              (clk),
    .rst_n            (rst_n),
    .md_in_start_valid(md_f_in_pend_q),
    .md_in_start_ready(md_f_in_ready),
    .md_in_start_qp   (md_f_qp),
    .md_in_start_ft   (md_f_ft),
    .md_in_start_avl  (md_f_avl),
    .md_in_start_top  (md_f_ctx[FV_NCR_TOP_LSB+:128]),
    .md_in_start_lft  (md_f_ctx[FV_NCR_LFT_LSB+:128]),
    .md_in_start_tly  (md_f_ctx[FV_NCR_TLY_LSB+:8]),
    .md_in_start_tcb  (md_f_ctx[FV_NCR_TCB_LSB+:64]),
    .md_in_start_tcr  (md_f_ctx[FV_NCR_TCR_LSB+:64]),
    .md_in_start_lcb  (md_f_ctx[FV_NCR_LCB_LSB+:64]),
    .md_in_start_lcr  (md_f_ctx[FV_NCR_LCR_LSB+:64]),
    .md_in_start_tlcb (md_f_ctx[FV_NCR_TLCB_LSB+:8]),
    .md_in_start_tlcr (md_f_ctx[FV_NCR_TLCR_LSB+:8]),
    .md_in_src        (md_f_src),
    .md_in_wr_en      (md_f_in_wr_en),
    .md_in_wr_addr    (md_f_in_wr_addr),
    .md_in_wr_data    (md_f_in_wr_data),
    .md_in_done_valid (md_f_in_dv),
    .md_in_done_j16   (md_f_in_j16),
    .md_in_done_m16   (md_f_in_m16),
    .md_in_done_cim   (md_f_in_cim)
  );

  // FLB writes: the entry copy (words 0..23) precedes every intra write (words 24..47)
  assign md_f_flb_wr_en = md_f_fin_wr_en || md_f_in_wr_en;
  assign md_f_flb_wr_addr = md_f_fin_wr_en ? {md_f_fh_q, 1'b0, md_f_fin_wr_addr} :
      {md_f_fh_q, 6'd24 + {1'b0, md_f_in_wr_addr}};
  assign md_f_flb_wr_data = md_f_fin_wr_en ? md_f_fin_wr_data : md_f_in_wr_data;

  // ---------------------------------------------------------------------------------------
  // Prediction jobs, belt reads, interpolation, prediction store
  // ---------------------------------------------------------------------------------------
  wire [           3:0] md_f_job_valid;  // job to breg i = 2 n + l (instance n of list l)
  wire [           3:0] md_f_job_ready;
  wire [           1:0] md_f_job_px4;
  wire [           1:0] md_f_job_py4;
  wire [           1:0] md_f_job_h16;
  wire [           1:0] md_f_job_w16;
  wire [      2*MW-1:0] md_f_job_mv;
  wire [   2*JSB_W-1:0] md_f_job_sb;
  wire [           3:0] md_f_yd_valid;
  wire [           7:0] md_f_yd_slot;
  wire [           2:0] md_f_slot_done;
  wire [           3:0] md_f_br_valid;
  wire [           3:0] md_f_br_ready;
  wire [4*FV_BRQ_W-1:0] md_f_br_data;
  wire [           3:0] md_f_br_rvalid;
  wire [           3:0] md_f_ip_valid;
  wire [     4*128-1:0] md_f_ip_data;
  wire [   4*JSB_W-1:0] md_f_ip_sb;

  fv_md_fjob #(
    .MV2_W(MW)
  ) u_fjob (
    .clk              (clk),
    .rst_n            (rst_n),
    .md_fj_start      (md_f_mst_q),
    .md_fj_svalid     (md_f_svalid),
    .md_fj_spt        (md_f_spt),
    .md_fj_spd        (md_f_spd),
    .md_fj_smv        (md_f_smv),
    .md_fj_merge      (md_f_merge),
    .md_fj_job_valid  (md_f_job_valid),
    .md_fj_job_ready  (md_f_job_ready),
    .md_fj_job_px4    (md_f_job_px4),
    .md_fj_job_py4    (md_f_job_py4),
    .md_fj_job_h16    (md_f_job_h16),
    .md_fj_job_w16    (md_f_job_w16),
    .md_fj_job_mv     (md_f_job_mv),
    .md_fj_job_sb     (md_f_job_sb),
    .md_fj_ydone_valid(md_f_yd_valid),
    .md_fj_ydone_slot (md_f_yd_slot),
    .md_fj_slot_done  (md_f_slot_done)
  );

  // Two fv_md_breg and fv_md_interp per list: instance i = 2 n + l serves list l = i % 2
  genvar gl;
  generate
    for (gl = 0; gl < 4; gl = gl + 1) begin : g_ip
      localparam integer LI = gl % 2;  // list of the instance
      wire             row_valid;
      wire             row_first;
      wire [ 21*8-1:0] row_data;
      wire [      1:0] row_xfrac;
      wire [      1:0] row_yfrac;
      wire [JSB_W-1:0] row_sb;

      fv_md_breg #(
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
        .FME_EN          (FME_EN),
        .SB_W            (JSB_W)
      ) u_breg (
        .clk              (clk),
        .rst_n            (rst_n),
        .md_br_job_valid  (md_f_job_valid[gl]),
        .md_br_job_ready  (md_f_job_ready[gl]),
        .md_br_job_list   (LI == 1),
        .md_br_job_mbx    (md_f_mbx),
        .md_br_job_mby    (md_f_mby),
        .md_br_job_px4    (md_f_job_px4),
        .md_br_job_py4    (md_f_job_py4),
        .md_br_job_h16    (md_f_job_h16[LI]),
        .md_br_job_w16    (md_f_job_w16[LI]),
        .md_br_job_mv     (md_f_job_mv[LI*MW+:MW]),
        .md_br_job_sb     (md_f_job_sb[LI*JSB_W+:JSB_W]),
        .md_rfc_brd_valid (md_f_br_valid[gl]),
        .md_rfc_brd_ready (md_f_br_ready[gl]),
        .md_rfc_brd_data  (md_f_br_data[gl*FV_BRQ_W+:FV_BRQ_W]),
        .md_rfc_brd_rvalid(md_f_br_rvalid[gl]),
        .md_rfc_brd_rdata (md_rfc_brd_rdata),
        .md_br_row_valid  (row_valid),
        .md_br_row_first  (row_first),
        .md_br_row_data   (row_data),
        .md_br_row_xfrac  (row_xfrac),
        .md_br_row_yfrac  (row_yfrac),
        .md_br_row_sb     (row_sb)
      );

      fv_md_interp #(
        .SB_W(JSB_W)
      ) u_interp (
        .clk            (clk),
        .rst_n          (rst_n),
        .md_ip_row_valid(row_valid),
        .md_ip_row_first(row_first),
        .md_ip_row_data (row_data),
        .md_ip_row_xfrac(row_xfrac),
        .md_ip_row_yfrac(row_yfrac),
        .md_ip_row_sb   (row_sb),
        .md_ip_out_valid(md_f_ip_valid[gl]),
        .md_ip_out_data (md_f_ip_data[gl*128+:128]),
        .md_ip_out_sb   (md_f_ip_sb[gl*JSB_W+:JSB_W])
      );
    end
  endgenerate

  fv_md_brarb #(
    .REQ_W    (FV_BRQ_W),
    .OWN_DEPTH(16)
  ) u_brarb (
    .clk              (clk),
    .rst_n            (rst_n),
    .md_ba_req_valid  (md_f_br_valid),
    .md_ba_req_ready  (md_f_br_ready),
    .md_ba_req_data   (md_f_br_data),
    .md_ba_rsp_valid  (md_f_br_rvalid),
    .md_rfc_brd_valid (md_rfc_brd_valid),
    .md_rfc_brd_ready (md_rfc_brd_ready),
    .md_rfc_brd_data  (md_rfc_brd_data),
    .md_rfc_brd_rvalid(md_rfc_brd_rvalid)
  );

  // Chroma of slot 0: reads at each context response (look-ahead), store of two MBs
  wire                md_f_cla_start;
  wire [FV_TAG_W-1:0] md_f_cla_tag;
  wire [FV_MBX_W-1:0] md_f_cla_mbx;
  wire [FV_MBY_W-1:0] md_f_cla_mby;
  wire [         1:0] md_f_cla_use;
  wire [    8*MW-1:0] md_f_cla_mv;

  fv_md_cla #(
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
  ) u_cla (
    .clk         (clk),
    .rst_n       (rst_n),
    .sch_ftab    (sch_ftab),
    .md_cla_take (md_f_cx_take),
    .md_cla_mbh  (md_f_cx_mbh),
    .md_cla_ctx  (md_nbr_cr_data),
    .md_cla_idle (md_f_cla_idle),
    .md_cla_start(md_f_cla_start),
    .md_cla_tag  (md_f_cla_tag),
    .md_cla_mbx  (md_f_cla_mbx),
    .md_cla_mby  (md_f_cla_mby),
    .md_cla_use  (md_f_cla_use),
    .md_cla_mv   (md_f_cla_mv)
  );

  // F uses the oldest chroma entry once it has found slot 0 usable; its push frees the entry
  reg              md_f_cuse_q;
  wire             md_f_cq_done;
  wire [8*128-1:0] md_f_chroma;
  wire             md_f_c_done = md_f_cuse_q && md_f_cq_done;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_f_cuse_q <= 1'b0;
    end else if (md_f_push) begin
      md_f_cuse_q <= 1'b0;
    end else if (md_f_mst_q && md_f_svalid[0]) begin
      md_f_cuse_q <= 1'b1;
    end
  end

  fv_md_crq #(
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
  ) u_crq (
    .clk             (clk),
    .rst_n           (rst_n),
    .md_cq_start     (md_f_cla_start),
    .md_cq_tag       (md_f_cla_tag),
    .md_cq_mbx       (md_f_cla_mbx),
    .md_cq_mby       (md_f_cla_mby),
    .md_cq_use       (md_f_cla_use),
    .md_cq_mv        (md_f_cla_mv),
    .md_cq_idle      (md_f_cq_idle),
    .md_mc_crd_valid (md_mc_crd_valid),
    .md_mc_crd_ready (md_mc_crd_ready),
    .md_mc_crd_data  (md_mc_crd_data),
    .md_mc_crd_rvalid(md_mc_crd_rvalid),
    .md_mc_crd_rdata (md_mc_crd_rdata),
    .md_cq_done      (md_f_cq_done),
    .md_cq_chroma    (md_f_chroma),
    .md_cq_rel       (md_f_push && md_f_cuse_q)
  );

  wire [3*16*128-1:0] md_f_luma;

  fv_md_pst u_pst (
    .clk              (clk),
    .rst_n            (rst_n),
    .md_ps_clear      (md_f_start),
    .md_ps_y_valid    (md_f_ip_valid),
    .md_ps_y_data     (md_f_ip_data),
    .md_ps_y_sb       (md_f_ip_sb),
    .md_ps_ydone_valid(md_f_yd_valid),
    .md_ps_ydone_slot (md_f_yd_slot),
    .md_ps_luma       (md_f_luma)
  );

  // ---------------------------------------------------------------------------------------
  // Costs and decision (fv_md_fcost)
  // ---------------------------------------------------------------------------------------
  wire                     md_f_dec_valid;
  wire                     md_f_dec_skip;
  wire [              2:0] md_f_dec_win;
  wire [           CW-1:0] md_f_dec_j;
  wire [    4*FV_PD_W-1:0] md_f_b8_pd;
  wire [         8*RW-1:0] md_f_b8_ref;
  wire [         8*MW-1:0] md_f_b8_mv;
  wire [  8*FV_MVD2_W-1:0] md_f_b8_mvd;
  wire [2*8*FV_MVD2_W-1:0] md_f_pl_mvd;
  wire [    FV_MVD2_W-1:0] md_f_sk_mvd;

  fv_md_fcost #(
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
  ) u_cost (
    .clk            (clk),
    .rst_n          (rst_n),
    .md_fc_start    (md_f_start),
    .md_fc_mot      (md_f_mot_q),
    .md_fc_clear    (md_f_push),
    .md_fc_mbh      (md_f_mbh),
    .md_fc_cqpo     (md_f_cqpo_q),
    .md_fc_ctx      (md_f_ctx),
    .md_fc_src      (md_f_src),
    .md_fc_svalid   (md_f_svalid),
    .md_fc_spt      (md_f_spt),
    .md_fc_spd      (md_f_spd),
    .md_fc_smv      (md_f_smv),
    .md_fc_qref     (md_f_qref),
    .md_fc_qmv      (md_f_qmv),
    .md_fc_slot_done(md_f_slot_done),
    .md_fc_c_done   (md_f_c_done),
    .md_fc_luma     (md_f_luma),
    .md_fc_chroma   (md_f_chroma),
    .md_fc_in_done  (md_f_in_done_q),
    .md_fc_j16      (md_f_j16_q),
    .md_nbr_mq_valid(md_nbr_mq_valid),
    .md_nbr_mq_ready(md_nbr_mq_ready),
    .md_nbr_mq_data (md_nbr_mq_data),
    .md_nbr_mr_valid(md_nbr_mr_valid),
    .md_nbr_mr_ready(md_nbr_mr_ready),
    .md_nbr_mr_data (md_nbr_mr_data),
    .md_fc_dec_valid(md_f_dec_valid),
    .md_fc_dec_skip (md_f_dec_skip),
    .md_fc_dec_win  (md_f_dec_win),
    .md_fc_dec_j    (md_f_dec_j),
    .md_fc_b8_pd    (md_f_b8_pd),
    .md_fc_b8_ref   (md_f_b8_ref),
    .md_fc_b8_mv    (md_f_b8_mv),
    .md_fc_b8_mvd   (md_f_b8_mvd),
    .md_fc_pl_mvd   (md_f_pl_mvd),
    .md_fc_sk_mvd   (md_f_sk_mvd)
  );

  // ---------------------------------------------------------------------------------------
  // F's best as an FV_MDR record, and the push
  // ---------------------------------------------------------------------------------------
  reg     [FV_MDR_W-1:0] md_f_best;
  reg     [ FV_PT_W-1:0] md_f_wpt;
  integer                ks;
  integer                kk;

  always @* begin
    md_f_best                                 = {FV_MDR_W{1'b0}};
    md_f_wpt                                  = {FV_PT_W{1'b0}};
    ks                                        = 0;
    kk                                        = 0;
    md_f_best[FV_MDR_MBH_LSB+:FV_MDR_MBH_W]   = md_f_mbh;
    md_f_best[FV_MDR_I16M_LSB+:FV_MDR_I16M_W] = md_f_m16_q;
    md_f_best[FV_MDR_CIM_LSB+:FV_MDR_CIM_W]   = md_f_cim_q;
    md_f_best[FV_MDR_MBK_LSB+:FV_MDR_MBK_W]   = FV_MBK_I16;
    case (md_f_dec_win)
      WIN_SKIP, WIN_DIR: begin
        ks = 0;
        md_f_best[FV_MDR_MBK_LSB+:FV_MDR_MBK_W] = md_f_isp ? FV_MBK_P_SKIP :
            (md_f_dec_win == WIN_SKIP) ? FV_MBK_B_SKIP : FV_MBK_B_DIRECT;
        md_f_best[FV_MDR_PT_LSB+:FV_MDR_PT_W] = FV_PT_16X16;
        md_f_best[FV_MDR_REF_LSB+:8*RW] = md_f_qref[0+:8*RW];
        md_f_best[FV_MDR_MV_LSB+:8*MW] = md_f_qmv[0+:8*MW];
        if (md_f_isp) begin
          md_f_best[FV_MDR_MVD_LSB+:FV_MVD2_W] = md_f_sk_mvd;
        end
      end
      WIN_T0, WIN_T1: begin
        ks                                      = (md_f_dec_win == WIN_T0) ? 1 : 2;
        md_f_wpt                                = md_f_spt[ks*FV_PT_W+:FV_PT_W];
        md_f_best[FV_MDR_MBK_LSB+:FV_MDR_MBK_W] = md_f_isp ? FV_MBK_P_INTER : FV_MBK_B_INTER;
        md_f_best[FV_MDR_PT_LSB+:FV_MDR_PT_W]   = md_f_wpt;
        if (md_f_isb && (md_f_wpt == FV_PT_8X8)) begin
          md_f_best[FV_MDR_PD_LSB+:4*FV_PD_W]    = md_f_b8_pd;
          md_f_best[FV_MDR_REF_LSB+:8*RW]        = md_f_b8_ref;
          md_f_best[FV_MDR_MV_LSB+:8*MW]         = md_f_b8_mv;
          md_f_best[FV_MDR_MVD_LSB+:8*FV_MVD2_W] = md_f_b8_mvd;
        end else begin
          for (kk = 0; kk < 4; kk = kk + 1) begin
            if ((kk == 0) || (md_f_wpt == FV_PT_8X8) || ((kk == 1) && (md_f_wpt != FV_PT_16X16)))
            begin
              md_f_best[FV_MDR_PD_LSB+kk*FV_PD_W+:FV_PD_W] = md_f_spd[(4*ks+kk)*FV_PD_W+:FV_PD_W];
            end
          end
          md_f_best[FV_MDR_REF_LSB+:8*RW]        = md_f_qref[ks*8*RW+:8*RW];
          md_f_best[FV_MDR_MV_LSB+:8*MW]         = md_f_qmv[ks*8*MW+:8*MW];
          md_f_best[FV_MDR_MVD_LSB+:8*FV_MVD2_W] = md_f_pl_mvd[(ks-1)*8*FV_MVD2_W+:8*FV_MVD2_W];
        end
      end
      default: begin
        md_f_best[FV_MDR_MBK_LSB+:FV_MDR_MBK_W] = FV_MBK_I16;
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_l_push_valid <= 1'b0;
    end else begin
      if (md_f_dec_valid) begin
        md_l_push_valid <= 1'b1;
      end else if (md_l_push_ready) begin
        md_l_push_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (md_f_dec_valid) begin
      md_l_push_best <= md_f_best;
      md_l_push_bj   <= md_f_dec_j;
      md_l_push_skip <= md_f_dec_skip;
    end
  end

  // Loop start and context: fv_md_fin holds the MB (and, once present, its context) until the
  // result's push, which comes after the loop has taken the context (F starts only after the
  // loop start and takes longer than the loop's five cycles to its context)
  assign md_l_st_valid = md_f_lst_fire;
  assign md_l_st_half  = md_f_fh_q;
  assign md_l_st_mbh   = md_f_mbh;
  // The context goes to the loop from the response itself in the cycle fv_md_fin takes it
  // (a loop waiting in its cycle 5 takes it there), else from fv_md_fin's registers
  wire [FV_NCR_W-1:0] md_f_lctx = md_f_cr_take ? md_nbr_cr_data : md_f_ctx;
  assign md_l_ctx_valid = md_f_mbv || md_f_cr_take;
  assign md_l_ctx_i4a   = md_f_lctx[FV_NCR_I4A_LSB+:16];
  assign md_l_ctx_i4b   = md_f_lctx[FV_NCR_I4B_LSB+:16];
  assign md_l_ctx_top   = md_f_lctx[FV_NCR_TOP_LSB+:128];
  assign md_l_ctx_trt   = md_f_lctx[FV_NCR_TRT_LSB+:32];
  assign md_l_ctx_tly   = md_f_lctx[FV_NCR_TLY_LSB+:8];
  assign md_l_ctx_lft   = md_f_lctx[FV_NCR_LFT_LSB+:128];

  wire unused_f = |{md_f_rc_each, md_f_ftab_e, md_f_ctx, md_f_lctx, md_f_hdr, md_f_mbh, md_f_duse};

endmodule
