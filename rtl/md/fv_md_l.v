// fv_md_l: the L sub-stage of mode decision (doc/md.rst, F to L handoff, L: Intra4x4 loop,
//   L: decision and outputs): the loop-start port and the two-entry result FIFO from F, two
//   decision slots, the Intra4x4 loop (fv_md_i4loop), the final comparison J_I4 < BJ and the
//   output stage (fv_md_out: md to tq writes, FV_MDR, FV_NWM, Intra4x4 prediction buffer).
// Function: F starts an MB (FLB half, MBH, context) only while L can take it: the next
//   decision slot and its I4B half free and the loop free; the loop starts in that cycle, for
//   every MB. F's result (best, BJ, SKIP) goes to the oldest slot without one. The source copy
//   is handed to fv_md_out in slot order when that stage owns a write half. The loop's block
//   events write the I4B half of the oldest slot with a loop pending. The decision of the
//   oldest slot goes to fv_md_out once its copy was handed over, its loop is done and its
//   result is in: SKIP, else Intra4x4 when J_I4 < BJ, else F's best. Loop FLB reads first.
// Latency: loop start in the start cycle; loop done 188 cycles later; decision in the cycle
//   after the later of the loop and the result. One MB every 181 cycles.
// Handshakes: md_l_st (ready from L's registers; F holds no valid without ready), md_l_push,
//   md_tq_hdr, md_nbr_wm are valid/ready streams (push ready from FIFO state); md_l_flb_rel
//   pulses once per MB when its FLB half is no longer read; FLB data one cycle after the read.
// Reset: rst_n resets the FIFO, the slot and pointer state, the loop and fv_md_out.
module fv_md_l #(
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
  md_l_flb_rd_en,
  md_l_flb_rd_addr,
  md_l_flb_rd_data,
  md_l_flb_rel,
  md_tq_wr_en,
  md_tq_wr_half,
  md_tq_wr_addr,
  md_tq_wr_data,
  md_tq_hdr_valid,
  md_tq_hdr_ready,
  md_tq_hdr_data,
  md_tq_rel,
  md_nbr_wm_valid,
  md_nbr_wm_ready,
  md_nbr_wm_data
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

  localparam integer MD_FLB_AW = 7;  // FLB address {half, word}
  localparam integer MD_PIX_W = 8;  // luma sample
  localparam integer MD_I4M_N = 16;  // Intra4x4 blocks
  localparam integer MD_CTX_MODES_W = 4 * FV_I4M_W;  // I4A or I4B of the context
  localparam integer MD_TOP_W = 16 * MD_PIX_W;  // TOP and LFT
  localparam integer MD_TRT_W = 4 * MD_PIX_W;  // TRT
  // Prediction kinds of fv_md_out
  localparam integer MD_PRED_W = 2;
  localparam [MD_PRED_W-1:0] MD_PRED_NONE = 2'd0;
  localparam [MD_PRED_W-1:0] MD_PRED_I16 = 2'd1;
  localparam [MD_PRED_W-1:0] MD_PRED_I4 = 2'd2;
  // Loop-start record: {MBH, FLB half}
  localparam integer FLS_HALF_LSB = 0;
  localparam integer FLS_MBH_LSB = FLS_HALF_LSB + 1;
  localparam integer MD_FLS_W = FLS_MBH_LSB + FV_MBH_W;
  // Result record: {BJ, BEST (FV_MDR), SKIP}
  localparam integer FLR_SKIP_LSB = 0;
  localparam integer FLR_BEST_LSB = FLR_SKIP_LSB + 1;
  localparam integer FLR_BJ_LSB = FLR_BEST_LSB + FV_MDR_W;
  localparam integer MD_FLR_W = FLR_BJ_LSB + FV_COST_W;

  // Clock and reset
  input wire clk;  // clock
  input wire rst_n;  // reset, active low, asynchronous
  // F to L loop start (doc/md.rst, F to L handoff)
  input wire md_l_st_valid;  // F starts an MB
  output wire md_l_st_ready;  // slot, I4B half and loop free
  input wire md_l_st_half;  // FLB half of the MB
  input wire [FV_MBH_W-1:0] md_l_st_mbh;  // MB header (QP, FT, AVL for the loop)
  // Context of the MB in F (the MB whose loop started last), valid from its response on
  input wire md_l_ctx_valid;  // context present
  input wire [MD_CTX_MODES_W-1:0] md_l_ctx_i4a;  // I4A of the context
  input wire [MD_CTX_MODES_W-1:0] md_l_ctx_i4b;  // I4B of the context
  input wire [MD_TOP_W-1:0] md_l_ctx_top;  // TOP
  input wire [MD_TRT_W-1:0] md_l_ctx_trt;  // TRT
  input wire [MD_PIX_W-1:0] md_l_ctx_tly;  // TLY
  input wire [MD_TOP_W-1:0] md_l_ctx_lft;  // LFT
  // F to L result
  input wire md_l_push_valid;  // F has finished an MB
  output wire md_l_push_ready;  // result FIFO has room
  input wire md_l_push_skip;  // 1: skip test passed, the loop result is not used
  input wire [FV_MDR_W-1:0] md_l_push_best;  // F's best as FV_MDR (I16M, CIM: chosen modes)
  input wire [FV_COST_W-1:0] md_l_push_bj;  // cost of F's best
  // FLB read port (source rows for the loop, copies for fv_md_out)
  output wire md_l_flb_rd_en;  // read strobe
  output wire [MD_FLB_AW-1:0] md_l_flb_rd_addr;  // {half, word}
  input wire [FV_BUF_W-1:0] md_l_flb_rd_data;  // word, one cycle after the read
  output wire md_l_flb_rel;  // the oldest MB's FLB half is free (one cycle)
  // md to tq handoff
  output wire md_tq_wr_en;  // buffer write strobe
  output wire md_tq_wr_half;  // half written
  output wire [FV_MDB_AW-1:0] md_tq_wr_addr;  // word in the half
  output wire [FV_BUF_W-1:0] md_tq_wr_data;  // word data
  output wire md_tq_hdr_valid;  // header offered
  input wire md_tq_hdr_ready;  // tq takes the header
  output wire [FV_MDR_W-1:0] md_tq_hdr_data;  // FV_MDR
  input wire md_tq_rel;  // tq releases its oldest half
  // ME-final write-back
  output wire md_nbr_wm_valid;  // FV_NWM offered
  input wire md_nbr_wm_ready;  // nbr takes it
  output wire [FV_NWM_W-1:0] md_nbr_wm_data;  // FV_NWM

  generate
    if ((FV_CFG_ERR != 0) || ((CFG_FME_EN != 0) && (CFG_FME_EN != 1))) begin : g_bad_cfg
      $error("fv_md_l: configuration parameters out of range");
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // Loop start and result FIFO (two entries, flip-flops)
  // ---------------------------------------------------------------------------------------
  // The loop start is taken directly (no FIFO): F offers it only while md_l_st_ready, which
  // depends on L's registers only, and the loop reads its fields in the same cycle
  wire                md_l_pop;
  wire [MD_FLS_W-1:0] md_l_st_rec = {md_l_st_mbh, md_l_st_half};
  wire [MD_FLS_W-1:0] md_l_q_data = md_l_st_rec;

  wire                md_l_r_valid;
  wire                md_l_rpop;
  wire [MD_FLR_W-1:0] md_l_r_data;
  wire [         1:0] md_l_r_level;
  wire [MD_FLR_W-1:0] md_l_push_rec = {md_l_push_bj, md_l_push_best, md_l_push_skip};

  fv_fifo_sync #(
    .WIDTH  (MD_FLR_W),
    .DEPTH  (2),
    .OUT_REG(0),
    .LEVEL_W(2)
  ) u_flq (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (md_l_push_valid),
    .in_ready (md_l_push_ready),
    .in_data  (md_l_push_rec),
    .out_valid(md_l_r_valid),
    .out_ready(md_l_rpop),
    .out_data (md_l_r_data),
    .level    (md_l_r_level)
  );

  wire md_l_q_half = md_l_q_data[FLS_HALF_LSB];
  wire [FV_MBH_W-1:0] md_l_q_mbh = md_l_q_data[FLS_MBH_LSB+:FV_MBH_W];
  wire md_l_r_skip = md_l_r_data[FLR_SKIP_LSB];
  wire [FV_MDR_W-1:0] md_l_r_best = md_l_r_data[FLR_BEST_LSB+:FV_MDR_W];
  wire [FV_COST_W-1:0] md_l_r_bj = md_l_r_data[FLR_BJ_LSB+:FV_COST_W];

  // ---------------------------------------------------------------------------------------
  // Decision slots: starts into slot md_l_sp_q, results into md_l_bp_q, copies and decisions
  // from md_l_cp_q and md_l_dp_q
  // ---------------------------------------------------------------------------------------
  reg [1:0] md_l_sv_q;  // slot holds an MB
  reg [1:0] md_l_sc_q;  // its source copy was handed to fv_md_out
  reg [1:0] md_l_lp_q;  // its loop is pending (started, not done)
  reg [1:0] md_l_ib_q;  // its I4B half is in use (until fv_md_out releases it)
  reg [1:0] md_l_hb_q;  // its result (F's best) is in
  reg md_l_sp_q;  // next slot to fill
  reg md_l_bp_q;  // next slot to receive a result
  reg md_l_cp_q;  // next slot to copy
  reg md_l_dp_q;  // next slot to decide
  reg md_l_rp_q;  // next I4B half to be released
  reg md_l_sk_q[0:1];  // SKIP
  reg md_l_fh_q[0:1];  // FLB half
  reg [FV_MDR_W-1:0] md_l_best_q[0:1];  // F's best
  reg [FV_COST_W-1:0] md_l_bj_q[0:1];  // its cost
  reg [19:0] md_l_ji4_q[0:1];  // J_I4
  reg md_l_win_q[0:1];  // J_I4 < BJ, valid once both are in
  reg [MD_I4M_N*FV_I4C_W-1:0] md_l_i4c_q[0:1];  // coded modes
  reg [MD_I4M_N*FV_I4M_W-1:0] md_l_i4m_q[0:1];  // chosen modes
  reg [3:0] md_l_stp_q[0:1];  // Intra4x4 block rows whose four blocks are chosen (in I4B)
  reg md_l_lost_q[0:1];  // the running J_I4 has reached BJ: Intra4x4 cannot win
  reg md_l_bev_q;  // a block event of the loop's MB was in the previous cycle
  reg md_l_bevs_q;  // its slot

  wire md_i4_start_ready;
  wire md_i4_src_rd_en;
  wire [3:0] md_i4_src_rd_row;
  wire md_i4_blk_valid;
  wire [3:0] md_i4_blk_idx;
  wire [3:0] md_i4_blk_mode;
  wire [16*MD_PIX_W-1:0] md_i4_blk_pred;
  wire md_i4_done_valid;
  wire [19:0] md_i4_done_cost;
  wire [19:0] md_i4_acc_cost;
  wire [16*4-1:0] md_i4_done_i4m;
  wire [16*4-1:0] md_i4_done_i4c;
  wire md_out_src_ready;
  wire md_out_dec_ready;
  wire md_out_i4b_rel;
  wire md_out_flb_rd_en;
  wire [MD_FLB_AW-1:0] md_out_flb_rd_addr;

  // Start: slot free, its I4B half free, and the loop free (every MB runs the loop)
  wire md_l_slot_free = !md_l_sv_q[md_l_sp_q] && !md_l_ib_q[md_l_sp_q];
  assign md_l_st_ready = md_l_slot_free && md_i4_start_ready;
  assign md_l_pop      = md_l_st_valid && md_l_st_ready;
  wire md_i4_start_valid = md_l_pop;

  // Result: into the oldest slot that holds an MB without its result (results come in
  // coding order, as the starts do)
  assign md_l_rpop = md_l_r_valid && md_l_sv_q[md_l_bp_q] && !md_l_hb_q[md_l_bp_q];

  // The loop's MB: the oldest slot with a loop pending
  wire md_l_ls = md_l_lp_q[md_l_dp_q] ? md_l_dp_q : !md_l_dp_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_l_bev_q  <= 1'b0;
      md_l_bevs_q <= 1'b0;
    end else begin
      md_l_bev_q  <= md_i4_blk_valid;
      md_l_bevs_q <= md_l_ls;
    end
  end

  // Copy handoff in slot order
  wire md_out_src_valid = md_l_sv_q[md_l_cp_q] && !md_l_sc_q[md_l_cp_q];
  wire md_l_src_fire = md_out_src_valid && md_out_src_ready;

  // Decision of the oldest slot
  wire md_out_dec_valid = md_l_sv_q[md_l_dp_q] && md_l_sc_q[md_l_dp_q] &&
      !md_l_lp_q[md_l_dp_q] && md_l_hb_q[md_l_dp_q];
  wire md_l_dec_fire = md_out_dec_valid && md_out_dec_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_l_sp_q <= 1'b0;
      md_l_bp_q <= 1'b0;
      md_l_cp_q <= 1'b0;
      md_l_dp_q <= 1'b0;
      md_l_rp_q <= 1'b0;
    end else begin
      if (md_l_pop) begin
        md_l_sp_q <= !md_l_sp_q;
      end
      if (md_l_rpop) begin
        md_l_bp_q <= !md_l_bp_q;
      end
      if (md_l_src_fire) begin
        md_l_cp_q <= !md_l_cp_q;
      end
      if (md_l_dec_fire) begin
        md_l_dp_q <= !md_l_dp_q;
      end
      if (md_out_i4b_rel) begin
        md_l_rp_q <= !md_l_rp_q;
      end
    end
  end

  genvar gs;
  generate
    for (gs = 0; gs < 2; gs = gs + 1) begin : g_slot
      wire pop_here = md_l_pop && (md_l_sp_q == gs[0]);
      wire res_here = md_l_rpop && (md_l_bp_q == gs[0]);
      wire done_here = md_i4_done_valid && (md_l_ls == gs[0]);
      // The last block of block row y is (3, y): luma4x4BlkIdx 5, 7, 13, 15
      wire blk_here = md_i4_blk_valid && (md_l_ls == gs[0]) && md_i4_blk_idx[2] && md_i4_blk_idx[0];
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          md_l_sv_q[gs] <= 1'b0;
          md_l_sc_q[gs] <= 1'b0;
          md_l_lp_q[gs] <= 1'b0;
          md_l_ib_q[gs] <= 1'b0;
          md_l_hb_q[gs] <= 1'b0;
        end else begin
          if (pop_here) begin
            md_l_sv_q[gs] <= 1'b1;
            md_l_sc_q[gs] <= 1'b0;
            md_l_lp_q[gs] <= 1'b1;
            md_l_ib_q[gs] <= 1'b1;
            md_l_hb_q[gs] <= 1'b0;
          end else begin
            if (md_l_dec_fire && (md_l_dp_q == gs[0])) begin
              md_l_sv_q[gs] <= 1'b0;
              md_l_sc_q[gs] <= 1'b0;
              md_l_hb_q[gs] <= 1'b0;
            end
            if (md_l_src_fire && (md_l_cp_q == gs[0])) begin
              md_l_sc_q[gs] <= 1'b1;
            end
            if (res_here) begin
              md_l_hb_q[gs] <= 1'b1;
            end
            if (done_here) begin
              md_l_lp_q[gs] <= 1'b0;
            end
            if (md_out_i4b_rel && (md_l_rp_q == gs[0])) begin
              md_l_ib_q[gs] <= 1'b0;
            end
          end
        end
      end
      // J_I4 < BJ is registered when the later of the two arrives (the same cycle for both)
      always @(posedge clk) begin
        if (pop_here) begin
          md_l_fh_q[gs] <= md_l_q_half;
        end
        // J_I4 only grows: once the running sum after a block event reaches BJ, the loop's
        // MB cannot win with Intra4x4 (J_I4 < BJ fails)
        if (pop_here) begin
          md_l_lost_q[gs] <= 1'b0;
        end else if (md_l_bev_q && (md_l_bevs_q == gs[0]) && md_l_hb_q[gs] &&
                     (md_i4_acc_cost >= md_l_bj_q[gs])) begin
          md_l_lost_q[gs] <= 1'b1;
        end
        if (pop_here) begin
          md_l_stp_q[gs] <= 4'b0000;
        end else if (blk_here) begin
          md_l_stp_q[gs][{md_i4_blk_idx[3], md_i4_blk_idx[1]}] <= 1'b1;
        end
        if (res_here) begin
          md_l_sk_q[gs]   <= md_l_r_skip;
          md_l_best_q[gs] <= md_l_r_best;
          md_l_bj_q[gs]   <= md_l_r_bj;
        end
        if (done_here) begin
          md_l_ji4_q[gs] <= md_i4_done_cost;
          md_l_i4c_q[gs] <= md_i4_done_i4c;
          md_l_i4m_q[gs] <= md_i4_done_i4m;
        end
        if (done_here && res_here) begin
          md_l_win_q[gs] <= (md_i4_done_cost < md_l_r_bj);
        end else if (done_here) begin
          md_l_win_q[gs] <= (md_i4_done_cost < md_l_bj_q[gs]);
        end else if (res_here) begin
          md_l_win_q[gs] <= (md_l_ji4_q[gs] < md_l_r_bj);
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // Intra4x4 loop; its FLB reads have priority on the shared read port
  // ---------------------------------------------------------------------------------------
  fv_md_i4loop u_i4 (
    .clk              (clk),
    .rst_n            (rst_n),
    .md_i4_start_valid(md_i4_start_valid),
    .md_i4_start_ready(md_i4_start_ready),
    .md_i4_start_qp   (md_l_q_mbh[FV_MBH_QP_LSB+:FV_MBH_QP_W]),
    .md_i4_start_ft   (md_l_q_mbh[FV_MBH_FT_LSB+:FV_MBH_FT_W]),
    .md_i4_start_avl  (md_l_q_mbh[FV_MBH_AVL_LSB+:FV_MBH_AVL_W]),
    .md_i4_ctx_valid  (md_l_ctx_valid),
    .md_i4_ctx_top    (md_l_ctx_top),
    .md_i4_ctx_trt    (md_l_ctx_trt),
    .md_i4_ctx_tly    (md_l_ctx_tly),
    .md_i4_ctx_lft    (md_l_ctx_lft),
    .md_i4_ctx_i4a    (md_l_ctx_i4a),
    .md_i4_ctx_i4b    (md_l_ctx_i4b),
    .md_i4_src_rd_en  (md_i4_src_rd_en),
    .md_i4_src_rd_row (md_i4_src_rd_row),
    .md_i4_src_rd_data(md_l_flb_rd_data),
    .md_i4_blk_valid  (md_i4_blk_valid),
    .md_i4_blk_idx    (md_i4_blk_idx),
    .md_i4_blk_mode   (md_i4_blk_mode),
    .md_i4_blk_pred   (md_i4_blk_pred),
    .md_i4_done_valid (md_i4_done_valid),
    .md_i4_done_cost  (md_i4_done_cost),
    .md_i4_acc_cost   (md_i4_acc_cost),
    .md_i4_done_i4m   (md_i4_done_i4m),
    .md_i4_done_i4c   (md_i4_done_i4c)
  );

  // The loop reads source rows only for the MB it started last (its reads end before the
  // issue of block 15, cycle 180, and the next start comes at cycle 181 at the earliest), so
  // the FLB half of its reads is registered at the start, from cycle 1 on.
  reg md_l_loop_half;
  always @(posedge clk) begin
    if (md_i4_start_valid && md_i4_start_ready) begin
      md_l_loop_half <= md_l_q_half;
    end
  end
  assign md_l_flb_rd_en = md_i4_src_rd_en || md_out_flb_rd_en;
  assign md_l_flb_rd_addr = md_i4_src_rd_en ? {md_l_loop_half, 2'b00, md_i4_src_rd_row} :
      md_out_flb_rd_addr;

  // ---------------------------------------------------------------------------------------
  // Final decision (doc/md.rst, L: decision and outputs)
  // ---------------------------------------------------------------------------------------
  wire    [ FV_MDR_W-1:0] md_l_d_best = md_l_best_q[md_l_dp_q];
  wire                    md_l_d_i4 = !md_l_sk_q[md_l_dp_q] && md_l_win_q[md_l_dp_q];
  wire    [ FV_MBK_W-1:0] md_l_d_bmbk = md_l_d_best[FV_MDR_MBK_LSB+:FV_MDR_MBK_W];
  wire                    md_l_d_i16 = !md_l_d_i4 && (md_l_d_bmbk == FV_MBK_I16);
  wire                    md_l_d_intra = md_l_d_i4 || md_l_d_i16;
  reg     [ FV_MDR_W-1:0] md_l_d_mdr;
  reg     [ FV_NWM_W-1:0] md_l_d_nwm;
  reg     [MD_PRED_W-1:0] md_l_d_pred;
  integer                 kr;  // REF element of the header
  integer                 ke;  // I4M element of the write-back

  always @* begin
    md_l_d_mdr = md_l_d_best;
    if (md_l_d_i4) begin
      md_l_d_mdr[FV_MDR_MBK_LSB+:FV_MDR_MBK_W]              = FV_MBK_I4;
      md_l_d_mdr[FV_MDR_I4C_LSB+:FV_MDR_I4C_N*FV_MDR_I4C_W] = md_l_i4c_q[md_l_dp_q];
    end else begin
      md_l_d_mdr[FV_MDR_I4C_LSB+:FV_MDR_I4C_N*FV_MDR_I4C_W] = {FV_MDR_I4C_N * FV_MDR_I4C_W{1'b0}};
    end
    if (md_l_d_intra) begin
      md_l_d_mdr[FV_MDR_PT_LSB+:FV_MDR_PT_W]                = FV_PT_16X16;
      md_l_d_mdr[FV_MDR_PD_LSB+:FV_MDR_PD_N*FV_MDR_PD_W]    = {FV_MDR_PD_N * FV_MDR_PD_W{1'b0}};
      md_l_d_mdr[FV_MDR_SPT_LSB+:FV_MDR_SPT_N*FV_MDR_SPT_W] = {FV_MDR_SPT_N * FV_MDR_SPT_W{1'b0}};
      md_l_d_mdr[FV_MDR_MV_LSB+:FV_MDR_MV_N*FV_MDR_MV_W]    = {FV_MDR_MV_N * FV_MDR_MV_W{1'b0}};
      md_l_d_mdr[FV_MDR_MVD_LSB+:FV_MDR_MVD_N*FV_MDR_MVD_W] = {FV_MDR_MVD_N * FV_MDR_MVD_W{1'b0}};
    end else begin
      md_l_d_mdr[FV_MDR_CIM_LSB+:FV_MDR_CIM_W] = {FV_MDR_CIM_W{1'b0}};
    end
    if (!md_l_d_i16) begin
      md_l_d_mdr[FV_MDR_I16M_LSB+:FV_MDR_I16M_W] = {FV_MDR_I16M_W{1'b0}};
    end
    // The loop runs on every path, so that its variable is never held (no latch)
    for (kr = 0; kr < FV_MDR_REF_N; kr = kr + 1) begin
      if (md_l_d_intra) begin
        md_l_d_mdr[FV_MDR_REF_LSB+kr*FV_MDR_REF_W+:FV_MDR_REF_W] = FV_REFIDX_NONE;
      end
    end
  end

  always @* begin
    md_l_d_nwm = {FV_NWM_W{1'b0}};
    md_l_d_nwm[FV_NWM_MBH_LSB+:FV_NWM_MBH_W] = md_l_d_mdr[FV_MDR_MBH_LSB+:FV_MDR_MBH_W];
    md_l_d_nwm[FV_NWM_MBK_LSB+:FV_NWM_MBK_W] = md_l_d_mdr[FV_MDR_MBK_LSB+:FV_MDR_MBK_W];
    md_l_d_nwm[FV_NWM_REF_LSB+:FV_NWM_REF_N*FV_NWM_REF_W] =
        md_l_d_mdr[FV_MDR_REF_LSB+:FV_MDR_REF_N*FV_MDR_REF_W];
    md_l_d_nwm[FV_NWM_MV_LSB+:FV_NWM_MV_N*FV_NWM_MV_W] =
        md_l_d_mdr[FV_MDR_MV_LSB+:FV_MDR_MV_N*FV_MDR_MV_W];
    for (ke = 0; ke < FV_NWM_I4M_N; ke = ke + 1) begin
      md_l_d_nwm[FV_NWM_I4M_LSB+ke*FV_NWM_I4M_W+:FV_NWM_I4M_W] = md_l_d_i4 ?
          md_l_i4m_q[md_l_dp_q][ke*FV_I4M_W+:FV_I4M_W] : FV_I4_DC;
    end
  end

  // Early prediction copies: F's best is Intra16x16 and the MB does not skip, so the winner
  // is intra (Intra16x16 or Intra4x4) whatever J_I4 turns out to be
  wire md_l_e_valid = md_l_sv_q[md_l_dp_q] && md_l_hb_q[md_l_dp_q] && !md_l_sk_q[md_l_dp_q] &&
      (md_l_d_bmbk == FV_MBK_I16);

  always @* begin
    if (md_l_d_i4) begin
      md_l_d_pred = MD_PRED_I4;
    end else if (md_l_d_i16) begin
      md_l_d_pred = MD_PRED_I16;
    end else begin
      md_l_d_pred = MD_PRED_NONE;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Output stage
  // ---------------------------------------------------------------------------------------
  fv_md_out #(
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
  ) u_out (
    .clk                (clk),
    .rst_n              (rst_n),
    .md_out_flb_rd_en   (md_out_flb_rd_en),
    .md_out_flb_rd_addr (md_out_flb_rd_addr),
    .md_out_flb_busy    (md_i4_src_rd_en),
    .md_out_flb_rd_data (md_l_flb_rd_data),
    .md_out_flb_rel     (md_l_flb_rel),
    .md_out_i4w_en      (md_i4_blk_valid),
    .md_out_i4w_half    (md_l_ls),
    .md_out_i4w_idx     (md_i4_blk_idx),
    .md_out_i4w_data    (md_i4_blk_pred),
    .md_out_i4b_rel     (md_out_i4b_rel),
    .md_out_src_valid   (md_out_src_valid),
    .md_out_src_ready   (md_out_src_ready),
    .md_out_src_half    (md_l_fh_q[md_l_cp_q]),
    .md_out_dec_valid   (md_out_dec_valid),
    .md_out_dec_ready   (md_out_dec_ready),
    .md_out_dec_pred    (md_l_d_pred),
    .md_out_dec_i4half  (md_l_dp_q),
    .md_out_dec_mdr     (md_l_d_mdr),
    .md_out_dec_nwm     (md_l_d_nwm),
    .md_out_early_valid (md_l_e_valid),
    .md_out_early_strips(md_l_stp_q[md_l_dp_q]),
    .md_out_early_i16   (md_l_lost_q[md_l_dp_q]),
    .md_out_early_i4half(md_l_dp_q),
    .md_tq_wr_en        (md_tq_wr_en),
    .md_tq_wr_half      (md_tq_wr_half),
    .md_tq_wr_addr      (md_tq_wr_addr),
    .md_tq_wr_data      (md_tq_wr_data),
    .md_tq_hdr_valid    (md_tq_hdr_valid),
    .md_tq_hdr_ready    (md_tq_hdr_ready),
    .md_tq_hdr_data     (md_tq_hdr_data),
    .md_tq_rel          (md_tq_rel),
    .md_nbr_wm_valid    (md_nbr_wm_valid),
    .md_nbr_wm_ready    (md_nbr_wm_ready),
    .md_nbr_wm_data     (md_nbr_wm_data)
  );

  wire unused_l = |{md_l_r_level, md_i4_blk_mode, md_l_q_mbh};

endmodule
