// fv_nbr_qry: query service of nbr (doc/nbr.rst, query service).
// Function: one-entry input registers for the predictor (pq), context (cq), MVP (mq) and
//   total_coeff (nq) queries; a round-robin arbiter grants one eligible query per cycle (free
//   response credit, no write-back in progress, colocated record present for a B-frame cq);
//   the pipeline Q0 (storage read, FIN) -> Q1 (neighbors, coding-final override, availability)
//   -> Q2 (predictor sources, stage A of eight fv_nbr_mvp) -> Q3 (predictors, P_Skip and
//   direct, response records) -> response FIFOs (capacity 3, registered output).
// Latency: a query transferred at edge t is granted at edge t + 1 at the earliest and its
//   response is valid from edge t + 4.
// Handshakes: every query and response interface is valid/ready; *_ready of a query is its
//   input register's empty flag; responses of one kind leave in query order.
// Reset: rst_n clears the input registers, the pipeline valids, the credits and the FIFOs.
module fv_nbr_qry #(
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
  ime_nbr_pq_valid,
  ime_nbr_pq_ready,
  ime_nbr_pq_data,
  ime_nbr_pr_valid,
  ime_nbr_pr_ready,
  ime_nbr_pr_data,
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
  tq_nbr_nq_valid,
  tq_nbr_nq_ready,
  tq_nbr_nq_data,
  tq_nbr_nr_valid,
  tq_nbr_nr_ready,
  tq_nbr_nr_data,
  nbr_sb_me_nxt,
  nbr_sb_cf_nxt,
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
  col_head_ok,
  col_pop,
  col_rdata,
  qry_gnt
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

  // Query kinds (arbiter requester index, one-hot bit)
  localparam integer NKIND = 4;
  localparam integer K_PQ = 0;  // 16x16 predictor (ime)
  localparam integer K_CQ = 1;  // context (md)
  localparam integer K_MQ = 2;  // MVP (md)
  localparam integer K_NQ = 3;  // total_coeff (tq)

  localparam integer CRED_W = 2;  // response credits per kind
  localparam [CRED_W-1:0] CRED_MAX = 2'd3;  // response FIFO capacity

  // Neighbor data widths (fv_nbr_store): motion element = {MV, REF}
  localparam integer EL_W = FV_REFIDX_W + FV_MV2_W;
  localparam integer EY_W = 16 * FV_PIX_W;
  localparam integer EC_W = 8 * FV_PIX_W;
  localparam integer NNZ8_W = 8 * FV_NNZ_W;
  localparam integer I4M4_W = 4 * FV_I4M_W;
  localparam integer EDGE_W = FV_NCR_W - FV_NCR_TOP_LSB;  // TOP .. TLCR of FV_NCR

  // Predictor neighbor sources
  localparam integer SRC_W = 4;
  localparam [SRC_W-1:0] SRC_AQ1 = 4'd0;
  localparam [SRC_W-1:0] SRC_AQ3 = 4'd1;
  localparam [SRC_W-1:0] SRC_BQ2 = 4'd2;
  localparam [SRC_W-1:0] SRC_BQ3 = 4'd3;
  localparam [SRC_W-1:0] SRC_CQ2 = 4'd4;
  localparam [SRC_W-1:0] SRC_DQ3 = 4'd5;
  localparam [SRC_W-1:0] SRC_CUR0 = 4'd6;
  localparam [SRC_W-1:0] SRC_CUR1 = 4'd7;
  localparam [SRC_W-1:0] SRC_CUR2 = 4'd8;
  localparam [SRC_W-1:0] SRC_NONE = 4'd9;

  // Directional rule codes of fv_nbr_mvp
  localparam [1:0] DIR_NONE = 2'd0;
  localparam [1:0] DIR_A = 2'd1;
  localparam [1:0] DIR_B = 2'd2;
  localparam [1:0] DIR_C = 2'd3;

  localparam [I4M4_W-1:0] I4M_DC4 = {4{FV_I4_DC}};  // four modes 2 (DC)

  // Elaboration-time parameter checks
  generate
    if ((FV_MV2_W != 28) || (FV_REFIDX_W != 2) || (FV_I4M_W != 4) || (FV_NNZ_W != 5) ||
        (EDGE_W != 2 * EY_W + 4 * FV_PIX_W + 4 * EC_W + 3 * FV_PIX_W) ||
        (FV_NCR_TOP_LSB != FV_NCR_I4A_LSB + 2 * I4M4_W) ||
        (FV_NCR_I4A_LSB != FV_NCR_DMV_LSB + 8 * FV_MV2_W)) begin : g_bad_layout
      $error("fv_nbr_qry: the FV_NCR layout or the widths differ from those assumed");
    end
  endgenerate

  // Clock and reset
  input wire clk;  // core clock
  input wire rst_n;  // core reset, active low, asynchronous
  // 16x16 predictor query and response (ime)
  input wire ime_nbr_pq_valid;  // query offered
  output wire ime_nbr_pq_ready;  // input register empty
  input wire [FV_MBH_W-1:0] ime_nbr_pq_data;  // MB header
  output wire ime_nbr_pr_valid;  // response offered
  input wire ime_nbr_pr_ready;  // ime takes it
  output wire [FV_NPR_W-1:0] ime_nbr_pr_data;  // record FV_NPR
  // Context query and response (md)
  input wire md_nbr_cq_valid;  // query offered
  output wire md_nbr_cq_ready;  // input register empty
  input wire [FV_MBH_W-1:0] md_nbr_cq_data;  // MB header
  output wire md_nbr_cr_valid;  // response offered
  input wire md_nbr_cr_ready;  // md takes it
  output wire [FV_NCR_W-1:0] md_nbr_cr_data;  // record FV_NCR
  // MVP query and response (md)
  input wire md_nbr_mq_valid;  // query offered
  output wire md_nbr_mq_ready;  // input register empty
  input wire [FV_NMQ_W-1:0] md_nbr_mq_data;  // record FV_NMQ
  output wire md_nbr_mr_valid;  // response offered
  input wire md_nbr_mr_ready;  // md takes it
  output wire [FV_NMR_W-1:0] md_nbr_mr_data;  // record FV_NMR
  // total_coeff query and response (tq)
  input wire tq_nbr_nq_valid;  // query offered
  output wire tq_nbr_nq_ready;  // input register empty
  input wire [FV_MBH_W-1:0] tq_nbr_nq_data;  // MB header
  output wire tq_nbr_nr_valid;  // response offered
  input wire tq_nbr_nr_ready;  // tq takes it
  output wire [FV_NNR_W-1:0] tq_nbr_nr_data;  // record FV_NNR
  // Scoreboard counters (fv_nbr_store)
  input wire [FV_TAG_N*(FV_POS_W+1)-1:0] nbr_sb_me_nxt;  // ME-final, per tag
  input wire [FV_TAG_N*(FV_POS_W+1)-1:0] nbr_sb_cf_nxt;  // coding-final, per tag
  // Storage read port (fv_nbr_store); neighbor fields valid the cycle after str_rd_en
  input wire str_busy;  // a write-back owns the storage
  output wire str_rd_en;  // read at this edge
  output wire [FV_MBX_W-1:0] str_rd_mbx;  // MB column
  output wire [FV_GROW_W-1:0] str_rd_grow;  // group row
  input wire [4*EL_W-1:0] str_a_mot;  // A: (q1, L0), (q1, L1), (q3, L0), (q3, L1)
  input wire [I4M4_W-1:0] str_a_i4m;  // A: modes of blocks 5, 7, 13, 15
  input wire str_a_pcm;  // A: I_PCM
  input wire [NNZ8_W-1:0] str_a_nnz;  // A: right-column total_coeff
  input wire [EY_W-1:0] str_a_ey;  // A: right luma column
  input wire [EC_W-1:0] str_a_ecb;  // A: right Cb column
  input wire [EC_W-1:0] str_a_ecr;  // A: right Cr column
  input wire [4*EL_W-1:0] str_b_mot;  // B: (q2, L0), (q2, L1), (q3, L0), (q3, L1)
  input wire [I4M4_W-1:0] str_b_i4m;  // B: modes of blocks 10, 11, 14, 15
  input wire str_b_pcm;  // B: I_PCM
  input wire [NNZ8_W-1:0] str_b_nnz;  // B: bottom-row total_coeff
  input wire [EY_W-1:0] str_b_ey;  // B: bottom luma row
  input wire [EC_W-1:0] str_b_ecb;  // B: bottom Cb row
  input wire [EC_W-1:0] str_b_ecr;  // B: bottom Cr row
  input wire [2*EL_W-1:0] str_c_mot;  // C: (q2, L0), (q2, L1)
  input wire str_c_pcm;  // C: I_PCM
  input wire [4*FV_PIX_W-1:0] str_c_ey;  // C: first four bottom luma samples
  input wire [2*EL_W-1:0] str_d_mot;  // D: (q3, L0), (q3, L1)
  input wire str_d_pcm;  // D: I_PCM
  input wire [FV_PIX_W-1:0] str_d_y;  // D: corner luma sample
  input wire [FV_PIX_W-1:0] str_d_cb;  // D: corner Cb sample
  input wire [FV_PIX_W-1:0] str_d_cr;  // D: corner Cr sample
  // Colocated buffer (fv_nbr_colr)
  input wire col_head_ok;  // the head record is filled
  output wire col_pop;  // pop the head at this edge (read it)
  input wire [127:0] col_rdata;  // the popped record, the cycle after col_pop
  // Grant (bound checker)
  output wire [NKIND-1:0] qry_gnt;  // one-hot grant of this cycle

  genvar gi;

  // ---------------------------------------------------------------- input registers
  reg [NKIND-1:0] in_v_q;  // input register full, per kind
  reg [FV_MBH_W-1:0] in_pq_q;  // predictor query
  reg [FV_MBH_W-1:0] in_cq_q;  // context query
  reg [FV_NMQ_W-1:0] in_mq_q;  // MVP query
  reg [FV_MBH_W-1:0] in_nq_q;  // total_coeff query

  wire [NKIND-1:0] in_fire = {
    tq_nbr_nq_valid && !in_v_q[K_NQ],
    md_nbr_mq_valid && !in_v_q[K_MQ],
    md_nbr_cq_valid && !in_v_q[K_CQ],
    ime_nbr_pq_valid && !in_v_q[K_PQ]
  };
  wire [NKIND-1:0] gnt;

  assign ime_nbr_pq_ready = !in_v_q[K_PQ];
  assign md_nbr_cq_ready  = !in_v_q[K_CQ];
  assign md_nbr_mq_ready  = !in_v_q[K_MQ];
  assign tq_nbr_nq_ready  = !in_v_q[K_NQ];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_v_q <= {NKIND{1'b0}};
    end else begin
      in_v_q <= (in_v_q & ~gnt) | in_fire;
    end
  end

  always @(posedge clk) begin
    if (in_fire[K_PQ]) begin
      in_pq_q <= ime_nbr_pq_data;
    end
    if (in_fire[K_CQ]) begin
      in_cq_q <= md_nbr_cq_data;
    end
    if (in_fire[K_MQ]) begin
      in_mq_q <= md_nbr_mq_data;
    end
    if (in_fire[K_NQ]) begin
      in_nq_q <= tq_nbr_nq_data;
    end
  end

  // ---------------------------------------------------------------- Q0: eligibility, grant
  reg [CRED_W-1:0] cred_q[0:NKIND-1];  // granted queries whose response has not left
  wire [NKIND-1:0] out_fire;  // response transfer per kind

  wire [FV_MBH_W-1:0] mq_mbh = in_mq_q[FV_NMQ_MBH_LSB+:FV_NMQ_MBH_W];
  wire cq_is_b = (in_cq_q[FV_MBH_FT_LSB+:FV_MBH_FT_W] == FV_FTYPE_B);
  wire [NKIND-1:0] elig;

  generate
    for (gi = 0; gi < NKIND; gi = gi + 1) begin : g_elig
      wire col_ok = (gi != K_CQ) || !cq_is_b || col_head_ok;
      assign elig[gi] = in_v_q[gi] && (cred_q[gi] != CRED_MAX) && !str_busy && col_ok;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cred_q[gi] <= {CRED_W{1'b0}};
        end else if (gnt[gi] != out_fire[gi]) begin
          cred_q[gi] <= gnt[gi] ? (cred_q[gi] + 1'b1) : (cred_q[gi] - 1'b1);
        end
      end
    end
  endgenerate

  wire gnt_any = (gnt != {NKIND{1'b0}});

  fv_arb_rr #(
    .N(NKIND)
  ) u_arb (
    .clk     (clk),
    .rst_n   (rst_n),
    .arb_req (elig),
    .arb_gnt (gnt),
    .arb_take(gnt_any),
    .arb_lock(1'b0)
  );

  assign qry_gnt = gnt;

  // Granted MB header (one-hot multiplexer)
  wire [FV_MBH_W-1:0] g_mbh = ({FV_MBH_W{gnt[K_PQ]}} & in_pq_q) |
                              ({FV_MBH_W{gnt[K_CQ]}} & in_cq_q) |
                              ({FV_MBH_W{gnt[K_MQ]}} & mq_mbh) |
                              ({FV_MBH_W{gnt[K_NQ]}} & in_nq_q);
  wire [FV_TAG_W-1:0] g_tag = g_mbh[FV_MBH_TAG_LSB+:FV_MBH_TAG_W];
  wire g_depv = g_mbh[FV_MBH_DEPV_LSB];
  wire [FV_POS_W-1:0] g_dep = g_mbh[FV_MBH_DEP_LSB+:FV_MBH_DEP_W];
  reg [FV_POS_W:0] g_me_cnt;  // ME-final counter of the granted tag
  reg [FV_POS_W:0] g_cf_cnt;  // coding-final counter of the granted tag
  integer ti;
  always @(*) begin
    g_me_cnt = nbr_sb_me_nxt[0+:FV_POS_W+1];
    g_cf_cnt = nbr_sb_cf_nxt[0+:FV_POS_W+1];
    for (ti = 1; ti < FV_TAG_N; ti = ti + 1) begin
      if (g_tag == ti[FV_TAG_W-1:0]) begin
        g_me_cnt = nbr_sb_me_nxt[ti*(FV_POS_W+1)+:FV_POS_W+1];
        g_cf_cnt = nbr_sb_cf_nxt[ti*(FV_POS_W+1)+:FV_POS_W+1];
      end
    end
  end
  wire [FV_POS_W:0] g_cnt = gnt[K_PQ] ? g_me_cnt : g_cf_cnt;
  wire              g_fin = !g_depv || (g_cnt > {1'b0, g_dep});

  assign str_rd_en   = gnt_any;
  assign str_rd_mbx  = g_mbh[FV_MBH_MBX_LSB+:FV_MBH_MBX_W];
  assign str_rd_grow = g_mbh[FV_MBH_GROW_LSB+:FV_MBH_GROW_W];
  assign col_pop     = gnt[K_CQ] && cq_is_b;

  // ---------------------------------------------------------------- Q1 registers
  reg                     q1_v_q;  // stage valid
  reg [        NKIND-1:0] q1_kind_q;  // query kind, one-hot
  reg [   FV_FTYPE_W-1:0] q1_ft_q;  // frame type
  reg [     FV_AVL_W-1:0] q1_avl_q;  // neighbor availability
  reg [      FV_PT_W-1:0] q1_pt_q;  // partition type (mq)
  reg                     q1_fin_q;  // FIN
  reg                     q1_col_q;  // colocated record read (cq of a B frame)
  reg [8*FV_REFIDX_W-1:0] q1_cref_q;  // current MB's REF[2q + l] (mq)
  reg [   8*FV_MV2_W-1:0] q1_cmv_q;  // current MB's MV[2q + l] (mq)

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q1_v_q <= 1'b0;
    end else begin
      q1_v_q <= gnt_any;
    end
  end

  always @(posedge clk) begin
    if (gnt_any) begin
      q1_kind_q <= gnt;
      q1_ft_q   <= g_mbh[FV_MBH_FT_LSB+:FV_MBH_FT_W];
      q1_avl_q  <= g_mbh[FV_MBH_AVL_LSB+:FV_MBH_AVL_W];
      q1_pt_q   <= in_mq_q[FV_NMQ_PT_LSB+:FV_NMQ_PT_W];
      q1_fin_q  <= g_fin;
      q1_col_q  <= col_pop;
      q1_cref_q <= in_mq_q[FV_NMQ_REF_LSB+:8*FV_NMQ_REF_W];
      q1_cmv_q  <= in_mq_q[FV_NMQ_MV_LSB+:8*FV_NMQ_MV_W];
    end
  end

  // ---------------------------------------------------------------- Q1: neighbors
  wire av_a = q1_avl_q[FV_AVL_A];
  wire av_b = q1_avl_q[FV_AVL_B];
  wire av_c = q1_avl_q[FV_AVL_C];
  wire av_d = q1_avl_q[FV_AVL_D];
  wire use_cf = !q1_kind_q[K_PQ];  // coding-final form: I_PCM neighbors are intra

  localparam [EL_W-1:0] EL_INTRA = {{FV_MV2_W{1'b0}}, FV_REFIDX_NONE};

  // Motion element after availability and the coding-final I_PCM override
  function [EL_W-1:0] el_fix;
    input [EL_W-1:0] el;
    input av;
    input pcm_intra;
    begin
      el_fix = (!av || pcm_intra) ? EL_INTRA : el;
    end
  endfunction

  wire [EL_W-1:0] n1_el[0:11];  // A 0..3, B 4..7, C 8..9, D 10..11
  generate
    for (gi = 0; gi < 4; gi = gi + 1) begin : g_n1_ab
      assign n1_el[gi]   = el_fix(str_a_mot[gi*EL_W+:EL_W], av_a, use_cf && str_a_pcm);
      assign n1_el[4+gi] = el_fix(str_b_mot[gi*EL_W+:EL_W], av_b, use_cf && str_b_pcm);
    end
    for (gi = 0; gi < 2; gi = gi + 1) begin : g_n1_cd
      assign n1_el[8+gi]  = el_fix(str_c_mot[gi*EL_W+:EL_W], av_c, use_cf && str_c_pcm);
      assign n1_el[10+gi] = el_fix(str_d_mot[gi*EL_W+:EL_W], av_d, use_cf && str_d_pcm);
    end
  endgenerate

  wire [I4M4_W-1:0] n1_i4a = !av_a ? {I4M4_W{1'b0}} : (str_a_pcm ? I4M_DC4 : str_a_i4m);
  wire [I4M4_W-1:0] n1_i4b = !av_b ? {I4M4_W{1'b0}} : (str_b_pcm ? I4M_DC4 : str_b_i4m);
  wire [EDGE_W-1:0] n1_edge = {
    av_d ? str_d_cr : {FV_PIX_W{1'b0}},
    av_d ? str_d_cb : {FV_PIX_W{1'b0}},
    av_a ? str_a_ecr : {EC_W{1'b0}},
    av_a ? str_a_ecb : {EC_W{1'b0}},
    av_b ? str_b_ecr : {EC_W{1'b0}},
    av_b ? str_b_ecb : {EC_W{1'b0}},
    av_a ? str_a_ey : {EY_W{1'b0}},
    av_d ? str_d_y : {FV_PIX_W{1'b0}},
    av_c ? str_c_ey : {(4 * FV_PIX_W) {1'b0}},
    av_b ? str_b_ey : {EY_W{1'b0}}
  };
  wire [NNZ8_W-1:0] n1_na = av_a ? str_a_nnz : {NNZ8_W{1'b0}};
  wire [NNZ8_W-1:0] n1_nb = av_b ? str_b_nnz : {NNZ8_W{1'b0}};

  // colZeroFlag per quadrant: word q has L0 = 1, INTRA = 0 and both components in -1..1
  function small_mv;
    input [FV_MV_W-1:0] c;
    begin
      small_mv = (c == {FV_MV_W{1'b0}}) || (c == {{(FV_MV_W - 1) {1'b0}}, 1'b1}) ||
        (c == {FV_MV_W{1'b1}});
    end
  endfunction

  wire [3:0] n1_colz;
  generate
    for (gi = 0; gi < 4; gi = gi + 1) begin : g_colz
      wire [29:0] w = col_rdata[gi*32+:30];  // bits 31:30 reserved
      assign n1_colz[gi] = q1_col_q && w[28] && !w[29] && small_mv(w[13:0]) && small_mv(w[27:14]);
    end
  endgenerate

  // ---------------------------------------------------------------- Q2 registers
  reg                     q2_v_q;  // stage valid
  reg [        NKIND-1:0] q2_kind_q;
  reg [   FV_FTYPE_W-1:0] q2_ft_q;
  reg [     FV_AVL_W-1:0] q2_avl_q;
  reg [      FV_PT_W-1:0] q2_pt_q;
  reg                     q2_fin_q;
  reg [8*FV_REFIDX_W-1:0] q2_cref_q;
  reg [   8*FV_MV2_W-1:0] q2_cmv_q;
  reg [         EL_W-1:0] q2_el_q                [0:11];  // neighbor elements
  reg [       I4M4_W-1:0] q2_i4a_q;
  reg [       I4M4_W-1:0] q2_i4b_q;
  reg [       EDGE_W-1:0] q2_edge_q;
  reg [       NNZ8_W-1:0] q2_na_q;
  reg [       NNZ8_W-1:0] q2_nb_q;
  reg [              3:0] q2_colz_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q2_v_q <= 1'b0;
    end else begin
      q2_v_q <= q1_v_q;
    end
  end

  always @(posedge clk) begin
    if (q1_v_q) begin
      q2_kind_q <= q1_kind_q;
      q2_ft_q   <= q1_ft_q;
      q2_avl_q  <= q1_avl_q;
      q2_pt_q   <= q1_pt_q;
      q2_fin_q  <= q1_fin_q;
      q2_cref_q <= q1_cref_q;
      q2_cmv_q  <= q1_cmv_q;
      q2_i4a_q  <= n1_i4a;
      q2_i4b_q  <= n1_i4b;
      q2_edge_q <= n1_edge;
      q2_na_q   <= n1_na;
      q2_nb_q   <= n1_nb;
      q2_colz_q <= n1_colz;
    end
  end

  generate
    for (gi = 0; gi < 12; gi = gi + 1) begin : g_q2_el
      always @(posedge clk) begin
        if (q1_v_q) begin
          q2_el_q[gi] <= n1_el[gi];
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------- Q2: predictor inputs
  wire               is_mq = q2_kind_q[K_MQ];
  wire [FV_PT_W-1:0] pt_eff = is_mq ? q2_pt_q : FV_PT_16X16;

  // Neighbor source of a predictor: {available, element} for list l
  function [EL_W:0] src_el;
    input [SRC_W-1:0] src;
    input integer l;
    begin
      case (src)
        SRC_AQ1: src_el = {q2_avl_q[FV_AVL_A], q2_el_q[0+l]};
        SRC_AQ3: src_el = {q2_avl_q[FV_AVL_A], q2_el_q[2+l]};
        SRC_BQ2: src_el = {q2_avl_q[FV_AVL_B], q2_el_q[4+l]};
        SRC_BQ3: src_el = {q2_avl_q[FV_AVL_B], q2_el_q[6+l]};
        SRC_CQ2: src_el = {q2_avl_q[FV_AVL_C], q2_el_q[8+l]};
        SRC_DQ3: src_el = {q2_avl_q[FV_AVL_D], q2_el_q[10+l]};
        SRC_CUR0:
        src_el = {
          1'b1, q2_cmv_q[(0+l)*FV_MV2_W+:FV_MV2_W], q2_cref_q[(0+l)*FV_REFIDX_W+:FV_REFIDX_W]
        };
        SRC_CUR1:
        src_el = {
          1'b1, q2_cmv_q[(2+l)*FV_MV2_W+:FV_MV2_W], q2_cref_q[(2+l)*FV_REFIDX_W+:FV_REFIDX_W]
        };
        SRC_CUR2:
        src_el = {
          1'b1, q2_cmv_q[(4+l)*FV_MV2_W+:FV_MV2_W], q2_cref_q[(4+l)*FV_REFIDX_W+:FV_REFIDX_W]
        };
        default: src_el = {1'b0, EL_INTRA};
      endcase
    end
  endfunction

  // Partition table (doc/nbr.rst, neighbor sources): {A, B, C, D, directional rule}
  function [4*SRC_W+1:0] ptab;
    input [FV_PT_W-1:0] pt;
    input integer k;
    begin
      ptab = {SRC_NONE, SRC_NONE, SRC_NONE, SRC_NONE, DIR_NONE};
      case (pt)
        FV_PT_16X16: begin
          if (k == 0) ptab = {SRC_AQ1, SRC_BQ2, SRC_CQ2, SRC_DQ3, DIR_NONE};
        end
        FV_PT_16X8: begin
          if (k == 0) ptab = {SRC_AQ1, SRC_BQ2, SRC_CQ2, SRC_DQ3, DIR_B};
          else if (k == 1) ptab = {SRC_AQ3, SRC_CUR0, SRC_NONE, SRC_AQ1, DIR_A};
        end
        FV_PT_8X16: begin
          if (k == 0) ptab = {SRC_AQ1, SRC_BQ2, SRC_BQ3, SRC_DQ3, DIR_A};
          else if (k == 1) ptab = {SRC_CUR0, SRC_BQ3, SRC_CQ2, SRC_BQ2, DIR_C};
        end
        default: begin
          if (k == 0) ptab = {SRC_AQ1, SRC_BQ2, SRC_BQ3, SRC_DQ3, DIR_NONE};
          else if (k == 1) ptab = {SRC_CUR0, SRC_BQ3, SRC_CQ2, SRC_BQ2, DIR_NONE};
          else if (k == 2) ptab = {SRC_AQ3, SRC_CUR0, SRC_CUR1, SRC_AQ1, DIR_NONE};
          else ptab = {SRC_CUR2, SRC_CUR1, SRC_NONE, SRC_CUR0, DIR_NONE};
        end
      endcase
    end
  endfunction

  // First quadrant of partition k of PT, and whether the partition exists
  function [2:0] pquad;
    input [FV_PT_W-1:0] pt;
    input integer k;
    begin
      case (pt)
        FV_PT_16X16: pquad = {k == 0, 2'd0};
        FV_PT_16X8:  pquad = {k < 2, (k == 1) ? 2'd2 : 2'd0};
        FV_PT_8X16:  pquad = {k < 2, (k == 1) ? 2'd1 : 2'd0};
        default:     pquad = {1'b1, k[1:0]};
      endcase
    end
  endfunction

  wire [FV_MV2_W-1:0] mvp_out[0:7];  // predictor of partition k, list l at 2k + l

  generate
    for (gi = 0; gi < 8; gi = gi + 1) begin : g_mvp
      localparam integer PK = gi / 2;
      localparam integer PL = gi % 2;
      wire [4*SRC_W+1:0] tab = ptab(pt_eff, PK);
      wire [EL_W:0] na = src_el(tab[3*SRC_W+2+:SRC_W], PL);
      wire [EL_W:0] nb = src_el(tab[2*SRC_W+2+:SRC_W], PL);
      wire [EL_W:0] nc = src_el(tab[SRC_W+2+:SRC_W], PL);
      wire [EL_W:0] nd = src_el(tab[2+:SRC_W], PL);
      wire [2:0] part_q = pquad(pt_eff, PK);
      wire [FV_REFIDX_W-1:0] cref0 = q2_cref_q[(0+PL)*FV_REFIDX_W+:FV_REFIDX_W];
      wire [FV_REFIDX_W-1:0] cref1 = q2_cref_q[(2+PL)*FV_REFIDX_W+:FV_REFIDX_W];
      wire [FV_REFIDX_W-1:0] cref2 = q2_cref_q[(4+PL)*FV_REFIDX_W+:FV_REFIDX_W];
      wire [FV_REFIDX_W-1:0] cref3 = q2_cref_q[(6+PL)*FV_REFIDX_W+:FV_REFIDX_W];
      wire [FV_REFIDX_W-1:0] cur_ref = part_q[1] ? (part_q[0] ? cref3 : cref2) :
        (part_q[0] ? cref1 : cref0);
      // predictor and context queries: refIdx 0 (k = 0 only); MVP: the partition's refIdx
      wire [FV_REFIDX_W-1:0] tgt = is_mq ? (part_q[2] ? cur_ref : FV_REFIDX_NONE) :
                                   ((PK == 0) ? {FV_REFIDX_W{1'b0}} : FV_REFIDX_NONE);

      fv_nbr_mvp u_mvp (
        .clk      (clk),
        .mvp_en   (q2_v_q),
        .mvp_dir  (tab[1:0]),
        .mvp_tgt  (tgt),
        .mvp_a_av (na[EL_W]),
        .mvp_a_ref(na[0+:FV_REFIDX_W]),
        .mvp_a_mv (na[FV_REFIDX_W+:FV_MV2_W]),
        .mvp_b_av (nb[EL_W]),
        .mvp_b_ref(nb[0+:FV_REFIDX_W]),
        .mvp_b_mv (nb[FV_REFIDX_W+:FV_MV2_W]),
        .mvp_c_av (nc[EL_W]),
        .mvp_c_ref(nc[0+:FV_REFIDX_W]),
        .mvp_c_mv (nc[FV_REFIDX_W+:FV_MV2_W]),
        .mvp_d_av (nd[EL_W]),
        .mvp_d_ref(nd[0+:FV_REFIDX_W]),
        .mvp_d_mv (nd[FV_REFIDX_W+:FV_MV2_W]),
        .mvp_out  (mvp_out[gi])
      );
    end
  endgenerate

  // P_Skip and direct conditions (cq)
  localparam [FV_REFIDX_W-1:0] REF0 = {FV_REFIDX_W{1'b0}};
  wire       zero_a = (q2_el_q[0] == {EL_W{1'b0}});  // A.q1 L0: refIdx 0 and MV (0, 0)
  wire       zero_b = (q2_el_q[4] == {EL_W{1'b0}});  // B.q2 L0: refIdx 0 and MV (0, 0)
  wire       n2_skip_zero = !q2_avl_q[FV_AVL_A] || !q2_avl_q[FV_AVL_B] || zero_a || zero_b;
  wire [1:0] n2_dref;  // refIdxL = 0 from the neighbors (MinPositive of 0 and -1 values)
  generate
    for (gi = 0; gi < 2; gi = gi + 1) begin : g_dref
      wire [FV_REFIDX_W-1:0] c_sub = q2_avl_q[FV_AVL_C] ? q2_el_q[8+gi][0+:FV_REFIDX_W] :
        q2_el_q[10+gi][0+:FV_REFIDX_W];
      assign n2_dref[gi] = (q2_el_q[0+gi][0+:FV_REFIDX_W] == REF0) ||
        (q2_el_q[4+gi][0+:FV_REFIDX_W] == REF0) || (c_sub == REF0);
    end
  endgenerate

  // ---------------------------------------------------------------- Q3 registers
  reg                  q3_v_q;  // stage valid
  reg [     NKIND-1:0] q3_kind_q;
  reg [FV_FTYPE_W-1:0] q3_ft_q;
  reg                  q3_fin_q;
  reg [    I4M4_W-1:0] q3_i4a_q;
  reg [    I4M4_W-1:0] q3_i4b_q;
  reg [    EDGE_W-1:0] q3_edge_q;
  reg [    NNZ8_W-1:0] q3_na_q;
  reg [    NNZ8_W-1:0] q3_nb_q;
  reg [           3:0] q3_colz_q;
  reg                  q3_skip_zero_q;  // P_Skip MV is 0
  reg [           1:0] q3_dref_q;  // direct refIdxL is 0

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q3_v_q <= 1'b0;
    end else begin
      q3_v_q <= q2_v_q;
    end
  end

  always @(posedge clk) begin
    if (q2_v_q) begin
      q3_kind_q      <= q2_kind_q;
      q3_ft_q        <= q2_ft_q;
      q3_fin_q       <= q2_fin_q;
      q3_i4a_q       <= q2_i4a_q;
      q3_i4b_q       <= q2_i4b_q;
      q3_edge_q      <= q2_edge_q;
      q3_na_q        <= q2_na_q;
      q3_nb_q        <= q2_nb_q;
      q3_colz_q      <= q2_colz_q;
      q3_skip_zero_q <= n2_skip_zero;
      q3_dref_q      <= n2_dref;
    end
  end

  // ---------------------------------------------------------------- Q3: responses
  wire ft_b = (q3_ft_q == FV_FTYPE_B);
  wire ft_p = (q3_ft_q == FV_FTYPE_P);
  wire dzero = !q3_dref_q[0] && !q3_dref_q[1];  // directZero: both lists from -1 to 0

  wire [FV_NPR_W-1:0] pr_rec = {q3_fin_q, ft_b ? mvp_out[1] : {FV_MV2_W{1'b0}}, mvp_out[0]};

  wire [FV_NCR_W-1:0] cr_rec;
  assign cr_rec[FV_NCR_FIN_LSB] = q3_fin_q;
  assign cr_rec[FV_NCR_SKMV_LSB+:FV_NCR_SKMV_W] = (ft_p && !q3_skip_zero_q) ? mvp_out[0] :
    {FV_MV2_W{1'b0}};
  generate
    for (gi = 0; gi < 2; gi = gi + 1) begin : g_cr_dref
      assign cr_rec[FV_NCR_DREF_LSB+gi*FV_REFIDX_W+:FV_REFIDX_W] =
        (ft_b && (dzero || q3_dref_q[gi])) ? REF0 : FV_REFIDX_NONE;
    end
    for (gi = 0; gi < 8; gi = gi + 1) begin : g_cr_dmv
      wire use_mvp = ft_b && !dzero && q3_dref_q[gi%2] && !q3_colz_q[gi/2];
      assign cr_rec[FV_NCR_DMV_LSB+gi*FV_MV2_W+:FV_MV2_W] = use_mvp ? mvp_out[gi%2] :
        {FV_MV2_W{1'b0}};
    end
  endgenerate
  assign cr_rec[FV_NCR_I4A_LSB+:2*I4M4_W] = {q3_i4b_q, q3_i4a_q};
  assign cr_rec[FV_NCR_TOP_LSB+:EDGE_W]   = q3_edge_q;

  wire [FV_NMR_W-1:0] mr_rec;
  generate
    for (gi = 0; gi < 8; gi = gi + 1) begin : g_mr
      assign mr_rec[FV_NMR_MVP_LSB+gi*FV_MV2_W+:FV_MV2_W] = mvp_out[gi];
    end
  endgenerate

  wire [FV_NNR_W-1:0] nr_rec = {q3_nb_q, q3_na_q};

  // ---------------------------------------------------------------- response FIFOs
  wire [NKIND-1:0] rsp_in_ready;  // room (always, by the credits; checked by the checker)
  wire [1:0] rsp_level[0:NKIND-1];
  wire [NKIND-1:0] rsp_valid;
  wire [NKIND-1:0] rsp_ready = {
    tq_nbr_nr_ready, md_nbr_mr_ready, md_nbr_cr_ready, ime_nbr_pr_ready
  };

  assign out_fire = rsp_valid & rsp_ready;

  fv_fifo_sync #(
    .WIDTH  (FV_NPR_W),
    .DEPTH  (2),
    .OUT_REG(1),
    .LEVEL_W(2)
  ) u_pr_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (q3_v_q && q3_kind_q[K_PQ]),
    .in_ready (rsp_in_ready[K_PQ]),
    .in_data  (pr_rec),
    .out_valid(rsp_valid[K_PQ]),
    .out_ready(ime_nbr_pr_ready),
    .out_data (ime_nbr_pr_data),
    .level    (rsp_level[K_PQ])
  );

  fv_fifo_sync #(
    .WIDTH  (FV_NCR_W),
    .DEPTH  (2),
    .OUT_REG(1),
    .LEVEL_W(2)
  ) u_cr_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (q3_v_q && q3_kind_q[K_CQ]),
    .in_ready (rsp_in_ready[K_CQ]),
    .in_data  (cr_rec),
    .out_valid(rsp_valid[K_CQ]),
    .out_ready(md_nbr_cr_ready),
    .out_data (md_nbr_cr_data),
    .level    (rsp_level[K_CQ])
  );

  fv_fifo_sync #(
    .WIDTH  (FV_NMR_W),
    .DEPTH  (2),
    .OUT_REG(1),
    .LEVEL_W(2)
  ) u_mr_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (q3_v_q && q3_kind_q[K_MQ]),
    .in_ready (rsp_in_ready[K_MQ]),
    .in_data  (mr_rec),
    .out_valid(rsp_valid[K_MQ]),
    .out_ready(md_nbr_mr_ready),
    .out_data (md_nbr_mr_data),
    .level    (rsp_level[K_MQ])
  );

  fv_fifo_sync #(
    .WIDTH  (FV_NNR_W),
    .DEPTH  (2),
    .OUT_REG(1),
    .LEVEL_W(2)
  ) u_nr_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (q3_v_q && q3_kind_q[K_NQ]),
    .in_ready (rsp_in_ready[K_NQ]),
    .in_data  (nr_rec),
    .out_valid(rsp_valid[K_NQ]),
    .out_ready(tq_nbr_nr_ready),
    .out_data (tq_nbr_nr_data),
    .level    (rsp_level[K_NQ])
  );

  assign ime_nbr_pr_valid = rsp_valid[K_PQ];
  assign md_nbr_cr_valid  = rsp_valid[K_CQ];
  assign md_nbr_mr_valid  = rsp_valid[K_MQ];
  assign tq_nbr_nr_valid  = rsp_valid[K_NQ];

  // Deliberately unread: FIFO status (the credits bound the levels), fields of the header
  // and of the MVP query that no response uses
  wire unused_qry = ^{rsp_in_ready, rsp_level[0], rsp_level[1], rsp_level[2], rsp_level[3],
                      col_rdata[31:30], col_rdata[63:62], col_rdata[95:94], col_rdata[127:126]};

endmodule
