// fv_md_mvp: MVP query sequencer of mode decision's F sub-stage (doc/md.rst, Rates and MVPs,
//   MVP sequencer as built; doc/algorithms-coding.rst, B candidates): one md_nbr_mq query per
//   job, or for a B_8x8 job four queries in quadrant order with the B_Direct_8x8 / search
//   decision of each quadrant between them.
// Function: a plain job sends its REF and MV with its PT and returns the response's MVP[8]. A
//   B_8x8 job (PT 8x8) sends, for quadrant q, the chosen motion of quadrants 0..q-1 and the
//   search motion of q..3; from MVP[2q + l] it forms the mvd of the search motion, Jq(search) =
//   SATD8 + LR(QP, len_ue(sub_mb_type) + len_se of the mvds) and Jq(direct) = SATD8(direct) +
//   LR(QP, len_ue(0)); direct wins ties and needs direct usable. The result carries the chosen
//   PD (FV_PD_DIRECT for direct), REF, MV and MVD per quadrant and J_B8x8 = the saturating sum of
//   the four Jq + LR(QP, len_ue(22)).
// Latency: query valid the cycle after the job transfer; a B_8x8 quadrant takes 6 cycles from
//   its response to the next query; the result event 1 cycle after the last response (plain)
//   or 7 cycles after it (B_8x8).
// Handshakes: md_mvp_job and md_nbr_mq/mr are valid/ready streams (valid, data and ready from
//   registers); md_mvp_res_valid is a one-cycle event with its data held until the next job.
// Reset: rst_n resets the state, the counters and the valids; data registers use enables.
module fv_md_mvp #(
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
  md_mvp_job_valid,
  md_mvp_job_ready,
  md_mvp_job_b8,
  md_mvp_job_mbh,
  md_mvp_job_pt,
  md_mvp_job_pd,
  md_mvp_job_ref,
  md_mvp_job_mv,
  md_mvp_job_duse,
  md_mvp_job_dref,
  md_mvp_job_dmv,
  md_mvp_job_satd_s,
  md_mvp_job_satd_d,
  md_nbr_mq_valid,
  md_nbr_mq_ready,
  md_nbr_mq_data,
  md_nbr_mr_valid,
  md_nbr_mr_ready,
  md_nbr_mr_data,
  md_mvp_res_valid,
  md_mvp_res_mvp,
  md_mvp_res_pd,
  md_mvp_res_ref,
  md_mvp_res_mv,
  md_mvp_res_mvd,
  md_mvp_res_cost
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

  localparam integer NQ = 4;  // quadrants
  localparam integer NE = 8;  // motion elements 2q + l
  localparam integer CW = FV_COST_W;
  localparam integer MVC_W = FV_MV_W;  // MV component (quarter-pel, signed)
  localparam integer MVDC_W = FV_MVD_W;  // mvd component (signed)
  localparam integer LSE_W = 5;  // len_se of a component, at most 31
  localparam integer BITS_W = 9;  // bits of a quadrant, at most 5 + 4 x 31
  // len_ue of the codes used: sub_mb_type 0 (direct), 1 and 2 (L0, L1 search), 3 (Bi search),
  // mb_type 22 (B_8x8)
  localparam [BITS_W-1:0] BITS_SUB_DIRECT = 9'd1;
  localparam [BITS_W-1:0] BITS_SUB_SEARCH = 9'd3;
  localparam [BITS_W-1:0] BITS_SUB_BI = 9'd5;
  localparam [BITS_W-1:0] BITS_MBT_B8X8 = 9'd9;

  // Clock and reset
  input wire clk;  // clock
  input wire rst_n;  // reset, active low, asynchronous
  // Job
  input wire md_mvp_job_valid;  // job offered
  output wire md_mvp_job_ready;  // sequencer idle
  input wire md_mvp_job_b8;  // 1: B_8x8 quadrant sequence (PT 8x8)
  input wire [FV_MBH_W-1:0] md_mvp_job_mbh;  // MB header (QP)
  input wire [FV_PT_W-1:0] md_mvp_job_pt;  // partition type of a plain job
  input wire [NQ*FV_PD_W-1:0] md_mvp_job_pd;  // B_8x8: search PD of quadrant q
  input wire [NE*FV_REFIDX_W-1:0] md_mvp_job_ref;  // REF of element 2q + l (search motion)
  input wire [NE*FV_MV2_W-1:0] md_mvp_job_mv;  // MV of element 2q + l (search motion)
  input wire md_mvp_job_duse;  // B_8x8: direct motion usable
  input wire [2*FV_REFIDX_W-1:0] md_mvp_job_dref;  // B_8x8: direct refIdx of list l
  input wire [NE*FV_MV2_W-1:0] md_mvp_job_dmv;  // B_8x8: direct MV of element 2q + l
  input wire [NQ*CW-1:0] md_mvp_job_satd_s;  // B_8x8: SATD8 of the search quadrant q
  input wire [NQ*CW-1:0] md_mvp_job_satd_d;  // B_8x8: SATD8 of the direct quadrant q
  // MVP query and response (doc/interfaces.rst, Neighbor context interface)
  output reg md_nbr_mq_valid;  // query offered
  input wire md_nbr_mq_ready;  // nbr takes it
  output wire [FV_NMQ_W-1:0] md_nbr_mq_data;  // FV_NMQ
  input wire md_nbr_mr_valid;  // response offered
  output wire md_nbr_mr_ready;  // response taken
  input wire [FV_NMR_W-1:0] md_nbr_mr_data;  // FV_NMR
  // Result event
  output reg md_mvp_res_valid;  // result present (one cycle)
  output wire [NE*FV_MV2_W-1:0] md_mvp_res_mvp;  // MVP of element 2k + l
  output wire [NQ*FV_PD_W-1:0] md_mvp_res_pd;  // B_8x8: chosen PD of quadrant q
  output wire [NE*FV_REFIDX_W-1:0] md_mvp_res_ref;  // chosen REF (the job's for a plain job)
  output wire [NE*FV_MV2_W-1:0] md_mvp_res_mv;  // chosen MV (the job's for a plain job)
  output wire [NE*FV_MVD2_W-1:0] md_mvp_res_mvd;  // B_8x8: mvd of element 2q + l, else zero
  output reg [CW-1:0] md_mvp_res_cost;  // B_8x8: J_B8x8

  generate
    if ((FV_CFG_ERR != 0) || ((CFG_FME_EN != 0) && (CFG_FME_EN != 1)) ||
        (FV_MVD_W != FV_MV_W + 1)) begin : g_bad_cfg
      $error("fv_md_mvp: configuration parameters out of range");
    end
  endgenerate

  // States
  localparam integer ST_W = 3;
  localparam [ST_W-1:0] ST_IDLE = 3'd0;  // waiting for a job
  localparam [ST_W-1:0] ST_QRY = 3'd1;  // query offered
  localparam [ST_W-1:0] ST_RSP = 3'd2;  // waiting for the response
  localparam [ST_W-1:0] ST_EVAL = 3'd3;  // B_8x8 quadrant evaluation, steps 0..4
  localparam [ST_W-1:0] ST_FIN = 3'd4;  // result event next
  // Evaluation steps of a quadrant
  localparam integer TW = 3;
  localparam [TW-1:0] T_MVD = 3'd0;  // mvd registered at the end
  localparam [TW-1:0] T_LSE = 3'd1;  // len_se registered
  localparam [TW-1:0] T_BITS = 3'd2;  // bits registered
  localparam [TW-1:0] T_LR = 3'd3;  // LR(QP, bits) registered by fv_md_lr
  localparam [TW-1:0] T_J = 3'd4;  // Jq registered
  localparam [TW-1:0] T_SEL = 3'd5;  // choice applied

  reg  [          ST_W-1:0] md_mvp_st_q;
  reg  [            TW-1:0] md_mvp_t_q;
  reg  [               1:0] md_mvp_q_q;  // quadrant of a B_8x8 job
  reg                       md_mvp_b8_q;
  reg  [      FV_MBH_W-1:0] md_mvp_mbh_q;
  reg  [       FV_PT_W-1:0] md_mvp_pt_q;
  reg  [    NQ*FV_PD_W-1:0] md_mvp_spd_q;  // search PD
  reg  [NE*FV_REFIDX_W-1:0] md_mvp_ref_q;  // current motion (search, then chosen)
  reg  [   NE*FV_MV2_W-1:0] md_mvp_mv_q;
  reg  [   NE*FV_MV2_W-1:0] md_mvp_smv_q;  // search MV (kept for the mvd)
  reg  [    NQ*FV_PD_W-1:0] md_mvp_pd_q;  // chosen PD
  reg  [  NE*FV_MVD2_W-1:0] md_mvp_mvd_q;  // chosen mvd
  reg  [   NE*FV_MV2_W-1:0] md_mvp_mvp_q;  // MVP result
  reg                       md_mvp_duse_q;
  reg  [ 2*FV_REFIDX_W-1:0] md_mvp_dref_q;
  reg  [   NE*FV_MV2_W-1:0] md_mvp_dmv_q;
  reg  [         NQ*CW-1:0] md_mvp_ss_q;
  reg  [         NQ*CW-1:0] md_mvp_sd_q;
  reg  [      FV_NMR_W-1:0] md_mvp_rsp_q;  // response of the current query
  reg  [            CW-1:0] md_mvp_jsum_q;  // sum of the chosen Jq

  wire                      md_mvp_job_fire = md_mvp_job_valid && md_mvp_job_ready;
  wire                      md_mvp_rsp_fire = md_nbr_mr_valid && md_nbr_mr_ready;
  wire [       FV_QP_W-1:0] md_mvp_qp = md_mvp_mbh_q[FV_MBH_QP_LSB+:FV_MBH_QP_W];

  assign md_mvp_job_ready = (md_mvp_st_q == ST_IDLE);
  assign md_nbr_mr_ready  = (md_mvp_st_q == ST_RSP);
  assign md_nbr_mq_data   = {md_mvp_mv_q, md_mvp_ref_q, md_mvp_pt_q, md_mvp_mbh_q};
  assign md_mvp_res_mvp   = md_mvp_mvp_q;
  assign md_mvp_res_pd    = md_mvp_pd_q;
  assign md_mvp_res_ref   = md_mvp_ref_q;
  assign md_mvp_res_mv    = md_mvp_mv_q;
  assign md_mvp_res_mvd   = md_mvp_mvd_q;

  // Saturating cost add
  function automatic [CW-1:0] sat_add;
    input [CW-1:0] a;
    input [CW-1:0] b;
    reg [CW:0] s;
    begin
      s       = {1'b0, a} + {1'b0, b};
      sat_add = s[CW] ? {CW{1'b1}} : s[CW-1:0];
    end
  endfunction

  // len_se of an mvd component: 1 for 0, else 2 floor(log2 |v|) + 3 (leading-one position)
  function automatic [LSE_W-1:0] len_se;
    input [MVDC_W-1:0] v;
    reg     [MVDC_W-1:0] a;
    reg     [       3:0] lead;
    integer              kb;
    begin
      a    = v[MVDC_W-1] ? (~v + 1'b1) : v;
      lead = 4'd0;
      for (kb = 0; kb < MVDC_W; kb = kb + 1) begin
        if (a[kb]) lead = kb[3:0];
      end
      len_se = (a == {MVDC_W{1'b0}}) ? 5'd1 : {lead, 1'b0} + 5'd3;
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------------------
  wire md_mvp_last_q = (md_mvp_q_q == 2'd3);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_mvp_st_q      <= ST_IDLE;
      md_mvp_t_q       <= {TW{1'b0}};
      md_mvp_q_q       <= 2'd0;
      md_nbr_mq_valid  <= 1'b0;
      md_mvp_res_valid <= 1'b0;
    end else begin
      md_mvp_res_valid <= 1'b0;
      case (md_mvp_st_q)
        ST_IDLE: begin
          if (md_mvp_job_fire) begin
            md_mvp_st_q     <= ST_QRY;
            md_mvp_q_q      <= 2'd0;
            md_nbr_mq_valid <= 1'b1;
          end
        end
        ST_QRY: begin
          if (md_nbr_mq_ready) begin
            md_mvp_st_q     <= ST_RSP;
            md_nbr_mq_valid <= 1'b0;
          end
        end
        ST_RSP: begin
          if (md_mvp_rsp_fire) begin
            md_mvp_st_q <= md_mvp_b8_q ? ST_EVAL : ST_FIN;
            md_mvp_t_q  <= T_MVD;
          end
        end
        ST_EVAL: begin
          if (md_mvp_t_q == T_SEL) begin
            if (md_mvp_last_q) begin
              md_mvp_st_q <= ST_FIN;
            end else begin
              md_mvp_st_q     <= ST_QRY;
              md_mvp_q_q      <= md_mvp_q_q + 2'd1;
              md_nbr_mq_valid <= 1'b1;
            end
          end else begin
            md_mvp_t_q <= md_mvp_t_q + 3'd1;
          end
        end
        ST_FIN: begin
          md_mvp_st_q      <= ST_IDLE;
          md_mvp_res_valid <= 1'b1;
        end
        default: md_mvp_st_q <= ST_IDLE;
      endcase
    end
  end

  // Job registers
  always @(posedge clk) begin
    if (md_mvp_job_fire) begin
      md_mvp_b8_q   <= md_mvp_job_b8;
      md_mvp_mbh_q  <= md_mvp_job_mbh;
      md_mvp_pt_q   <= md_mvp_job_b8 ? FV_PT_8X8 : md_mvp_job_pt;
      md_mvp_spd_q  <= md_mvp_job_pd;
      md_mvp_smv_q  <= md_mvp_job_mv;
      md_mvp_duse_q <= md_mvp_job_duse;
      md_mvp_dref_q <= md_mvp_job_dref;
      md_mvp_dmv_q  <= md_mvp_job_dmv;
      md_mvp_ss_q   <= md_mvp_job_satd_s;
      md_mvp_sd_q   <= md_mvp_job_satd_d;
    end
    if (md_mvp_rsp_fire) begin
      md_mvp_rsp_q <= md_nbr_mr_data;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Quadrant evaluation: mvd, len_se, bits, LR, Jq, choice (one register stage each)
  // ---------------------------------------------------------------------------------------
  // Fields of quadrant q (element pair 2q, 2q + 1), selected by comparison with each quadrant
  reg     [   FV_PD_W-1:0] md_mvp_qpd;  // search PD
  reg     [2*FV_MV2_W-1:0] md_mvp_qsmv;  // search MV of lists 0, 1
  reg     [2*FV_MV2_W-1:0] md_mvp_qmvp;  // MVP of lists 0, 1 (response)
  reg     [        CW-1:0] md_mvp_qss;  // SATD8 search
  reg     [        CW-1:0] md_mvp_qsd;  // SATD8 direct
  integer                  kq;
  always @* begin
    md_mvp_qpd  = md_mvp_spd_q[0+:FV_PD_W];
    md_mvp_qsmv = md_mvp_smv_q[0+:2*FV_MV2_W];
    md_mvp_qmvp = md_mvp_rsp_q[0+:2*FV_MV2_W];
    md_mvp_qss  = md_mvp_ss_q[0+:CW];
    md_mvp_qsd  = md_mvp_sd_q[0+:CW];
    for (kq = 1; kq < NQ; kq = kq + 1) begin
      if (md_mvp_q_q == kq[1:0]) begin
        md_mvp_qpd  = md_mvp_spd_q[kq*FV_PD_W+:FV_PD_W];
        md_mvp_qsmv = md_mvp_smv_q[kq*2*FV_MV2_W+:2*FV_MV2_W];
        md_mvp_qmvp = md_mvp_rsp_q[kq*2*FV_MV2_W+:2*FV_MV2_W];
        md_mvp_qss  = md_mvp_ss_q[kq*CW+:CW];
        md_mvp_qsd  = md_mvp_sd_q[kq*CW+:CW];
      end
    end
  end
  wire [1:0] md_mvp_use = {
    (md_mvp_qpd == FV_PD_L1) || (md_mvp_qpd == FV_PD_BI),
    (md_mvp_qpd == FV_PD_L0) || (md_mvp_qpd == FV_PD_BI)
  };
  reg [2*FV_MVD2_W-1:0] md_mvp_qmvd_q;  // mvd of the quadrant, list l at [l FV_MVD2_W]
  reg [4*LSE_W-1:0] md_mvp_lse_q;  // len_se of the four components (zero for unused lists)
  reg [BITS_W-1:0] md_mvp_bits_q;
  reg [CW-1:0] md_mvp_js_q;  // Jq(search)
  reg [CW-1:0] md_mvp_jd_q;  // Jq(direct)
  wire [CW-1:0] md_mvp_lr;  // LR(QP, bits)
  wire [CW-1:0] md_mvp_lr_sub0;  // LR(QP, len_ue(0))
  wire [CW-1:0] md_mvp_lr_mbt;  // LR(QP, len_ue(22))
  wire md_mvp_lr_vld;
  wire md_mvp_lr0_vld;
  wire md_mvp_lrm_vld;
  integer kl;  // list, mvd block
  integer kc;  // component, mvd block
  integer kn;  // list, len_se block
  integer kd;  // component, len_se block

  // mvd = MV - MVP per component, from sign-extended components
  reg [2*FV_MVD2_W-1:0] md_mvp_mvd_s0;
  always @* begin
    for (kl = 0; kl < 2; kl = kl + 1) begin
      for (kc = 0; kc < 2; kc = kc + 1) begin
        md_mvp_mvd_s0[kl*FV_MVD2_W+kc*MVDC_W+:MVDC_W] = md_mvp_use[kl] ?
            ({md_mvp_qsmv[kl*FV_MV2_W+(kc+1)*MVC_W-1],
              md_mvp_qsmv[kl*FV_MV2_W+kc*MVC_W+:MVC_W]} -
             {md_mvp_qmvp[kl*FV_MV2_W+(kc+1)*MVC_W-1],
              md_mvp_qmvp[kl*FV_MV2_W+kc*MVC_W+:MVC_W]}) : {MVDC_W{1'b0}};
      end
    end
  end

  reg [4*LSE_W-1:0] md_mvp_lse_s1;
  always @* begin
    for (kn = 0; kn < 2; kn = kn + 1) begin
      for (kd = 0; kd < 2; kd = kd + 1) begin
        md_mvp_lse_s1[(2*kn+kd)*LSE_W+:LSE_W] = md_mvp_use[kn] ?
          len_se(md_mvp_qmvd_q[kn*FV_MVD2_W+kd*MVDC_W+:MVDC_W]) : {LSE_W{1'b0}};
      end
    end
  end

  always @(posedge clk) begin
    if ((md_mvp_st_q == ST_EVAL) && (md_mvp_t_q == T_MVD)) begin
      md_mvp_qmvd_q <= md_mvp_mvd_s0;
    end
    if ((md_mvp_st_q == ST_EVAL) && (md_mvp_t_q == T_LSE)) begin
      md_mvp_lse_q <= md_mvp_lse_s1;
    end
    if ((md_mvp_st_q == ST_EVAL) && (md_mvp_t_q == T_BITS)) begin
      md_mvp_bits_q <= ((md_mvp_qpd == FV_PD_BI) ? BITS_SUB_BI : BITS_SUB_SEARCH) +
          {4'd0, md_mvp_lse_q[0+:LSE_W]} +
          {4'd0, md_mvp_lse_q[LSE_W+:LSE_W]} + {4'd0, md_mvp_lse_q[2*LSE_W+:LSE_W]} +
          {4'd0, md_mvp_lse_q[3*LSE_W+:LSE_W]};
    end
    if ((md_mvp_st_q == ST_EVAL) && (md_mvp_t_q == T_J)) begin
      md_mvp_js_q <= sat_add(md_mvp_qss, md_mvp_lr);
      md_mvp_jd_q <= sat_add(md_mvp_qsd, md_mvp_lr_sub0);
    end
  end

  // LR of the quadrant's bits (input registered in T_BITS, result valid in T_J); LR of
  // len_ue(0) and len_ue(22) from the job's QP, valid from the first query on
  fv_md_lr #(
    .R_W   (BITS_W),
    .COST_W(CW)
  ) u_lr (
    .clk            (clk),
    .rst_n          (rst_n),
    .md_lr_in_valid ((md_mvp_st_q == ST_EVAL) && (md_mvp_t_q == T_LR)),
    .md_lr_in_qp    (md_mvp_qp),
    .md_lr_in_bits  (md_mvp_bits_q),
    .md_lr_out_valid(md_mvp_lr_vld),
    .md_lr_out_cost (md_mvp_lr)
  );

  fv_md_lr #(
    .R_W   (BITS_W),
    .COST_W(CW)
  ) u_lr_sub0 (
    .clk            (clk),
    .rst_n          (rst_n),
    .md_lr_in_valid (md_mvp_job_fire),
    .md_lr_in_qp    (md_mvp_job_mbh[FV_MBH_QP_LSB+:FV_MBH_QP_W]),
    .md_lr_in_bits  (BITS_SUB_DIRECT),
    .md_lr_out_valid(md_mvp_lr0_vld),
    .md_lr_out_cost (md_mvp_lr_sub0)
  );

  fv_md_lr #(
    .R_W   (BITS_W),
    .COST_W(CW)
  ) u_lr_mbt (
    .clk            (clk),
    .rst_n          (rst_n),
    .md_lr_in_valid (md_mvp_job_fire),
    .md_lr_in_qp    (md_mvp_job_mbh[FV_MBH_QP_LSB+:FV_MBH_QP_W]),
    .md_lr_in_bits  (BITS_MBT_B8X8),
    .md_lr_out_valid(md_mvp_lrm_vld),
    .md_lr_out_cost (md_mvp_lr_mbt)
  );

  // ---------------------------------------------------------------------------------------
  // Choice of the quadrant and the result registers
  // ---------------------------------------------------------------------------------------
  wire    md_mvp_sel = (md_mvp_st_q == ST_EVAL) && (md_mvp_t_q == T_SEL);
  wire    md_mvp_dir = md_mvp_duse_q && (md_mvp_jd_q <= md_mvp_js_q);
  integer ke;

  always @(posedge clk) begin
    if (md_mvp_job_fire) begin
      md_mvp_ref_q  <= md_mvp_job_ref;
      md_mvp_mv_q   <= md_mvp_job_mv;
      md_mvp_pd_q   <= md_mvp_job_pd;
      md_mvp_mvd_q  <= {NE * FV_MVD2_W{1'b0}};
      md_mvp_jsum_q <= {CW{1'b0}};
    end
    if (md_mvp_rsp_fire && !md_mvp_b8_q) begin
      md_mvp_mvp_q <= md_nbr_mr_data;
    end
    if (md_mvp_sel) begin
      md_mvp_jsum_q <= sat_add(md_mvp_jsum_q, md_mvp_dir ? md_mvp_jd_q : md_mvp_js_q);
    end
    for (ke = 0; ke < NQ; ke = ke + 1) begin
      if (md_mvp_sel && (md_mvp_q_q == ke[1:0])) begin
        md_mvp_pd_q[ke*FV_PD_W+:FV_PD_W] <= md_mvp_dir ? FV_PD_DIRECT : md_mvp_qpd;
        md_mvp_mvp_q[ke*2*FV_MV2_W+:2*FV_MV2_W] <= md_mvp_qmvp;
        md_mvp_mvd_q[ke*2*FV_MVD2_W+:2*FV_MVD2_W] <= md_mvp_dir ? {2 * FV_MVD2_W{1'b0}} :
            md_mvp_qmvd_q;
        if (md_mvp_dir) begin
          md_mvp_ref_q[ke*2*FV_REFIDX_W+:2*FV_REFIDX_W] <= md_mvp_dref_q;
          md_mvp_mv_q[ke*2*FV_MV2_W+:2*FV_MV2_W]        <= md_mvp_dmv_q[ke*2*FV_MV2_W+:2*FV_MV2_W];
        end
      end
    end
    if (md_mvp_st_q == ST_FIN) begin
      md_mvp_res_cost <= md_mvp_b8_q ? sat_add(md_mvp_jsum_q, md_mvp_lr_mbt) : {CW{1'b0}};
    end
  end

  wire unused_mvp = |{md_mvp_lr_vld, md_mvp_lr0_vld, md_mvp_lrm_vld, md_mvp_mbh_q};

endmodule
