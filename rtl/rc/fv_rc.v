// fv_rc: rate control (doc/rc.rst; arithmetic of doc/algorithms-coding.rst, rate control).
// Function: answers sch's row QP requests one at a time, in order: samples the frame record at
//   a frame's first row (IDR: resets the channel), counts the queued coded sizes of the MBs with
//   coding-order index up to G - FV_RC_K into VBUF (K rule), multiplies VBUF by RC_GAIN
//   (fv_rc_mul), clamps to the QP limits, the row-to-row step and the slice range, and
//   responds. Size reports of vlc are queued per channel (fv_rc_sizeq) as VBUF increments.
// Latency: request to response 4 cycles plus 2 per counted size plus 25 (CBR, VBR); a size
//   report at edge t is in its queue after edge t + 2.
// Handshakes: sch_rc_rq and rc_sch_qp valid/ready streams (response from a register, one per
//   request, in order); vlc_rc_sz is an event accepted every cycle.
// Reset: rst_n resets control and the per-channel and per-tag state.
module fv_rc #(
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
  sch_ftab,
  sch_reg_rcm,
  sch_reg_rc_qp_i,
  sch_reg_rc_qp_p,
  sch_reg_rc_qp_b,
  sch_reg_rc_qp_min,
  sch_reg_rc_qp_max,
  sch_reg_rc_dqp_row,
  sch_reg_rc_tgt_i,
  sch_reg_rc_tgt_p,
  sch_reg_rc_tgt_b,
  sch_reg_rc_gain,
  sch_rc_rq_valid,
  sch_rc_rq_ready,
  sch_rc_rq_data,
  rc_sch_qp_valid,
  rc_sch_qp_ready,
  rc_sch_qp_data,
  vlc_rc_sz_valid,
  vlc_rc_sz_data
);

  // Configuration constants under their CFG_* names for the derived-value include; rc reads
  // the channel, tag and size values only.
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

  // Clock and reset
  input wire clk;  // core clock
  input wire rst_n;  // core reset, active low, asynchronous
  // Frame-parameter table (sch registers)
  input wire [FV_TAG_N*FV_FTB_W-1:0] sch_ftab;  // entry t at [t * FV_FTB_W +: FV_FTB_W]
  // Rate-control registers (sch register outputs, channel n at [n * W +: W])
  input wire [NUM_CH*2-1:0] sch_reg_rcm;  // CH_RC_MODE.MODE
  input wire [NUM_CH*6-1:0] sch_reg_rc_qp_i;  // RC_QP_I
  input wire [NUM_CH*6-1:0] sch_reg_rc_qp_p;  // RC_QP_P
  input wire [NUM_CH*6-1:0] sch_reg_rc_qp_b;  // RC_QP_B
  input wire [NUM_CH*6-1:0] sch_reg_rc_qp_min;  // RC_QP_MIN
  input wire [NUM_CH*6-1:0] sch_reg_rc_qp_max;  // RC_QP_MAX
  input wire [NUM_CH*4-1:0] sch_reg_rc_dqp_row;  // RC_DQP_ROW
  input wire [NUM_CH*24-1:0] sch_reg_rc_tgt_i;  // RC_TGT_MB_I, 1/16 bit
  input wire [NUM_CH*24-1:0] sch_reg_rc_tgt_p;  // RC_TGT_MB_P
  input wire [NUM_CH*24-1:0] sch_reg_rc_tgt_b;  // RC_TGT_MB_B
  input wire [NUM_CH*24-1:0] sch_reg_rc_gain;  // RC_GAIN, 2^-32 QP per 1/16 bit
  // Row QP requests and responses
  input wire sch_rc_rq_valid;  // request offered
  output wire sch_rc_rq_ready;  // rc takes it
  input wire [FV_RCQ_W-1:0] sch_rc_rq_data;  // request record (FV_RCQ)
  output wire rc_sch_qp_valid;  // response offered
  input wire rc_sch_qp_ready;  // sch takes it
  output wire [FV_QP_W-1:0] rc_sch_qp_data;  // the row's QP
  // Coded sizes (vlc)
  input wire vlc_rc_sz_valid;  // event: one MB's coded size, coding order
  input wire [FV_RCS_W-1:0] vlc_rc_sz_data;  // size record (FV_RCS)

  localparam integer IDX_W = 16;  // coding-order index since the last reset, mod 2^16
  localparam integer VB_W = 36;  // VBUF
  localparam integer D_W = 26;  // VBUF increment of one MB
  localparam integer SQ_W = D_W + 2;  // size queue entry: D, count, VBR
  localparam integer LVL_W = 6;  // size queue level
  localparam [VB_W-1:0] VB_MAX = {1'b0, {(VB_W - 1) {1'b1}}};
  localparam [VB_W-1:0] VB_MIN = {1'b1, {(VB_W - 1) {1'b0}}};

  // Elaboration-time parameter checks
  generate
    if ((FV_RC_K != 32) || (FV_QP_W != 6) || (FV_POS_W > IDX_W) || (FV_MB_BITS_W != 12))
    begin : g_bad_consts
      $error("fv_rc: the size queue and index widths assume K = 32, 6-bit QP, 12-bit sizes");
      fv_rc_illegal_parameter u_stop ();
    end
  endgenerate

  // ---------------------------------------------------------------- request fields
  wire [  FV_TAG_W-1:0] rq_tag_in = sch_rc_rq_data[FV_RCQ_TAG_LSB+:FV_RCQ_TAG_W];
  wire [   FV_CH_W-1:0] rq_ch_in = sch_rc_rq_data[FV_RCQ_CH_LSB+:FV_RCQ_CH_W];
  wire [FV_FTYPE_W-1:0] rq_ft_in = sch_rc_rq_data[FV_RCQ_FT_LSB+:FV_RCQ_FT_W];
  wire [  FV_POS_W-1:0] rq_pos_in = sch_rc_rq_data[FV_RCQ_POS_LSB+:FV_RCQ_POS_W];
  wire [  FV_MBY_W-1:0] rq_mby_in = sch_rc_rq_data[FV_RCQ_MBY_LSB+:FV_RCQ_MBY_W];
  wire                  rq_frm0_in = sch_rc_rq_data[FV_RCQ_FRM0_LSB];
  wire                  rq_slc0_in = sch_rc_rq_data[FV_RCQ_SLC0_LSB];

  // ---------------------------------------------------------------- sequencer states
  localparam integer ST_W = 4;
  localparam [ST_W-1:0] ST_IDLE = 4'd0;  // waiting for a request
  localparam [ST_W-1:0] ST_FRM = 4'd1;  // frame record: MB count, row-start terms
  localparam [ST_W-1:0] ST_BASE = 4'd2;  // frame record: next-frame base, row starts 1 and 2
  localparam [ST_W-1:0] ST_ROW3 = 4'd3;  // frame record: row start 3
  localparam [ST_W-1:0] ST_IDX = 4'd4;  // G = B + POS, the row's place in its group
  localparam [ST_W-1:0] ST_NXT = 4'd5;  // index of the channel's next row start
  localparam [ST_W-1:0] ST_CNT = 4'd6;  // K rule: read the next size or go on
  localparam [ST_W-1:0] ST_ADD = 4'd7;  // count the size read
  localparam [ST_W-1:0] ST_MUL = 4'd8;  // VBUF x RC_GAIN
  localparam [ST_W-1:0] ST_QP0 = 4'd9;  // nominal QP plus dq, limits
  localparam [ST_W-1:0] ST_QP1 = 4'd10;  // row-to-row clamp
  localparam [ST_W-1:0] ST_QP2 = 4'd11;  // slice clamp
  localparam [ST_W-1:0] ST_RSP = 4'd12;  // response offered
  reg  [    ST_W-1:0] rc_st;
  reg  [    ST_W-1:0] rc_st_nxt;

  // Request registers
  reg  [ FV_CH_W-1:0] rq_ch;
  reg  [FV_POS_W-1:0] rq_pos;
  reg  [FV_MBY_W-1:0] rq_mby;
  reg                 rq_slc0;
  reg  [   IDX_W-1:0] rq_g;  // coding-order index of the row's first MB

  wire                rq_take = (rc_st == ST_IDLE) && sch_rc_rq_valid;
  assign sch_rc_rq_ready = (rc_st == ST_IDLE);

  always @(posedge clk) begin
    if (rq_take) begin
      rq_ch   <= rq_ch_in;
      rq_pos  <= rq_pos_in;
      rq_mby  <= rq_mby_in;
      rq_slc0 <= rq_slc0_in;
    end
  end

  // Selected register and table fields of the request (channel and tag of the input)
  reg     [         1:0] sel_mode;
  reg     [         5:0] sel_qpx;
  reg     [         5:0] sel_qpmin;
  reg     [         5:0] sel_qpmax;
  reg     [         3:0] sel_dqp;
  reg     [        23:0] sel_tgt;
  reg     [        23:0] sel_gain;
  reg     [FV_FTB_W-1:0] sel_ftb;
  integer                kc;
  integer                kt;
  always @* begin
    sel_mode  = 2'd0;
    sel_qpx   = 6'd0;
    sel_qpmin = 6'd0;
    sel_qpmax = 6'd0;
    sel_dqp   = 4'd0;
    sel_tgt   = 24'd0;
    sel_gain  = 24'd0;
    for (kc = 0; kc < NUM_CH; kc = kc + 1) begin
      if (rq_ch_in == kc[FV_CH_W-1:0]) begin
        sel_mode = sch_reg_rcm[kc*2+:2];
        sel_qpx   = (rq_ft_in == FV_FTYPE_I) ? sch_reg_rc_qp_i[kc*6+:6] :
                    (rq_ft_in == FV_FTYPE_P) ? sch_reg_rc_qp_p[kc*6+:6] :
                    sch_reg_rc_qp_b[kc*6+:6];
        sel_qpmin = sch_reg_rc_qp_min[kc*6+:6];
        sel_qpmax = sch_reg_rc_qp_max[kc*6+:6];
        sel_dqp = sch_reg_rc_dqp_row[kc*4+:4];
        sel_tgt   = (rq_ft_in == FV_FTYPE_I) ? sch_reg_rc_tgt_i[kc*24+:24] :
                    (rq_ft_in == FV_FTYPE_P) ? sch_reg_rc_tgt_p[kc*24+:24] :
                    sch_reg_rc_tgt_b[kc*24+:24];
        sel_gain = sch_reg_rc_gain[kc*24+:24];
      end
    end
    sel_ftb = {FV_FTB_W{1'b0}};
    for (kt = 0; kt < FV_TAG_N; kt = kt + 1) begin
      if (rq_tag_in == kt[FV_TAG_W-1:0]) sel_ftb = sch_ftab[kt*FV_FTB_W+:FV_FTB_W];
    end
  end

  wire rq_new_frame = rq_take && rq_frm0_in;
  // The rate state resets at IDR frames only (a non-IDR I frame continues it)
  wire rq_idr = rq_new_frame && sel_ftb[FV_FTB_IDR_LSB];
  wire sel_ovr = sel_ftb[FV_FTB_QPOVR_LSB];

  // ---------------------------------------------------------------- frame records per channel
  // A channel codes one frame at a time; a resumed run keeps the record of its frame.
  reg [1:0] fr_mode[0:NUM_CH-1];  // RC_MODE
  reg fr_count[0:NUM_CH-1];  // sizes enter VBUF
  reg [5:0] fr_qpx[0:NUM_CH-1];  // RC_QP_X (fixed: the QP; else nominal)
  reg [5:0] fr_qpmin[0:NUM_CH-1];
  reg [5:0] fr_qpmax[0:NUM_CH-1];
  reg [3:0] fr_dqp[0:NUM_CH-1];
  reg [23:0] fr_tgt[0:NUM_CH-1];  // RC_TGT_MB_X
  reg [23:0] fr_gain[0:NUM_CH-1];
  reg fr_ovr[0:NUM_CH-1];  // descriptor QP_OVR
  reg [5:0] fr_qpv[0:NUM_CH-1];  // descriptor QP
  reg [IDX_W-1:0] fr_base[0:NUM_CH-1];  // index of the frame's first MB
  reg [FV_MBX_W:0] fr_mbw[0:NUM_CH-1];  // width in MBs
  reg [FV_MBY_W:0] fr_mbh[0:NUM_CH-1];  // height in MBs
  reg [IDX_W-1:0] fr_rs1[0:NUM_CH-1];  // position of row r's first MB in its group, r = 1..3
  reg [IDX_W-1:0] fr_rs2[0:NUM_CH-1];
  reg [IDX_W-1:0] fr_rs3[0:NUM_CH-1];

  integer c1;
  always @(posedge clk) begin
    for (c1 = 0; c1 < NUM_CH; c1 = c1 + 1) begin
      if (rq_new_frame && (rq_ch_in == c1[FV_CH_W-1:0])) begin
        fr_mode[c1]  <= sel_mode;
        fr_count[c1] <= ((sel_mode == FV_RCM_CBR) || (sel_mode == FV_RCM_VBR)) && !sel_ovr;
        fr_qpx[c1]   <= sel_qpx;
        fr_qpmin[c1] <= sel_qpmin;
        fr_qpmax[c1] <= sel_qpmax;
        fr_dqp[c1]   <= sel_dqp;
        fr_tgt[c1]   <= sel_tgt;
        fr_gain[c1]  <= sel_gain;
        fr_ovr[c1]   <= sel_ovr;
        fr_qpv[c1]   <= sel_ftb[FV_FTB_QP_LSB+:FV_FTB_QP_W];
        fr_mbw[c1]   <= {1'b0, sel_ftb[FV_FTB_MBWM1_LSB+:FV_FTB_MBWM1_W]} + 1'b1;
        fr_mbh[c1]   <= {1'b0, sel_ftb[FV_FTB_MBHM1_LSB+:FV_FTB_MBHM1_W]} + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------- tags of each channel
  // A tag is fresh from its channel's first request under it until an IDR frame of that channel
  // starts under another tag; size reports of tags that are not fresh are discarded.
  reg [FV_TAG_N-1:0] tg_fresh;
  reg [ FV_CH_W-1:0] tg_ch    [0:FV_TAG_N-1];
  reg [        23:0] tg_tgt   [0:FV_TAG_N-1];  // RC_TGT_MB_X of the tag's frame
  reg                tg_count [0:FV_TAG_N-1];  // the frame's sizes enter VBUF
  reg                tg_vbr   [0:FV_TAG_N-1];  // the frame is coded in VBR mode
  genvar gt;
  generate
    for (gt = 0; gt < FV_TAG_N; gt = gt + 1) begin : g_tag
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tg_fresh[gt] <= 1'b0;
        end else if (rq_take) begin
          if (rq_tag_in == gt[FV_TAG_W-1:0]) tg_fresh[gt] <= 1'b1;
          else if (rq_idr && (tg_ch[gt] == rq_ch_in)) tg_fresh[gt] <= 1'b0;
        end
      end
      // A frame's first request samples the registers; a resumed run's first request under a
      // new tag takes the channel's frame record.
      always @(posedge clk) begin
        if (rq_take && (rq_tag_in == gt[FV_TAG_W-1:0])) begin
          tg_ch[gt] <= rq_ch_in;
          tg_tgt[gt] <= rq_frm0_in ? sel_tgt : fr_tgt[rq_ch_in];
          tg_count[gt] <= rq_frm0_in ?
              (((sel_mode == FV_RCM_CBR) || (sel_mode == FV_RCM_VBR)) && !sel_ovr) :
              fr_count[rq_ch_in];
          tg_vbr[gt] <= rq_frm0_in ? (sel_mode == FV_RCM_VBR) : (fr_mode[rq_ch_in] == FV_RCM_VBR);
        end
      end
    end
  endgenerate

  // Row starts inside a group (doc/architecture.rst, coding-order position): with skew S (W when
  // the rows are coded in turn) q(0, r) = sum over d = 1..r of Min(d S, W) + [d S <= W - 1].
  wire [IDX_W-1:0] cur_w = {{(IDX_W - FV_MBX_W - 1) {1'b0}}, fr_mbw[rq_ch]};
  wire [IDX_W-1:0] cur_h = {{(IDX_W - FV_MBY_W - 1) {1'b0}}, fr_mbh[rq_ch]};
  wire [IDX_W-1:0] rs_s = (ROWS_IN_TURN != 0) ? cur_w : GROUP_SKEW[IDX_W-1:0];
  wire [IDX_W-1:0] rs_s2 = {rs_s[IDX_W-2:0], 1'b0};
  wire [IDX_W-1:0] rs_s3 = rs_s2 + rs_s;
  reg  [IDX_W-1:0] rs_t1;  // Min(d S, W) + [d S <= W - 1], d = 1, 2, 3
  reg  [IDX_W-1:0] rs_t2;
  reg  [IDX_W-1:0] rs_t3;
  reg  [IDX_W-1:0] fr_cnt;  // MBs of the frame

  function [IDX_W-1:0] rs_term;
    input [IDX_W-1:0] ds;
    input [IDX_W-1:0] w;
    begin
      rs_term = ((ds < w) ? ds : w) + {{(IDX_W - 1) {1'b0}}, (ds < w)};
    end
  endfunction

  always @(posedge clk) begin
    if (rc_st == ST_FRM) begin
      rs_t1  <= rs_term(rs_s, cur_w);
      rs_t2  <= rs_term(rs_s2, cur_w);
      rs_t3  <= rs_term(rs_s3, cur_w);
      fr_cnt <= fr_mbw[rq_ch] * fr_mbh[rq_ch];
    end
  end

  // ---------------------------------------------------------------- per-channel state
  reg [VB_W-1:0] ch_vbuf[0:NUM_CH-1];  // VBUF
  reg [IDX_W-1:0] ch_ndone[0:NUM_CH-1];  // N_DONE
  reg [IDX_W-1:0] ch_nb[0:NUM_CH-1];  // index of the next frame's first MB
  reg [IDX_W-1:0] ch_lim[0:NUM_CH-1];  // sizes up to this index may be counted at any time
  reg [NUM_CH-1:0] ch_limv;  // ch_lim holds
  reg [5:0] ch_qprev[0:NUM_CH-1];  // QP_PREV
  reg [5:0] ch_qslc[0:NUM_CH-1];  // QP_SLICE
  reg [NUM_CH-1:0] ch_first;  // FIRST

  // Size queues
  wire [NUM_CH*LVL_W-1:0] sq_level;
  reg [LVL_W-1:0] rq_level;  // queued sizes of the request's channel
  integer kl;
  always @* begin
    rq_level = {LVL_W{1'b0}};
    for (kl = 0; kl < NUM_CH; kl = kl + 1) begin
      if (rq_ch == kl[FV_CH_W-1:0]) rq_level = sq_level[kl*LVL_W+:LVL_W];
    end
  end

  // K rule of the request: sizes still to count before this row's QP
  wire [IDX_W-1:0] rc_gap = rq_g - ch_ndone[rq_ch];  // signed difference
  wire rc_need = !rc_gap[IDX_W-1] && (rc_gap >= FV_RC_K[IDX_W-1:0]);
  wire seq_rd = (rc_st == ST_CNT) && rc_need && (rq_level != {LVL_W{1'b0}});

  // Background counting, beside the request sequence: in a cycle without a read of the
  // sequence, the oldest queued size of the lowest channel whose N_DONE is at most its counting
  // limit, one size per cycle (a size read in the previous cycle and not yet added counts as
  // done). The channel of a request in progress and a channel being reset are left to the
  // sequence.
  wire [IDX_W-1:0] bg_gap[0:NUM_CH-1];  // limit minus N_DONE, signed
  wire [NUM_CH-1:0] bg_ok;  // the channel's oldest queued size may be counted
  reg bg_add_q;  // the read data is a background size
  reg [FV_CH_W-1:0] bg_ch_q;  // its channel
  genvar gb;
  generate
    for (gb = 0; gb < NUM_CH; gb = gb + 1) begin : g_bg
      assign bg_gap[gb] = ch_lim[gb] - ch_ndone[gb];
      // N_DONE <= limit, with the size in flight of this channel counted
      assign bg_ok[gb] = !bg_gap[gb][IDX_W-1] &&
                         !(bg_add_q && (bg_ch_q == gb[FV_CH_W-1:0]) && (bg_gap[gb] == 16'd0));
    end
  endgenerate

  reg                   bg_any;
  reg     [FV_CH_W-1:0] bg_sel;
  integer               kb;
  always @* begin
    bg_any = 1'b0;
    bg_sel = {FV_CH_W{1'b0}};
    for (kb = NUM_CH - 1; kb >= 0; kb = kb - 1) begin
      if (ch_limv[kb] && (sq_level[kb*LVL_W+:LVL_W] != {LVL_W{1'b0}}) && bg_ok[kb] &&
          !((rc_st != ST_IDLE) && (rq_ch == kb[FV_CH_W-1:0])) &&
          !(rq_take && (rq_ch_in == kb[FV_CH_W-1:0]))) begin
        bg_any = 1'b1;
        bg_sel = kb[FV_CH_W-1:0];
      end
    end
  end
  wire bg_rd = bg_any && !seq_rd;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) bg_add_q <= 1'b0;
    else bg_add_q <= bg_rd;
  end

  always @(posedge clk) begin
    if (bg_rd) bg_ch_q <= bg_sel;
  end

  wire [FV_CH_W-1:0] k_ch = bg_add_q ? bg_ch_q : rq_ch;  // channel of the size read
  wire sq_rd = seq_rd || bg_rd;
  wire [FV_CH_W-1:0] sq_rd_ch = seq_rd ? rq_ch : bg_sel;
  wire [SQ_W-1:0] sq_rd_data;

  // Counting one size: VBUF = SAT36(VBUF + D); VBR: not below zero
  wire [VB_W-1:0] cnt_vbuf = ch_vbuf[k_ch];
  wire [D_W-1:0] cnt_d = sq_rd_data[0+:D_W];
  wire cnt_count = sq_rd_data[D_W];
  wire cnt_vbr = sq_rd_data[D_W+1];
  wire [VB_W:0] cnt_sum = {cnt_vbuf[VB_W-1], cnt_vbuf} + {{(VB_W + 1 - D_W) {cnt_d[D_W-1]}}, cnt_d};
  wire [VB_W-1:0] cnt_sat = (cnt_sum[VB_W] != cnt_sum[VB_W-1]) ?
                            (cnt_sum[VB_W] ? VB_MIN : VB_MAX) : cnt_sum[VB_W-1:0];
  wire [VB_W-1:0] cnt_new = (cnt_vbr && cnt_sat[VB_W-1]) ? {VB_W{1'b0}} : cnt_sat;
  wire cnt_add = (rc_st == ST_ADD) || bg_add_q;

  // ---------------------------------------------------------------- next row start
  // The row of the request is row r of its group; the channel's next row start is row r + 1 of
  // the group, or row 0 of the next group (the next frame's first MB after the last group).
  reg [IDX_W-1:0] nx_grp;  // index of the group's first MB
  reg [2:0] nx_rows;  // rows of the group
  reg [1:0] nx_r;  // row of the request in its group
  reg [IDX_W-1:0] nx_q;  // index of the next row start

  wire [1:0] ix_r = rq_mby[1:0];
  wire [  IDX_W-1:0] ix_rs = (ix_r == 2'd1) ? fr_rs1[rq_ch] : (ix_r == 2'd2) ? fr_rs2[rq_ch] :
                             (ix_r == 2'd3) ? fr_rs3[rq_ch] : {IDX_W{1'b0}};
  wire [IDX_W-1:0] ix_g0 = {{(IDX_W - FV_MBY_W) {1'b0}}, rq_mby[FV_MBY_W-1:2], 2'b00};
  wire [IDX_W-1:0] ix_left = cur_h - ix_g0;  // rows from the group's first row on
  wire [  IDX_W-1:0] nx_rs = (nx_r == 2'd0) ? fr_rs1[rq_ch] : (nx_r == 2'd1) ? fr_rs2[rq_ch] :
                             fr_rs3[rq_ch];
  wire [IDX_W-1:0] nx_w2 = {cur_w[IDX_W-2:0], 1'b0};
  wire [  IDX_W-1:0] nx_span = (nx_rows == 3'd4) ? {cur_w[IDX_W-3:0], 2'b00} :
                               (nx_rows == 3'd3) ? nx_w2 + cur_w :
                               (nx_rows == 3'd2) ? nx_w2 : cur_w;

  always @(posedge clk) begin
    if (rc_st == ST_IDX) begin
      rq_g    <= fr_base[rq_ch] + {{(IDX_W - FV_POS_W) {1'b0}}, rq_pos};
      nx_grp  <= fr_base[rq_ch] + {{(IDX_W - FV_POS_W) {1'b0}}, rq_pos} - ix_rs;
      nx_rows <= (ix_left >= 16'd4) ? 3'd4 : ix_left[2:0];
      nx_r    <= ix_r;
    end
    if (rc_st == ST_NXT) begin
      nx_q <= ({1'b0, nx_r} + 3'd1 < nx_rows) ? nx_grp + nx_rs : nx_grp + nx_span;
    end
  end

  // ---------------------------------------------------------------- multiply and QP
  wire             ml_busy;
  wire             ml_done;
  wire [VB_W+23:0] ml_p;
  wire             ml_start = (rc_st == ST_CNT) && !rc_need && fr_count[rq_ch];

  fv_rc_mul #(
    .A_W(VB_W),
    .B_W(24)
  ) u_mul (
    .clk  (clk),
    .rst_n(rst_n),
    .start(ml_start),
    .a    (ch_vbuf[rq_ch]),
    .b    (fr_gain[rq_ch]),
    .busy (ml_busy),
    .done (ml_done),
    .p    (ml_p)
  );

  // dq = Clip3(-51, 51, P >> 32), 8-bit signed
  wire [VB_W-9:0] ml_sh = ml_p[VB_W+23:32];  // P >> 32 (arithmetic)
  wire            ml_neg = ml_sh[VB_W-9];
  wire            ml_big = ml_neg ? ($signed(ml_sh) < -51) : ($signed(ml_sh) > 51);
  wire [     7:0] rc_dq = ml_big ? (ml_neg ? 8'hCD : 8'd51) : ml_sh[7:0];

  // dq is sampled when the product is done (fixed-QP and QP_OVR frames do not use it)
  reg  [     7:0] rc_dq_q;
  always @(posedge clk) begin
    if (ml_done) rc_dq_q <= rc_dq;
  end

  reg  [7:0] rc_qp;  // QP being formed, 8-bit signed
  wire [7:0] rc_qpx = {2'd0, fr_qpx[rq_ch]};
  wire [7:0] rc_min = {2'd0, fr_qpmin[rq_ch]};
  wire [7:0] rc_max = {2'd0, fr_qpmax[rq_ch]};
  wire [7:0] rc_prev = {2'd0, ch_qprev[rq_ch]};
  wire [7:0] rc_dqp = {4'd0, fr_dqp[rq_ch]};
  wire [7:0] rc_slc = {2'd0, ch_qslc[rq_ch]};
  wire [7:0] rc_sum_q = rc_qpx + rc_dq_q;
  wire       rc_cnt_f = fr_count[rq_ch];

  // Clip3(lo, hi, x) on 8-bit signed values
  function [7:0] clip3;
    input [7:0] lo;
    input [7:0] hi;
    input [7:0] x;
    begin
      if ($signed(x) < $signed(lo)) clip3 = lo;
      else if ($signed(x) > $signed(hi)) clip3 = hi;
      else clip3 = x;
    end
  endfunction

  always @(posedge clk) begin
    case (rc_st)
      ST_QP0: begin
        if (fr_ovr[rq_ch]) rc_qp <= {2'd0, fr_qpv[rq_ch]};
        else if (!rc_cnt_f) rc_qp <= ($signed(rc_qpx) > 51) ? 8'd51 : rc_qpx;
        else rc_qp <= clip3(rc_min, rc_max, rc_sum_q);
      end
      ST_QP1: begin
        if (rc_cnt_f && !ch_first[rq_ch]) rc_qp <= clip3(rc_prev - rc_dqp, rc_prev + rc_dqp, rc_qp);
      end
      ST_QP2: begin
        if (rc_cnt_f && !rq_slc0) rc_qp <= clip3(rc_slc - 8'd12, rc_slc + 8'd12, rc_qp);
      end
      default: ;
    endcase
  end

  // ---------------------------------------------------------------- state sequence
  always @* begin
    rc_st_nxt = rc_st;
    case (rc_st)
      ST_IDLE: if (sch_rc_rq_valid) rc_st_nxt = rq_frm0_in ? ST_FRM : ST_IDX;
      ST_FRM:  rc_st_nxt = ST_BASE;
      ST_BASE: rc_st_nxt = ST_ROW3;
      ST_ROW3: rc_st_nxt = ST_IDX;
      ST_IDX:  rc_st_nxt = ST_NXT;
      ST_NXT:  rc_st_nxt = ST_CNT;
      ST_CNT: begin
        if (rc_need) begin
          if (seq_rd) rc_st_nxt = ST_ADD;
        end else begin
          rc_st_nxt = rc_cnt_f ? ST_MUL : ST_QP0;
        end
      end
      ST_ADD:  rc_st_nxt = ST_CNT;
      ST_MUL:  if (ml_done) rc_st_nxt = ST_QP0;
      ST_QP0:  rc_st_nxt = ST_QP1;
      ST_QP1:  rc_st_nxt = ST_QP2;
      ST_QP2:  rc_st_nxt = ST_RSP;
      ST_RSP:  if (rc_sch_qp_ready) rc_st_nxt = ST_IDLE;
      default: rc_st_nxt = ST_IDLE;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rc_st <= ST_IDLE;
    else rc_st <= rc_st_nxt;
  end

  // Frame base and row starts: an IDR frame starts at index 0; the next frame follows this
  // one's MBs
  integer c2;
  always @(posedge clk) begin
    for (c2 = 0; c2 < NUM_CH; c2 = c2 + 1) begin
      if (rq_new_frame && (rq_ch_in == c2[FV_CH_W-1:0])) begin
        fr_base[c2] <= rq_idr ? {IDX_W{1'b0}} : ch_nb[rq_ch_in];
      end
      if (rq_ch == c2[FV_CH_W-1:0]) begin
        if (rc_st == ST_BASE) begin
          fr_rs1[c2] <= rs_t1;
          fr_rs2[c2] <= rs_t1 + rs_t2;
        end
        if (rc_st == ST_ROW3) fr_rs3[c2] <= fr_rs2[c2] + rs_t3;
      end
    end
  end

  // Per-channel state updates
  integer c;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (c = 0; c < NUM_CH; c = c + 1) begin
        ch_vbuf[c]  <= {VB_W{1'b0}};
        ch_ndone[c] <= {IDX_W{1'b0}};
        ch_nb[c]    <= {IDX_W{1'b0}};
        ch_lim[c]   <= {IDX_W{1'b0}};
        ch_qprev[c] <= 6'd0;
        ch_qslc[c]  <= 6'd0;
      end
      ch_limv  <= {NUM_CH{1'b0}};
      ch_first <= {NUM_CH{1'b1}};
    end else begin
      for (c = 0; c < NUM_CH; c = c + 1) begin
        if (rq_idr && (rq_ch_in == c[FV_CH_W-1:0])) begin
          ch_vbuf[c]  <= {VB_W{1'b0}};
          ch_ndone[c] <= {IDX_W{1'b0}};
          ch_nb[c]    <= {IDX_W{1'b0}};
          ch_limv[c]  <= 1'b0;
        end else begin
          if ((rq_ch == c[FV_CH_W-1:0]) && (rc_st == ST_BASE)) ch_nb[c] <= fr_base[c] + fr_cnt;
          if ((rq_ch == c[FV_CH_W-1:0]) && (rc_st == ST_CNT)) begin
            ch_lim[c]  <= nx_q - FV_RC_K[IDX_W-1:0];
            ch_limv[c] <= 1'b1;
          end
          if (cnt_add && (k_ch == c[FV_CH_W-1:0])) begin
            if (cnt_count) ch_vbuf[c] <= cnt_new;
            ch_ndone[c] <= ch_ndone[c] + 1'b1;
          end
        end
        if (rq_new_frame && (rq_ch_in == c[FV_CH_W-1:0])) ch_first[c] <= 1'b1;
        else if ((rc_st == ST_RSP) && rc_sch_qp_ready && (rq_ch == c[FV_CH_W-1:0])) begin
          ch_first[c] <= 1'b0;
          ch_qprev[c] <= rc_qp[5:0];
          if (rq_slc0) ch_qslc[c] <= rc_qp[5:0];
        end
      end
    end
  end

  assign rc_sch_qp_valid = (rc_st == ST_RSP);
  assign rc_sch_qp_data  = rc_qp[5:0];

  // ---------------------------------------------------------------- size reports
  reg                    sz_v1;
  reg [    FV_TAG_W-1:0] sz_tag1;
  reg [     FV_CH_W-1:0] sz_ch1;
  reg [FV_MB_BITS_W-1:0] sz_bits1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) sz_v1 <= 1'b0;
    else sz_v1 <= vlc_rc_sz_valid;
  end

  always @(posedge clk) begin
    if (vlc_rc_sz_valid) begin
      sz_tag1  <= vlc_rc_sz_data[FV_RCS_TAG_LSB+:FV_RCS_TAG_W];
      sz_ch1   <= vlc_rc_sz_data[FV_RCS_CH_LSB+:FV_RCS_CH_W];
      sz_bits1 <= vlc_rc_sz_data[FV_RCS_BITS_LSB+:FV_RCS_BITS_W];
    end
  end

  // D = 16 x BITS - RC_TGT_MB_X of the report's frame
  wire [D_W-1:0] sz_d = {{(D_W - FV_MB_BITS_W - 4) {1'b0}}, sz_bits1, 4'd0} -
                        {{(D_W - 24) {1'b0}}, tg_tgt[sz_tag1]};
  wire sz_wr = sz_v1 && tg_fresh[sz_tag1];

  fv_rc_sizeq #(
    .NUM_CH(NUM_CH),
    .CH_W  (FV_CH_W),
    .DEPTH (FV_RC_K),
    .PTR_W (5),
    .WIDTH (SQ_W)
  ) u_sizeq (
    .clk     (clk),
    .rst_n   (rst_n),
    .wr_en   (sz_wr),
    .wr_ch   (sz_ch1),
    .wr_data ({tg_vbr[sz_tag1], tg_count[sz_tag1], sz_d}),
    .rd_en   (sq_rd),
    .rd_ch   (sq_rd_ch),
    .rd_data (sq_rd_data),
    .flush   (rq_idr),
    .flush_ch(rq_ch_in),
    .level   (sq_level)
  );

  wire rc_unused = &{
    1'b0,
    ml_busy,
    vlc_rc_sz_data[FV_RCS_POS_LSB+:FV_RCS_POS_W],
    sel_ftb,
    ml_sh,
    ml_p[31:0]
  };

endmodule
