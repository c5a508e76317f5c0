// fv_nbr_store: neighbor storage and write-backs of nbr (doc/nbr.rst, storage, write-back
//   pipelines, scoreboard).
// Function: ME-final and coding-final line buffers (two banks each, column x in bank x mod 2),
//   left and diagonal registers per group row, the two write-back pipelines (s0 reads the old
//   word of the column, s1 writes the new words, captures the diagonal neighbor and updates
//   the scoreboard counter), the ME-final FIFO from md's to tq's write-back, the motion report
//   and the colocated-record hand-off to fv_nbr_colw (combinational during s1).
// Latency: a write-back transferred at edge t is applied, with its counter, at edge t + 2.
//   Query read port: str_rd_en at edge t (columns MBX, MBX + 1), the neighbor fields are valid
//   in the cycle after t.
// Handshakes: md_nbr_wm and tq_nbr_wc valid/ready (ready from registers only); str_busy tells
//   the query arbiter that a write-back owns the read ports; str_rd_en must be low while
//   str_busy is high. nbr_sch_mot is a one-cycle event from registers.
// Reset: rst_n clears the pipeline valids, the counters, the FIFO and the events.
module fv_nbr_store #(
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
  parameter integer FRAMES_IN_FLIGHT = 4
) (
  clk,
  rst_n,
  md_nbr_wm_valid,
  md_nbr_wm_ready,
  md_nbr_wm_data,
  tq_nbr_wc_valid,
  tq_nbr_wc_ready,
  tq_nbr_wc_data,
  nbr_sb_me_nxt,
  nbr_sb_cf_nxt,
  nbr_sch_mot_valid,
  nbr_sch_mot_data,
  str_busy,
  str_rd_en,
  str_rd_mbx,
  str_rd_grow,
  str_a_mot,
  str_a_i4m,
  str_a_pcm,
  str_a_nnz,
  str_a_ey,
  str_a_ecb,
  str_a_ecr,
  str_b_mot,
  str_b_i4m,
  str_b_pcm,
  str_b_nnz,
  str_b_ey,
  str_b_ecb,
  str_b_ecr,
  str_c_mot,
  str_c_pcm,
  str_c_ey,
  str_d_mot,
  str_d_pcm,
  str_d_y,
  str_d_cb,
  str_d_cr,
  str_cw_room,
  str_cw_valid,
  str_cw_mbh,
  str_cw_rec,
  str_mfo_valid,
  str_mfo_tag,
  str_mfo_pos
);

  // Configuration constants under their CFG_* names for the derived-value include
  /* verilator lint_off UNUSEDPARAM */  // waiver: the include scheme maps every CFG_* name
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
  /* verilator lint_on UNUSEDPARAM */

  `include "fv_cfg_derived.vh"
  `include "fv_defs.vh"
  `include "fv_if.vh"

  // Storage word layouts (doc/nbr.rst, storage). Motion element: REF [1:0], MV [29:2].
  localparam integer EL_W = FV_REFIDX_W + FV_MV2_W;  // 30
  localparam integer MOT4_W = 4 * EL_W;  // four motion elements
  localparam integer MOT2_W = 2 * EL_W;  // two motion elements
  localparam integer I4M4_W = 4 * FV_I4M_W;  // four Intra4x4 modes
  localparam integer ME_W = MOT4_W + I4M4_W;  // ME-final bottom and left words (136)
  localparam integer NNZ8_W = 8 * FV_NNZ_W;  // eight total_coeff values
  localparam integer EY_W = 16 * FV_PIX_W;  // luma edge
  localparam integer EC_W = 8 * FV_PIX_W;  // chroma edge
  localparam integer CF_NNZ_LSB = 1;
  localparam integer CF_EY_LSB = CF_NNZ_LSB + NNZ8_W;
  localparam integer CF_ECB_LSB = CF_EY_LSB + EY_W;
  localparam integer CF_ECR_LSB = CF_ECB_LSB + EC_W;
  localparam integer CF_W = CF_ECR_LSB + EC_W;  // coding-final bottom and left words (297)
  localparam integer DCF_W = 1 + 3 * FV_PIX_W;  // coding-final diagonal word (25)

  // Line-buffer banks: column x in bank x mod 2, word x / 2
  localparam integer BANK_D = (FV_MAX_MBW + 1) / 2;
  localparam integer BANK_AW = (BANK_D > 2) ? $clog2(BANK_D) : 1;
  localparam [31:0] LAST_COL_U = FV_MAX_MBW - 1;
  localparam [FV_MBX_W:0] LAST_COL = LAST_COL_U[FV_MBX_W:0];

  // ME-final FIFO entry: TAG, POS, MBK, REF[8], L0 MV of quadrants 0..3, L1 MVY of quadrant 0
  localparam integer MF_TAG_LSB = 0;
  localparam integer MF_POS_LSB = MF_TAG_LSB + FV_TAG_W;
  localparam integer MF_MBK_LSB = MF_POS_LSB + FV_POS_W;
  localparam integer MF_REF_LSB = MF_MBK_LSB + FV_MBK_W;
  localparam integer MF_MV0_LSB = MF_REF_LSB + 8 * FV_REFIDX_W;
  localparam integer MF_MVY1_LSB = MF_MV0_LSB + 4 * FV_MV2_W;
  localparam integer MF_W = MF_MVY1_LSB + FV_MV_W;

  // Elaboration-time parameter checks
  generate
    if ((GROUP_ROWS != 4) || (FV_GROW_W != 2) || (FV_MV2_W != 28) || (FV_REFIDX_W != 2) ||
        (FV_NNZ_W != 5) || (FV_I4M_W != 4) || (FV_PIX_W != 8)) begin : g_bad_params
      $error("fv_nbr_store: layouts assume 4 group rows and the widths of fv_defs.vh");
    end
  endgenerate

  // Clock and reset
  input wire clk;  // core clock
  input wire rst_n;  // core reset, active low, asynchronous
  // ME-final write-back (md)
  input wire md_nbr_wm_valid;  // write-back offered
  output wire md_nbr_wm_ready;  // nbr takes it
  input wire [FV_NWM_W-1:0] md_nbr_wm_data;  // record FV_NWM
  // Coding-final write-back (tq)
  input wire tq_nbr_wc_valid;  // write-back offered
  output wire tq_nbr_wc_ready;  // nbr takes it
  input wire [FV_NWC_W-1:0] tq_nbr_wc_data;  // record FV_NWC
  // Scoreboard
  output wire [FV_TAG_N*(FV_POS_W+1)-1:0] nbr_sb_me_nxt;  // 1 + POS of the latest ME-final
  output wire [FV_TAG_N*(FV_POS_W+1)-1:0] nbr_sb_cf_nxt;  // 1 + POS of the latest coding-final
  // Motion report (sch)
  output wire nbr_sch_mot_valid;  // event
  output wire [FV_MOT_W-1:0] nbr_sch_mot_data;  // record FV_MOT
  // Query read port (fv_nbr_qry)
  output wire str_busy;  // a write-back is in s0 or s1
  input wire str_rd_en;  // read columns str_rd_mbx and str_rd_mbx + 1 at this edge
  input wire [FV_MBX_W-1:0] str_rd_mbx;  // MB column of the query
  input wire [FV_GROW_W-1:0] str_rd_grow;  // group row of the query
  output wire [MOT4_W-1:0] str_a_mot;  // A: (q1, L0), (q1, L1), (q3, L0), (q3, L1)
  output wire [I4M4_W-1:0] str_a_i4m;  // A: modes of blocks 5, 7, 13, 15
  output wire str_a_pcm;  // A: coded as I_PCM
  output wire [NNZ8_W-1:0] str_a_nnz;  // A: right-column total_coeff, FV_NNR_NA order
  output wire [EY_W-1:0] str_a_ey;  // A: right luma column, top down
  output wire [EC_W-1:0] str_a_ecb;  // A: right Cb column
  output wire [EC_W-1:0] str_a_ecr;  // A: right Cr column
  output wire [MOT4_W-1:0] str_b_mot;  // B: (q2, L0), (q2, L1), (q3, L0), (q3, L1)
  output wire [I4M4_W-1:0] str_b_i4m;  // B: modes of blocks 10, 11, 14, 15
  output wire str_b_pcm;  // B: coded as I_PCM
  output wire [NNZ8_W-1:0] str_b_nnz;  // B: bottom-row total_coeff, FV_NNR_NB order
  output wire [EY_W-1:0] str_b_ey;  // B: bottom luma row
  output wire [EC_W-1:0] str_b_ecb;  // B: bottom Cb row
  output wire [EC_W-1:0] str_b_ecr;  // B: bottom Cr row
  output wire [MOT2_W-1:0] str_c_mot;  // C: (q2, L0), (q2, L1)
  output wire str_c_pcm;  // C: coded as I_PCM
  output wire [4*FV_PIX_W-1:0] str_c_ey;  // C: first four samples of the bottom luma row
  output wire [MOT2_W-1:0] str_d_mot;  // D: (q3, L0), (q3, L1)
  output wire str_d_pcm;  // D: coded as I_PCM
  output wire [FV_PIX_W-1:0] str_d_y;  // D: bottom-right luma sample
  output wire [FV_PIX_W-1:0] str_d_cb;  // D: bottom-right Cb sample
  output wire [FV_PIX_W-1:0] str_d_cr;  // D: bottom-right Cr sample
  // Colocated record hand-off (fv_nbr_colw), at s1 of every coding-final write-back
  input wire str_cw_room;  // fv_nbr_colw can take a record
  output wire str_cw_valid;  // event: one coding-final write-back applied
  output wire [FV_MBH_W-1:0] str_cw_mbh;  // its MB header
  output wire [127:0] str_cw_rec;  // its colocated record (doc/formats.rst)
  // ME-final FIFO head (bound checker)
  output wire str_mfo_valid;  // the FIFO holds an entry
  output wire [FV_TAG_W-1:0] str_mfo_tag;  // its TAG
  output wire [FV_POS_W-1:0] str_mfo_pos;  // its POS

  genvar gi;

  // ---------------------------------------------------------------- write-back registers
  // Write-back stage, encoded so that s0 (read) and s1 (write) exclude each other in every
  // state, also before the reset has been applied
  localparam integer WB_W = 2;
  localparam [WB_W-1:0] WB_IDLE = 2'd0;
  localparam [WB_W-1:0] WB_S0 = 2'd1;  // old word read
  localparam [WB_W-1:0] WB_S1 = 2'd2;  // new words written
  reg  [    WB_W-1:0] wm_st_q;  // ME-final write-back stage
  reg  [    WB_W-1:0] wc_st_q;  // coding-final write-back stage
  reg  [FV_NWM_W-1:0] wm_d_q;  // the record, loaded at the transfer
  reg  [FV_NWC_W-1:0] wc_d_q;  // the record

  wire                mfo_in_ready;  // ME-final FIFO has room
  wire                mfo_out_valid;  // ME-final FIFO holds an entry
  wire [    MF_W-1:0] mfo_out_data;  // its head

  wire                wm_s0_q = (wm_st_q == WB_S0);
  wire                wm_s1_q = (wm_st_q == WB_S1);
  wire                wc_s0_q = (wc_st_q == WB_S0);
  wire                wc_s1_q = (wc_st_q == WB_S1);

  assign md_nbr_wm_ready = (wm_st_q == WB_IDLE) && mfo_in_ready;
  assign tq_nbr_wc_ready = (wc_st_q == WB_IDLE) && mfo_out_valid && str_cw_room;
  assign str_busy        = (wm_st_q != WB_IDLE) || (wc_st_q != WB_IDLE);

  // Next stage: IDLE -> S0 at the transfer, S0 -> S1 -> IDLE
  function [WB_W-1:0] wb_next;
    input [WB_W-1:0] st;
    input fire;
    begin
      case (st)
        WB_IDLE: wb_next = fire ? WB_S0 : WB_IDLE;
        WB_S0:   wb_next = WB_S1;
        default: wb_next = WB_IDLE;
      endcase
    end
  endfunction

  wire            wm_fire = md_nbr_wm_valid && md_nbr_wm_ready;
  wire            wc_fire = tq_nbr_wc_valid && tq_nbr_wc_ready;
  wire [WB_W-1:0] wm_st_nxt = wb_next(wm_st_q, wm_fire);
  wire [WB_W-1:0] wc_st_nxt = wb_next(wc_st_q, wc_fire);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wm_st_q <= WB_IDLE;
      wc_st_q <= WB_IDLE;
    end else begin
      wm_st_q <= wm_st_nxt;
      wc_st_q <= wc_st_nxt;
    end
  end

  always @(posedge clk) begin
    if (wm_fire) begin
      wm_d_q <= md_nbr_wm_data;
    end
  end

  always @(posedge clk) begin
    if (wc_fire) begin
      wc_d_q <= tq_nbr_wc_data;
    end
  end

  // ---------------------------------------------------------------- record fields
  wire [FV_MBH_W-1:0] wm_mbh = wm_d_q[FV_NWM_MBH_LSB+:FV_NWM_MBH_W];
  wire [FV_TAG_W-1:0] wm_tag = wm_mbh[FV_MBH_TAG_LSB+:FV_MBH_TAG_W];
  wire [FV_POS_W-1:0] wm_pos = wm_mbh[FV_MBH_POS_LSB+:FV_MBH_POS_W];
  wire [FV_MBX_W-1:0] wm_mbx = wm_mbh[FV_MBH_MBX_LSB+:FV_MBH_MBX_W];
  wire [FV_GROW_W-1:0] wm_grow = wm_mbh[FV_MBH_GROW_LSB+:FV_MBH_GROW_W];
  wire wm_rlast = wm_mbh[FV_MBH_FLG_LSB+FV_MBF_RUN_LAST];
  wire [FV_MBK_W-1:0] wm_mbk = wm_d_q[FV_NWM_MBK_LSB+:FV_NWM_MBK_W];
  wire [8*FV_REFIDX_W-1:0] wm_ref = wm_d_q[FV_NWM_REF_LSB+:8*FV_NWM_REF_W];

  wire [EL_W-1:0] wm_el[0:7];  // motion element 2q + l of the record
  generate
    for (gi = 0; gi < 8; gi = gi + 1) begin : g_wm_el
      assign wm_el[gi] = {
        wm_d_q[FV_NWM_MV_LSB+gi*FV_NWM_MV_W+:FV_NWM_MV_W],
        wm_d_q[FV_NWM_REF_LSB+gi*FV_NWM_REF_W+:FV_NWM_REF_W]
      };
    end
  endgenerate

  // Intra4x4 mode of block b of the ME-final record
  function [FV_I4M_W-1:0] wm_i4m;
    input [FV_NWM_W-1:0] rec;
    input integer b;
    begin
      wm_i4m = rec[FV_NWM_I4M_LSB+b*FV_NWM_I4M_W+:FV_NWM_I4M_W];
    end
  endfunction

  wire [ME_W-1:0] wm_bot_word = {
    wm_i4m(wm_d_q, 15),
    wm_i4m(wm_d_q, 14),
    wm_i4m(wm_d_q, 11),
    wm_i4m(wm_d_q, 10),
    wm_el[7],
    wm_el[6],
    wm_el[5],
    wm_el[4]
  };
  wire [ME_W-1:0] wm_left_word = {
    wm_i4m(wm_d_q, 15),
    wm_i4m(wm_d_q, 13),
    wm_i4m(wm_d_q, 7),
    wm_i4m(wm_d_q, 5),
    wm_el[7],
    wm_el[6],
    wm_el[3],
    wm_el[2]
  };

  wire [FV_MBH_W-1:0] wc_mbh = wc_d_q[FV_NWC_MBH_LSB+:FV_NWC_MBH_W];
  wire [FV_TAG_W-1:0] wc_tag = wc_mbh[FV_MBH_TAG_LSB+:FV_MBH_TAG_W];
  wire [FV_POS_W-1:0] wc_pos = wc_mbh[FV_MBH_POS_LSB+:FV_MBH_POS_W];
  wire [FV_MBX_W-1:0] wc_mbx = wc_mbh[FV_MBH_MBX_LSB+:FV_MBH_MBX_W];
  wire [FV_MBY_W-1:0] wc_mby = wc_mbh[FV_MBH_MBY_LSB+:FV_MBH_MBY_W];
  wire [FV_GROW_W-1:0] wc_grow = wc_mbh[FV_MBH_GROW_LSB+:FV_MBH_GROW_W];
  wire [FV_FTYPE_W-1:0] wc_ft = wc_mbh[FV_MBH_FT_LSB+:FV_MBH_FT_W];
  wire wc_rlast = wc_mbh[FV_MBH_FLG_LSB+FV_MBF_RUN_LAST];
  wire wc_pcm = wc_d_q[FV_NWC_PCM_LSB];

  // total_coeff of block b and edge sample i of the coding-final record
  function [FV_NNZ_W-1:0] wc_nnz;
    input [FV_NWC_W-1:0] rec;
    input integer b;
    begin
      wc_nnz = rec[FV_NWC_NNZ_LSB+b*FV_NWC_NNZ_W+:FV_NWC_NNZ_W];
    end
  endfunction

  wire [NNZ8_W-1:0] wc_nnz_bot = {
    wc_nnz(wc_d_q, FV_NZ24_CR0 + 3),
    wc_nnz(wc_d_q, FV_NZ24_CR0 + 2),
    wc_nnz(wc_d_q, FV_NZ24_CB0 + 3),
    wc_nnz(wc_d_q, FV_NZ24_CB0 + 2),
    wc_nnz(wc_d_q, 15),
    wc_nnz(wc_d_q, 14),
    wc_nnz(wc_d_q, 11),
    wc_nnz(wc_d_q, 10)
  };
  wire [NNZ8_W-1:0] wc_nnz_right = {
    wc_nnz(wc_d_q, FV_NZ24_CR0 + 3),
    wc_nnz(wc_d_q, FV_NZ24_CR0 + 1),
    wc_nnz(wc_d_q, FV_NZ24_CB0 + 3),
    wc_nnz(wc_d_q, FV_NZ24_CB0 + 1),
    wc_nnz(wc_d_q, 15),
    wc_nnz(wc_d_q, 13),
    wc_nnz(wc_d_q, 7),
    wc_nnz(wc_d_q, 5)
  };
  wire [CF_W-1:0] wc_bot_word = {
    wc_d_q[FV_NWC_EBCR_LSB+:EC_W],
    wc_d_q[FV_NWC_EBCB_LSB+:EC_W],
    wc_d_q[FV_NWC_EBY_LSB+:EY_W],
    wc_nnz_bot,
    wc_pcm
  };
  wire [CF_W-1:0] wc_left_word = {
    wc_d_q[FV_NWC_ERCR_LSB+:EC_W],
    wc_d_q[FV_NWC_ERCB_LSB+:EC_W],
    wc_d_q[FV_NWC_ERY_LSB+:EY_W],
    wc_nnz_right,
    wc_pcm
  };

  // ---------------------------------------------------------------- line buffers
  reg q_odd_q;  // the last query read had an odd MBX
  reg [FV_GROW_W-1:0] q_grow_q;  // group row of the last query read
  wire [BANK_AW-1:0] q_addr[0:1];  // query read word per bank (C then B for odd MBX)
  wire [ME_W-1:0] me_rdata[0:1];
  wire [CF_W-1:0] cf_rdata[0:1];
  wire [FV_MBX_W:0] rd_mbx_p1 = {1'b0, str_rd_mbx} + 1'b1;
  wire [FV_MBX_W:0] rd_mbx_e = {1'b0, str_rd_mbx};
  wire unused_p1 = ^{rd_mbx_p1};  // the word index uses the middle bits

  // Bank word of a column pair: words beyond the bank (no MB column has them; they appear only
  // in registers not yet reset) select word 0, so that no address leaves the array
  localparam [31:0] BANK_D_U = BANK_D;
  function [BANK_AW-1:0] bank_word;
    input [BANK_AW-1:0] w;
    begin
      bank_word = ({1'b0, w} < BANK_D_U[BANK_AW:0]) ? w : {BANK_AW{1'b0}};
    end
  endfunction

  // The even bank serves column MBX + 1 for odd MBX (word (MBX + 1) / 2) and MBX for even MBX
  // (the same word); beyond the last column C is unavailable and word 0 is read instead.
  assign q_addr[0] = (rd_mbx_e == LAST_COL) ? {BANK_AW{1'b0}} : bank_word(rd_mbx_p1[BANK_AW:1]);
  assign q_addr[1] = bank_word(str_rd_mbx[BANK_AW:1]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_odd_q  <= 1'b0;
      q_grow_q <= {FV_GROW_W{1'b0}};
    end else if (str_rd_en) begin
      q_odd_q  <= str_rd_mbx[0];
      q_grow_q <= str_rd_grow;
    end
  end

  generate
    for (gi = 0; gi < 2; gi = gi + 1) begin : g_bank
      wire               me_sel_wm = wm_s0_q && (wm_mbx[0] == gi[0]);
      wire               cf_sel_wc = wc_s0_q && (wc_mbx[0] == gi[0]);
      wire [BANK_AW-1:0] me_raddr = wm_s0_q ? bank_word(wm_mbx[BANK_AW:1]) : q_addr[gi];
      wire [BANK_AW-1:0] cf_raddr = wc_s0_q ? bank_word(wc_mbx[BANK_AW:1]) : q_addr[gi];

      fv_ram_1r1w #(
        .WIDTH (ME_W),
        .DEPTH (BANK_D),
        .ADDR_W(BANK_AW)
      ) u_me_ram (
        .clk    (clk),
        .wr_en  (wm_s1_q && (wm_mbx[0] == gi[0])),
        .wr_addr(bank_word(wm_mbx[BANK_AW:1])),
        .wr_data(wm_bot_word),
        .rd_en  (me_sel_wm || str_rd_en),
        .rd_addr(me_raddr),
        .rd_data(me_rdata[gi])
      );

      fv_ram_1r1w #(
        .WIDTH (CF_W),
        .DEPTH (BANK_D),
        .ADDR_W(BANK_AW)
      ) u_cf_ram (
        .clk    (clk),
        .wr_en  (wc_s1_q && (wc_mbx[0] == gi[0])),
        .wr_addr(bank_word(wc_mbx[BANK_AW:1])),
        .wr_data(wc_bot_word),
        .rd_en  (cf_sel_wc || str_rd_en),
        .rd_addr(cf_raddr),
        .rd_data(cf_rdata[gi])
      );
    end
  endgenerate

  // Old words of the written column (read in s0, used in s1)
  wire [ME_W-1:0] wm_old = wm_mbx[0] ? me_rdata[1] : me_rdata[0];
  wire [CF_W-1:0] wc_old = wc_mbx[0] ? cf_rdata[1] : cf_rdata[0];

  // ---------------------------------------------------------------- left and diagonal registers
  reg [ME_W-1:0] left_me_q[0:3];  // ME-final right-column data of the row's latest MB
  reg [CF_W-1:0] left_cf_q[0:3];  // coding-final right-column data
  reg [MOT2_W-1:0] diag_me_q[0:3];  // ME-final corner motion of the row's D
  reg [DCF_W-1:0] diag_cf_q[0:3];  // coding-final corner data of the row's D

  always @(posedge clk) begin
    if (wm_s1_q) begin
      left_me_q[wm_grow] <= wm_left_word;
      diag_me_q[wm_grow] <= wm_old[2*EL_W+:MOT2_W];
    end
  end

  always @(posedge clk) begin
    if (wc_s1_q) begin
      left_cf_q[wc_grow] <= wc_left_word;
      diag_cf_q[wc_grow] <= {
        wc_old[CF_ECR_LSB+7*FV_PIX_W+:FV_PIX_W],
        wc_old[CF_ECB_LSB+7*FV_PIX_W+:FV_PIX_W],
        wc_old[CF_EY_LSB+15*FV_PIX_W+:FV_PIX_W],
        wc_old[0]
      };
    end
  end

  // ---------------------------------------------------------------- query outputs (cycle after
  // the read)
  wire [ ME_W-1:0] b_me = q_odd_q ? me_rdata[1] : me_rdata[0];
  wire [ ME_W-1:0] c_me = q_odd_q ? me_rdata[0] : me_rdata[1];
  wire [ CF_W-1:0] b_cf = q_odd_q ? cf_rdata[1] : cf_rdata[0];
  wire [ CF_W-1:0] c_cf = q_odd_q ? cf_rdata[0] : cf_rdata[1];
  wire [ ME_W-1:0] a_me = left_me_q[q_grow_q];
  wire [ CF_W-1:0] a_cf = left_cf_q[q_grow_q];
  wire [DCF_W-1:0] d_cf = diag_cf_q[q_grow_q];

  assign str_a_mot = a_me[0+:MOT4_W];
  assign str_a_i4m = a_me[MOT4_W+:I4M4_W];
  assign str_a_pcm = a_cf[0];
  assign str_a_nnz = a_cf[CF_NNZ_LSB+:NNZ8_W];
  assign str_a_ey  = a_cf[CF_EY_LSB+:EY_W];
  assign str_a_ecb = a_cf[CF_ECB_LSB+:EC_W];
  assign str_a_ecr = a_cf[CF_ECR_LSB+:EC_W];
  assign str_b_mot = b_me[0+:MOT4_W];
  assign str_b_i4m = b_me[MOT4_W+:I4M4_W];
  assign str_b_pcm = b_cf[0];
  assign str_b_nnz = b_cf[CF_NNZ_LSB+:NNZ8_W];
  assign str_b_ey  = b_cf[CF_EY_LSB+:EY_W];
  assign str_b_ecb = b_cf[CF_ECB_LSB+:EC_W];
  assign str_b_ecr = b_cf[CF_ECR_LSB+:EC_W];
  assign str_c_mot = c_me[0+:MOT2_W];
  assign str_c_pcm = c_cf[0];
  assign str_c_ey  = c_cf[CF_EY_LSB+:4*FV_PIX_W];
  assign str_d_mot = diag_me_q[q_grow_q];
  assign str_d_pcm = d_cf[0];
  assign str_d_y   = d_cf[1+:FV_PIX_W];
  assign str_d_cb  = d_cf[1+FV_PIX_W+:FV_PIX_W];
  assign str_d_cr  = d_cf[1+2*FV_PIX_W+:FV_PIX_W];

  // C's other fields are not used by any response (quadrant 3, modes, total_coeff, chroma)
  wire unused_c = ^{c_me[MOT2_W+:ME_W-MOT2_W], c_cf[CF_NNZ_LSB+:NNZ8_W],
                    c_cf[CF_EY_LSB+4*FV_PIX_W+:CF_W-CF_EY_LSB-4*FV_PIX_W],
                    wm_old[0+:2*EL_W], wm_old[4*EL_W+:ME_W-4*EL_W],
                    wc_old[CF_NNZ_LSB+:NNZ8_W+15*FV_PIX_W],
                    wc_old[CF_ECB_LSB+:7*FV_PIX_W], wc_old[CF_ECR_LSB+:7*FV_PIX_W]};

  // ---------------------------------------------------------------- scoreboard counters
  reg [FV_POS_W:0] me_nxt_q[0:FV_TAG_N-1];  // 1 + POS of the latest ME-final write-back
  reg [FV_POS_W:0] cf_nxt_q[0:FV_TAG_N-1];  // 1 + POS of the latest coding-final write-back

  generate
    for (gi = 0; gi < FV_TAG_N; gi = gi + 1) begin : g_sb
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          me_nxt_q[gi] <= {(FV_POS_W + 1) {1'b0}};
        end else if (wm_s1_q && (wm_tag == gi[FV_TAG_W-1:0])) begin
          me_nxt_q[gi] <= wm_rlast ? {(FV_POS_W + 1) {1'b0}} : ({1'b0, wm_pos} + 1'b1);
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cf_nxt_q[gi] <= {(FV_POS_W + 1) {1'b0}};
        end else if (wc_s1_q && (wc_tag == gi[FV_TAG_W-1:0])) begin
          cf_nxt_q[gi] <= wc_rlast ? {(FV_POS_W + 1) {1'b0}} : ({1'b0, wc_pos} + 1'b1);
        end
      end

      assign nbr_sb_me_nxt[gi*(FV_POS_W+1)+:FV_POS_W+1] = me_nxt_q[gi];
      assign nbr_sb_cf_nxt[gi*(FV_POS_W+1)+:FV_POS_W+1] = cf_nxt_q[gi];
    end
  endgenerate

  // ---------------------------------------------------------------- ME-final FIFO
  wire [MF_W-1:0] mfo_in_data = {
    wm_el[1][FV_REFIDX_W+FV_MV_Y_LSB+:FV_MV_W],
    wm_el[6][FV_REFIDX_W+:FV_MV2_W],
    wm_el[4][FV_REFIDX_W+:FV_MV2_W],
    wm_el[2][FV_REFIDX_W+:FV_MV2_W],
    wm_el[0][FV_REFIDX_W+:FV_MV2_W],
    wm_ref,
    wm_mbk,
    wm_pos,
    wm_tag
  };
  wire [2:0] mfo_level;

  fv_fifo_sync #(
    .WIDTH  (MF_W),
    .DEPTH  (4),
    .OUT_REG(0),
    .LEVEL_W(3)
  ) u_mfo (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (wm_s1_q),
    .in_ready (mfo_in_ready),
    .in_data  (mfo_in_data),
    .out_valid(mfo_out_valid),
    .out_ready(wc_s1_q),
    .out_data (mfo_out_data),
    .level    (mfo_level)
  );

  wire unused_mfo = ^mfo_level;

  assign str_mfo_valid = mfo_out_valid;
  assign str_mfo_tag   = mfo_out_data[MF_TAG_LSB+:FV_TAG_W];
  assign str_mfo_pos   = mfo_out_data[MF_POS_LSB+:FV_POS_W];

  // ---------------------------------------------------------------- final form of the MB
  wire [FV_MBK_W-1:0] mf_mbk = mfo_out_data[MF_MBK_LSB+:FV_MBK_W];
  wire mf_intra = wc_pcm || (mf_mbk < FV_MBK_P_SKIP);
  wire [FV_REFIDX_W-1:0] mf_ref[0:7];  // REF[2q + l]
  wire [31:0] mf_word[0:3];  // colocated word of quadrant q

  generate
    for (gi = 0; gi < 8; gi = gi + 1) begin : g_mf_ref
      assign mf_ref[gi] = mfo_out_data[MF_REF_LSB+gi*FV_REFIDX_W+:FV_REFIDX_W];
    end
    for (gi = 0; gi < 4; gi = gi + 1) begin : g_mf_word
      wire                l0_used = (mf_ref[2*gi] == {FV_REFIDX_W{1'b0}});
      wire [FV_MV2_W-1:0] l0_mv = mfo_out_data[MF_MV0_LSB+gi*FV_MV2_W+:FV_MV2_W];
      assign mf_word[gi] = mf_intra ? 32'h2000_0000 : (l0_used ? {4'b0001, l0_mv} : 32'd0);
    end
  endgenerate

  wire                mf_inter = !mf_intra;
  wire                mf_pf0 = mf_inter && (mf_ref[0] != FV_REFIDX_NONE);
  wire                mf_pf1 = mf_inter && (mf_ref[1] != FV_REFIDX_NONE);
  wire [ FV_MV_W-1:0] mf_mvy0 = mfo_out_data[MF_MV0_LSB+FV_MV_Y_LSB+:FV_MV_W];
  wire [ FV_MV_W-1:0] mf_mvy1 = mfo_out_data[MF_MVY1_LSB+:FV_MV_W];

  // ---------------------------------------------------------------- motion report
  reg                 nbr_mot_valid_q;  // report event
  reg  [FV_MOT_W-1:0] nbr_mot_data_q;  // report record
  wire                mot_send = wc_s1_q && (wc_ft != FV_FTYPE_I);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nbr_mot_valid_q <= 1'b0;
    end else begin
      nbr_mot_valid_q <= mot_send;
    end
  end

  always @(posedge clk) begin
    if (mot_send) begin
      nbr_mot_data_q <= {
        mf_pf1 ? mf_mvy1 : {FV_MV_W{1'b0}},
        mf_pf0 ? mf_mvy0 : {FV_MV_W{1'b0}},
        mf_pf1,
        mf_pf0,
        mf_inter,
        wc_mby,
        wc_pos,
        wc_tag
      };
    end
  end

  assign nbr_sch_mot_valid = nbr_mot_valid_q;
  assign nbr_sch_mot_data  = nbr_mot_data_q;

  // ---------------------------------------------------------------- colocated hand-off
  // Combinational during s1, so that fv_nbr_colw's FIFO has taken the record before the next
  // coding-final write-back can be accepted (str_cw_room is then up to date).
  assign str_cw_valid      = wc_s1_q;
  assign str_cw_mbh        = wc_mbh;
  assign str_cw_rec        = {mf_word[3], mf_word[2], mf_word[1], mf_word[0]};

endmodule
