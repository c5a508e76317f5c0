// fv_md_fcost: costs and decision of mode decision's F sub-stage (doc/md.rst, F: candidates,
//   SATD of the inter candidates, Skip test, Rates and MVPs, F's best).
// Function: fv_md_satd takes each slot that needs a cost (slots 1 and 2; slot 0 in B frames)
//   once its prediction is complete, lowest slot first; fv_md_skip tests slot 0 once its luma
//   and chroma are complete; fv_md_mvp takes the MVP jobs in the order slot 1, slot 2, P_Skip
//   (slot 0 of a P frame), each once its inputs are known (a B_8x8 slot after its SATD and
//   slot 0's); fv_md_rate costs each plain slot after its MVPs and SATD; J(direct) = SATD16 of
//   slot 0 + LR(QP, 1). When every cost is in, fv_md_dec decides without Intra4x4.
// Latency: MB dependent; the decision event 2 cycles after the last cost.
// Handshakes: md_fc_start pulse, md_fc_mot level from the slots' start, md_fc_clear ends the MB;
//   md_nbr_mq/mr streams through fv_md_mvp; md_fc_dec_valid one event per MB with its fields
//   held until md_fc_clear.
// Reset: rst_n resets every flag and valid; cost and motion registers use enables.
module fv_md_fcost #(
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
  md_fc_start,
  md_fc_mot,
  md_fc_clear,
  md_fc_mbh,
  md_fc_cqpo,
  md_fc_ctx,
  md_fc_src,
  md_fc_svalid,
  md_fc_spt,
  md_fc_spd,
  md_fc_smv,
  md_fc_qref,
  md_fc_qmv,
  md_fc_slot_done,
  md_fc_c_done,
  md_fc_luma,
  md_fc_chroma,
  md_fc_in_done,
  md_fc_j16,
  md_nbr_mq_valid,
  md_nbr_mq_ready,
  md_nbr_mq_data,
  md_nbr_mr_valid,
  md_nbr_mr_ready,
  md_nbr_mr_data,
  md_fc_dec_valid,
  md_fc_dec_skip,
  md_fc_dec_win,
  md_fc_dec_j,
  md_fc_b8_pd,
  md_fc_b8_ref,
  md_fc_b8_mv,
  md_fc_b8_mvd,
  md_fc_pl_mvd,
  md_fc_sk_mvd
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
  localparam integer DW = FV_MVD2_W;
  localparam [2:0] WIN_SKIP = 3'd0;  // fv_md_dec winner code of the skip kinds

  // Clock and reset
  input wire clk;  // clock
  input wire rst_n;  // reset, active low, asynchronous
  // MB
  input wire md_fc_start;  // MB start (one cycle)
  input wire md_fc_mot;  // slots known (from their start until the MB ends)
  input wire md_fc_clear;  // MB pushed to L (one cycle)
  input wire [FV_MBH_W-1:0] md_fc_mbh;  // MB header
  input wire [4:0] md_fc_cqpo;  // chroma_qp_index_offset
  input wire [FV_NCR_W-1:0] md_fc_ctx;  // FV_NCR
  input wire [FV_SRCW_N*FV_BUF_W-1:0] md_fc_src;  // source, FV_SRCW
  // Slots (fv_md_fmot)
  input wire [2:0] md_fc_svalid;  // slot s is a candidate
  input wire [3*FV_PT_W-1:0] md_fc_spt;  // PT of slot s
  input wire [3*4*FV_PD_W-1:0] md_fc_spd;  // PD of slot s, partition k
  input wire [3*8*MW-1:0] md_fc_smv;  // MV of slot s, element 2k + l
  input wire [3*8*RW-1:0] md_fc_qref;  // REF of slot s, element 2q + l
  input wire [3*8*MW-1:0] md_fc_qmv;  // MV of slot s, element 2q + l
  // Predictions
  input wire [2:0] md_fc_slot_done;  // slot s's luma prediction complete
  input wire md_fc_c_done;  // slot 0's chroma prediction complete
  input wire [3*16*128-1:0] md_fc_luma;  // slot s, row j at [128 (16 s + j)]
  input wire [8*128-1:0] md_fc_chroma;  // FV_SRCW words 16..23 of slot 0
  // Intra
  input wire md_fc_in_done;  // J_I16 present
  input wire [CW-1:0] md_fc_j16;  // J_I16
  // MVP query and response
  output wire md_nbr_mq_valid;
  input wire md_nbr_mq_ready;
  output wire [FV_NMQ_W-1:0] md_nbr_mq_data;
  input wire md_nbr_mr_valid;
  output wire md_nbr_mr_ready;
  input wire [FV_NMR_W-1:0] md_nbr_mr_data;
  // Decision and the motion it needs
  output wire md_fc_dec_valid;  // decision (one cycle)
  output wire md_fc_dec_skip;  // the skip kind won
  output wire [2:0] md_fc_dec_win;  // MD_WIN_* code
  output wire [CW-1:0] md_fc_dec_j;  // its J
  output reg [4*FV_PD_W-1:0] md_fc_b8_pd;  // B_8x8 slot: chosen PD per quadrant
  output reg [8*RW-1:0] md_fc_b8_ref;  // chosen REF
  output reg [8*MW-1:0] md_fc_b8_mv;  // chosen MV
  output reg [8*DW-1:0] md_fc_b8_mvd;  // mvd
  output reg [2*8*DW-1:0] md_fc_pl_mvd;  // plain slot s (1, 2): mvd at [(s - 1) 8 DW]
  output reg [DW-1:0] md_fc_sk_mvd;  // P_Skip: SKMV - MVP16

  generate
    if ((FV_CFG_ERR != 0) || ((CFG_FME_EN != 0) && (CFG_FME_EN != 1)) || (CW != 20) ||
        (DW != 30) || (MW != 28)) begin : g_bad_cfg
      $error("fv_md_fcost: configuration parameters out of range");
    end
  endgenerate

  wire [FV_FTYPE_W-1:0] md_fc_ft = md_fc_mbh[FV_MBH_FT_LSB+:FV_MBH_FT_W];
  wire [   FV_QP_W-1:0] md_fc_qp = md_fc_mbh[FV_MBH_QP_LSB+:FV_MBH_QP_W];
  wire                  md_fc_isb = (md_fc_ft == FV_FTYPE_B);
  wire                  md_fc_isp = (md_fc_ft == FV_FTYPE_P);
  wire [           2:0] md_fc_b8;  // slot s is a B_8x8 type

  // Per-slot views of the slot buses
  wire [   FV_PT_W-1:0] md_fc_spt_a                                      [0:2];
  wire [ 4*FV_PD_W-1:0] md_fc_spd_a                                      [0:2];
  wire [      8*MW-1:0] md_fc_smv_a                                      [0:2];
  wire [      8*RW-1:0] md_fc_qref_a                                     [0:2];
  wire [      8*MW-1:0] md_fc_qmv_a                                      [0:2];
  wire [    16*128-1:0] md_fc_luma_a                                     [0:2];
  genvar gs;
  generate
    for (gs = 0; gs < 3; gs = gs + 1) begin : g_slot
      assign md_fc_spt_a[gs]  = md_fc_spt[gs*FV_PT_W+:FV_PT_W];
      assign md_fc_spd_a[gs]  = md_fc_spd[gs*4*FV_PD_W+:4*FV_PD_W];
      assign md_fc_smv_a[gs]  = md_fc_smv[gs*8*MW+:8*MW];
      assign md_fc_qref_a[gs] = md_fc_qref[gs*8*RW+:8*RW];
      assign md_fc_qmv_a[gs]  = md_fc_qmv[gs*8*MW+:8*MW];
      assign md_fc_luma_a[gs] = md_fc_luma[gs*16*128+:16*128];
    end
  endgenerate
  assign md_fc_b8[0] = 1'b0;
  assign md_fc_b8[1] = md_fc_isb && (md_fc_spt[1*FV_PT_W+:FV_PT_W] == FV_PT_8X8);
  assign md_fc_b8[2] = md_fc_isb && (md_fc_spt[2*FV_PT_W+:FV_PT_W] == FV_PT_8X8);

  // ---------------------------------------------------------------------------------------
  // LR(QP, 1) for J(direct)
  // ---------------------------------------------------------------------------------------
  wire          md_fc_lr1_v;
  wire [CW-1:0] md_fc_lr1;
  reg  [CW-1:0] md_fc_lr1_q;
  fv_md_lr #(
    .R_W   (9),
    .COST_W(CW)
  ) u_lr1 (
    .clk            (clk),
    .rst_n          (rst_n),
    .md_lr_in_valid (md_fc_start),
    .md_lr_in_qp    (md_fc_qp),
    .md_lr_in_bits  (9'd1),
    .md_lr_out_valid(md_fc_lr1_v),
    .md_lr_out_cost (md_fc_lr1)
  );
  always @(posedge clk) begin
    if (md_fc_lr1_v) begin
      md_fc_lr1_q <= md_fc_lr1;
    end
  end

  // ---------------------------------------------------------------------------------------
  // SATD of the slots
  // ---------------------------------------------------------------------------------------
  reg [2:0] md_fc_sa_st_q;  // SATD started
  reg [2:0] md_fc_sa_dn_q;  // SATD done
  reg [1:0] md_fc_sa_sel_q;  // slot on the SATD unit
  reg [4*CW-1:0] md_fc_sq_q[0:2];  // SATD8 per quadrant
  reg [CW-1:0] md_fc_smb_q[0:2];  // SATD16
  wire [2:0] md_fc_sa_need = md_fc_svalid & {1'b1, 1'b1, md_fc_isb};
  wire [2:0] md_fc_sa_cand = {3{md_fc_mot}} & md_fc_sa_need & ~md_fc_sa_st_q & md_fc_slot_done;
  wire [1:0] md_fc_sa_pick = md_fc_sa_cand[0] ? 2'd0 : md_fc_sa_cand[1] ? 2'd1 : 2'd2;
  wire md_fc_sa_ready;
  wire md_fc_sa_fire = (md_fc_sa_cand != 3'b000) && md_fc_sa_ready;
  wire md_fc_sa_dv;
  wire [4*20-1:0] md_fc_sa_q;
  wire [19:0] md_fc_sa_mb;
  wire [1:0] md_fc_sa_sb;
  wire [2*20-1:0] md_fc_sa_h;  // partition sums, not used: every type's SATD is SATD16
  wire [2*20-1:0] md_fc_sa_v;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_fc_sa_st_q <= 3'b000;
      md_fc_sa_dn_q <= 3'b000;
    end else if (md_fc_clear) begin
      md_fc_sa_st_q <= 3'b000;
      md_fc_sa_dn_q <= 3'b000;
    end else begin
      if (md_fc_sa_fire) begin
        md_fc_sa_st_q[md_fc_sa_pick] <= 1'b1;
      end
      if (md_fc_sa_dv) begin
        md_fc_sa_dn_q[md_fc_sa_sb] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (md_fc_sa_fire) begin
      md_fc_sa_sel_q <= md_fc_sa_pick;
    end
    if (md_fc_sa_dv) begin
      md_fc_sq_q[md_fc_sa_sb]  <= md_fc_sa_q;
      md_fc_smb_q[md_fc_sa_sb] <= md_fc_sa_mb;
    end
  end

  fv_md_satd #(
    .SB_W(2)
  ) u_satd (
    .clk              (clk),
    .rst_n            (rst_n),
    .md_sa_start_valid(md_fc_sa_cand != 3'b000),
    .md_sa_start_ready(md_fc_sa_ready),
    .md_sa_start_sb   (md_fc_sa_pick),
    .md_sa_src        (md_fc_src[0+:16*128]),
    .md_sa_pred       (md_fc_luma_a[md_fc_sa_sel_q]),
    .md_sa_done_valid (md_fc_sa_dv),
    .md_sa_done_q     (md_fc_sa_q),
    .md_sa_done_mb    (md_fc_sa_mb),
    .md_sa_done_h     (md_fc_sa_h),
    .md_sa_done_v     (md_fc_sa_v),
    .md_sa_done_sb    (md_fc_sa_sb)
  );

  // J(direct) = SATD16(slot 0) + LR(QP, 1), saturating, registered at slot 0's SATD
  reg           md_fc_jd_dn_q;
  reg  [CW-1:0] md_fc_jd_q;
  wire [  CW:0] md_fc_jd_sum = {1'b0, md_fc_sa_mb} + {1'b0, md_fc_lr1_q};
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_fc_jd_dn_q <= 1'b0;
    end else if (md_fc_clear) begin
      md_fc_jd_dn_q <= 1'b0;
    end else if (md_fc_sa_dv && (md_fc_sa_sb == 2'd0)) begin
      md_fc_jd_dn_q <= 1'b1;
    end
  end
  always @(posedge clk) begin
    if (md_fc_sa_dv && (md_fc_sa_sb == 2'd0)) begin
      md_fc_jd_q <= md_fc_jd_sum[CW] ? FV_COST_MAX : md_fc_jd_sum[CW-1:0];
    end
  end

  // ---------------------------------------------------------------------------------------
  // Skip test of slot 0
  // ---------------------------------------------------------------------------------------
  reg md_fc_sk_st_q;
  reg md_fc_sk_dn_q;
  reg md_fc_sk_pass_q;
  wire md_fc_sk_ready;
  wire md_fc_sk_cand = md_fc_mot && md_fc_svalid[0] && !md_fc_sk_st_q && md_fc_slot_done[0] &&
      md_fc_c_done;
  wire md_fc_sk_dv;
  wire md_fc_sk_pass;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_fc_sk_st_q <= 1'b0;
      md_fc_sk_dn_q <= 1'b0;
    end else if (md_fc_clear) begin
      md_fc_sk_st_q <= 1'b0;
      md_fc_sk_dn_q <= 1'b0;
    end else begin
      if (md_fc_sk_cand && md_fc_sk_ready) begin
        md_fc_sk_st_q <= 1'b1;
      end
      if (md_fc_sk_dv) begin
        md_fc_sk_dn_q <= 1'b1;
      end
    end
  end
  always @(posedge clk) begin
    if (md_fc_sk_dv) begin
      md_fc_sk_pass_q <= md_fc_sk_pass;
    end
  end

  fv_md_skip u_skip (
    .clk              (clk),
    .rst_n            (rst_n),
    .md_sk_start_valid(md_fc_sk_cand),
    .md_sk_start_ready(md_fc_sk_ready),
    .md_sk_start_qp   (md_fc_qp),
    .md_sk_start_cqpo (md_fc_cqpo),
    .md_sk_src        (md_fc_src),
    .md_sk_pred       ({md_fc_chroma, md_fc_luma[0+:16*128]}),
    .md_sk_done_valid (md_fc_sk_dv),
    .md_sk_done_pass  (md_fc_sk_pass)
  );

  // ---------------------------------------------------------------------------------------
  // MVP jobs: slot 1, slot 2, then P_Skip's 16x16 query (slot 0 of a P frame)
  // ---------------------------------------------------------------------------------------
  reg [2:0] md_fc_mv_st_q;
  reg [2:0] md_fc_mv_dn_q;
  reg [1:0] md_fc_mv_cur_q;
  reg [8*MW-1:0] md_fc_mvp_q[1:2];
  wire [2:0] md_fc_mv_need = md_fc_svalid & {1'b1, 1'b1, md_fc_isp};
  wire md_fc_b8_in = md_fc_sa_dn_q[0] || !md_fc_svalid[0];
  wire [        2:0] md_fc_mv_rdy = {3{md_fc_mot}} & md_fc_mv_need & ~md_fc_mv_st_q &
      (~md_fc_b8 | ({3{md_fc_b8_in}} & md_fc_sa_dn_q));
  wire [1:0] md_fc_mv_pick = md_fc_mv_rdy[1] ? 2'd1 : md_fc_mv_rdy[2] ? 2'd2 : 2'd0;
  wire md_fc_mv_ready;
  wire md_fc_mv_fire = (md_fc_mv_rdy != 3'b000) && md_fc_mv_ready;
  wire md_fc_mv_rv;
  wire [8*MW-1:0] md_fc_mv_rmvp;
  wire [4*FV_PD_W-1:0] md_fc_mv_rpd;
  wire [8*RW-1:0] md_fc_mv_rref;
  wire [8*MW-1:0] md_fc_mv_rmv;
  wire [8*DW-1:0] md_fc_mv_rmvd;
  wire [CW-1:0] md_fc_mv_rcost;
  reg md_fc_b8j_dn_q;  // J_B8x8 present
  reg [CW-1:0] md_fc_b8j_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_fc_mv_st_q  <= 3'b000;
      md_fc_mv_dn_q  <= 3'b000;
      md_fc_b8j_dn_q <= 1'b0;
    end else if (md_fc_clear) begin
      md_fc_mv_st_q  <= 3'b000;
      md_fc_mv_dn_q  <= 3'b000;
      md_fc_b8j_dn_q <= 1'b0;
    end else begin
      if (md_fc_mv_fire) begin
        md_fc_mv_st_q[md_fc_mv_pick] <= 1'b1;
      end
      if (md_fc_mv_rv) begin
        md_fc_mv_dn_q[md_fc_mv_cur_q] <= 1'b1;
        if (md_fc_b8[md_fc_mv_cur_q]) begin
          md_fc_b8j_dn_q <= 1'b1;
        end
      end
    end
  end

  // P_Skip mvd: 15-bit differences of the sign-extended components
  wire [MW-1:0] md_fc_skmv = md_fc_ctx[FV_NCR_SKMV_LSB+:MW];
  wire [FV_MVD_W-1:0] md_fc_skdx = {md_fc_skmv[FV_MV_W-1], md_fc_skmv[FV_MV_W-1:0]} -
      {md_fc_mv_rmvp[FV_MV_W-1], md_fc_mv_rmvp[FV_MV_W-1:0]};
  wire [FV_MVD_W-1:0] md_fc_skdy = {md_fc_skmv[MW-1], md_fc_skmv[MW-1:FV_MV_W]} -
      {md_fc_mv_rmvp[MW-1], md_fc_mv_rmvp[MW-1:FV_MV_W]};

  always @(posedge clk) begin
    if (md_fc_mv_fire) begin
      md_fc_mv_cur_q <= md_fc_mv_pick;
    end
    if (md_fc_mv_rv) begin
      if (md_fc_mv_cur_q == 2'd0) begin
        md_fc_sk_mvd <= {md_fc_skdy, md_fc_skdx};
      end else if (md_fc_b8[md_fc_mv_cur_q]) begin
        md_fc_b8_pd  <= md_fc_mv_rpd;
        md_fc_b8_ref <= md_fc_mv_rref;
        md_fc_b8_mv  <= md_fc_mv_rmv;
        md_fc_b8_mvd <= md_fc_mv_rmvd;
        md_fc_b8j_q  <= md_fc_mv_rcost;
      end else begin
        md_fc_mvp_q[md_fc_mv_cur_q] <= md_fc_mv_rmvp;
      end
    end
  end

  fv_md_mvp #(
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
  ) u_mvp (
    .clk              (clk),
    .rst_n            (rst_n),
    .md_mvp_job_valid (md_fc_mv_rdy != 3'b000),
    .md_mvp_job_ready (md_fc_mv_ready),
    .md_mvp_job_b8    (md_fc_b8[md_fc_mv_pick]),
    .md_mvp_job_mbh   (md_fc_mbh),
    .md_mvp_job_pt    (md_fc_spt_a[md_fc_mv_pick]),
    .md_mvp_job_pd    (md_fc_spd_a[md_fc_mv_pick]),
    .md_mvp_job_ref   (md_fc_qref_a[md_fc_mv_pick]),
    .md_mvp_job_mv    (md_fc_qmv_a[md_fc_mv_pick]),
    .md_mvp_job_duse  (md_fc_svalid[0]),
    .md_mvp_job_dref  (md_fc_ctx[FV_NCR_DREF_LSB+:2*RW]),
    .md_mvp_job_dmv   (md_fc_ctx[FV_NCR_DMV_LSB+:8*MW]),
    .md_mvp_job_satd_s(md_fc_sq_q[md_fc_mv_pick]),
    .md_mvp_job_satd_d(md_fc_sq_q[0]),
    .md_nbr_mq_valid  (md_nbr_mq_valid),
    .md_nbr_mq_ready  (md_nbr_mq_ready),
    .md_nbr_mq_data   (md_nbr_mq_data),
    .md_nbr_mr_valid  (md_nbr_mr_valid),
    .md_nbr_mr_ready  (md_nbr_mr_ready),
    .md_nbr_mr_data   (md_nbr_mr_data),
    .md_mvp_res_valid (md_fc_mv_rv),
    .md_mvp_res_mvp   (md_fc_mv_rmvp),
    .md_mvp_res_pd    (md_fc_mv_rpd),
    .md_mvp_res_ref   (md_fc_mv_rref),
    .md_mvp_res_mv    (md_fc_mv_rmv),
    .md_mvp_res_mvd   (md_fc_mv_rmvd),
    .md_mvp_res_cost  (md_fc_mv_rcost)
  );

  // ---------------------------------------------------------------------------------------
  // Rates of the plain slots
  // ---------------------------------------------------------------------------------------
  reg [2:1] md_fc_rt_st_q;
  reg [2:1] md_fc_j_dn_q;  // J of slot s present (plain or B_8x8)
  reg [CW-1:0] md_fc_j_q[1:2];
  wire [   2:1] md_fc_rt_rdy = md_fc_mv_dn_q[2:1] & ~md_fc_b8[2:1] & md_fc_sa_dn_q[2:1] &
      ~md_fc_rt_st_q;
  wire md_fc_rt_pick = !md_fc_rt_rdy[1];  // 0: slot 1, 1: slot 2
  wire md_fc_rt_in = (md_fc_rt_rdy != 2'b00);
  wire md_fc_rt_ov;
  wire [8*30-1:0] md_fc_rt_mvd;
  wire [4*8-1:0] md_fc_rt_pbits;
  wire [9:0] md_fc_rt_rate;
  wire [19:0] md_fc_rt_cost;
  wire md_fc_rt_osb;
  wire [1:0] md_fc_rt_slot = md_fc_rt_pick ? 2'd2 : 2'd1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_fc_rt_st_q <= 2'b00;
      md_fc_j_dn_q  <= 2'b00;
    end else if (md_fc_clear) begin
      md_fc_rt_st_q <= 2'b00;
      md_fc_j_dn_q  <= 2'b00;
    end else begin
      if (md_fc_rt_in) begin
        md_fc_rt_st_q[md_fc_rt_slot] <= 1'b1;
      end
      if (md_fc_rt_ov) begin
        md_fc_j_dn_q[md_fc_rt_osb ? 2 : 1] <= 1'b1;
      end
      if (md_fc_mv_rv && md_fc_b8[md_fc_mv_cur_q]) begin
        md_fc_j_dn_q[md_fc_mv_cur_q] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (md_fc_rt_ov) begin
      md_fc_j_q[md_fc_rt_osb ? 2 : 1]                 <= md_fc_rt_cost;
      md_fc_pl_mvd[(md_fc_rt_osb ? 8 * DW : 0)+:8*DW] <= md_fc_rt_mvd;
    end
    if (md_fc_mv_rv && md_fc_b8[md_fc_mv_cur_q]) begin
      md_fc_j_q[md_fc_mv_cur_q] <= md_fc_mv_rcost;
    end
  end

  fv_md_rate #(
    .SB_W(1)
  ) u_rate (
    .clk            (clk),
    .rst_n          (rst_n),
    .md_rt_in_valid (md_fc_rt_in),
    .md_rt_in_ft    (md_fc_ft),
    .md_rt_in_pt    (md_fc_spt_a[md_fc_rt_slot]),
    .md_rt_in_pd    (md_fc_spd_a[md_fc_rt_slot]),
    .md_rt_in_mv    (md_fc_smv_a[md_fc_rt_slot]),
    .md_rt_in_mvp   (md_fc_mvp_q[md_fc_rt_slot]),
    .md_rt_in_qp    (md_fc_qp),
    .md_rt_in_satd  (md_fc_smb_q[md_fc_rt_slot]),
    .md_rt_in_sb    (md_fc_rt_pick),
    .md_rt_out_valid(md_fc_rt_ov),
    .md_rt_out_mvd  (md_fc_rt_mvd),
    .md_rt_out_pbits(md_fc_rt_pbits),
    .md_rt_out_rate (md_fc_rt_rate),
    .md_rt_out_cost (md_fc_rt_cost),
    .md_rt_out_sb   (md_fc_rt_osb)
  );

  // ---------------------------------------------------------------------------------------
  // Decision once every cost is present
  // ---------------------------------------------------------------------------------------
  reg md_fc_dc_st_q;
  wire md_fc_dc_go = md_fc_mot && md_fc_in_done && !md_fc_dc_st_q &&
      (!md_fc_svalid[0] || md_fc_sk_dn_q) &&
      (!md_fc_svalid[1] || md_fc_j_dn_q[1]) && (!md_fc_svalid[2] || md_fc_j_dn_q[2]) &&
      (!(md_fc_isp && md_fc_svalid[0]) || md_fc_mv_dn_q[0]) &&
      (!(md_fc_isb && md_fc_svalid[0]) || md_fc_jd_dn_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_fc_dc_st_q <= 1'b0;
    end else if (md_fc_clear) begin
      md_fc_dc_st_q <= 1'b0;
    end else if (md_fc_dc_go) begin
      md_fc_dc_st_q <= 1'b1;
    end
  end

  fv_md_dec u_dec (
    .clk            (clk),
    .rst_n          (rst_n),
    .md_dc_in_valid (md_fc_dc_go),
    .md_dc_in_ft    (md_fc_ft),
    .md_dc_in_skip  (md_fc_svalid[0] && md_fc_sk_pass_q),
    .md_dc_in_dir_v (md_fc_isb && md_fc_svalid[0]),
    .md_dc_in_dir_j (md_fc_jd_q),
    .md_dc_in_t0_v  (md_fc_svalid[1]),
    .md_dc_in_t0_pt (md_fc_spt[1*FV_PT_W+:FV_PT_W]),
    .md_dc_in_t0_j  (md_fc_j_q[1]),
    .md_dc_in_t1_v  (md_fc_svalid[2]),
    .md_dc_in_t1_pt (md_fc_spt[2*FV_PT_W+:FV_PT_W]),
    .md_dc_in_t1_j  (md_fc_j_q[2]),
    .md_dc_in_i16_j (md_fc_j16),
    .md_dc_in_i4_v  (1'b0),
    .md_dc_in_i4_j  ({CW{1'b0}}),
    .md_dc_out_valid(md_fc_dec_valid),
    .md_dc_out_win  (md_fc_dec_win),
    .md_dc_out_j    (md_fc_dec_j)
  );

  assign md_fc_dec_skip = (md_fc_dec_win == WIN_SKIP);

  wire unused_fc = |{
    md_fc_sa_h,
    md_fc_sa_v,
    md_fc_rt_pbits,
    md_fc_rt_rate,
    md_fc_b8j_dn_q,
    md_fc_b8j_q,
    md_fc_ctx,
    md_fc_mbh,
    md_fc_smb_q[0],
    md_fc_sq_q[1],
    md_fc_sq_q[2]
  };

endmodule
