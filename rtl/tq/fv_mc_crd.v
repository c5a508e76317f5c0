// fv_mc_crd: chroma reference reads for mode decision's skip test (md_mc_crd, doc/mc.rst,
//   Chroma reads for mode decision), served through the CFETCH client of fv_mc_cfetch.
// Function: a request (LIST, TAG, top-left integer chroma sample CX, CY) names a 9 x 9 area of
//   list LIST's chroma reference; its columns and rows are clamped to the coded picture and the
//   covering tile rows are fetched as at most four bursts (the plan of fv_mc_cfetch) into one
//   of SLOTS buffer slots; then nine beats go back in request order, beat r holding the Cb
//   samples 0..8 of area row r at [71:0] and the Cr samples at [143:72].
// Latency: five planning cycles and one cycle per burst, the memory latency, then one beat per
//   cycle for nine cycles.
// Handshakes: md_mc_crd valid/ready (ready while a slot is free and the planner is idle);
//   responses md_mc_crd_rvalid without back-pressure; burst requests crd_ar valid/ready to
//   fv_mc_cfetch, whose beats come back on crd_bt_* events.
// Reset: rst_n resets control state, counters and valids; RAMs and datapath registers have no
//   reset.
module fv_mc_crd #(
  parameter integer NUM_CH           = 8,       // channels (descriptor rings)
  parameter integer MAX_WIDTH        = 4096,    // coded width limit, luma pixels
  parameter integer MAX_HEIGHT       = 2304,    // coded height limit, luma pixels
  parameter integer P_SR_X           = 128,     // P search range, +/- full-pel
  parameter integer P_SR_Y           = 64,
  parameter integer B_SR_X           = 64,      // B search range per reference
  parameter integer B_SR_Y           = 32,
  parameter integer IME_CAND         = 16,      // coarse candidates per cycle
  parameter integer RFC_BANKS        = 16,      // belt banks (4x4 partitions)
  parameter integer BELT_BYTES       = 131072,  // luma belt store, bytes
  parameter integer P_BELT_ROWS      = 256,     // P belt, rows x pixels
  parameter integer P_BELT_COLS      = 512,
  parameter integer B_BELT_ROWS      = 160,     // B belts (L0, L1), each rows x pixels
  parameter integer B_BELT_COLS      = 400,
  parameter integer GROUP_ROWS       = 4,       // MB rows per group
  parameter integer GROUP_SKEW       = 2,       // wavefront skew, MB columns
  parameter integer ROWS_IN_TURN     = 0,       // 1: the rows of a group are coded in turn
  parameter integer AXI_DATA_W       = 128,     // AXI data bus width, bits
  parameter integer AXI_ADDR_W       = 40,      // AXI address width, bits
  parameter integer AXI_ID_W         = 4,       // AXI ID width, bits
  parameter integer MAX_RD_OUT       = 32,      // AXI reads outstanding
  parameter integer MAX_WR_OUT       = 16,      // AXI writes outstanding
  parameter integer FRAMES_IN_FLIGHT = 4,       // frames in the pipeline at once
  parameter integer FME_EN           = 1        // 1: fractional search built
) (
  clk,
  rst_n,
  sch_ftab,
  md_mc_crd_valid,
  md_mc_crd_ready,
  md_mc_crd_data,
  md_mc_crd_rvalid,
  md_mc_crd_rdata,
  crd_ar_valid,
  crd_ar_ready,
  crd_ar_data,
  crd_ar_rt,
  crd_bt_valid,
  crd_bt_addr,
  crd_bt_part,
  crd_bt_side,
  crd_bt_last,
  crd_bt_data
);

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
  localparam integer CFG_FME_EN = FME_EN;
  /* verilator lint_on UNUSEDPARAM */
  `include "fv_cfg_derived.vh"
  `include "fv_defs.vh"
  `include "fv_if.vh"

  localparam integer BPR = 16 / FV_MEM_BEAT_B;  // beats per 16-byte tile row (1 / 2)
  localparam integer BPR_W = (BPR > 1) ? $clog2(BPR) : 1;
  localparam integer CW = FV_PIX_X_W - 1;  // signed chroma coordinate of a request
  localparam integer CRQ_W = 1 + FV_TAG_W + 2 * CW;  // request: LIST, TAG, CX, CY
  localparam integer CRD_W = 144;  // response beat: Cb 0..8, Cr 0..8
  localparam integer SLOTS = 4;  // requests in the buffer
  localparam integer RB_DEPTH = SLOTS * 9;  // buffer rows
  localparam integer RB_AW = 6;
  localparam integer CO_W = 16;  // internal signed coordinate width
  localparam integer TI_W = FV_MBX_W + FV_MBY_W + 1;  // tile index width

  // Clock and reset
  input wire clk;  // clock
  input wire rst_n;  // reset, active low, async
  // Frame-parameter table
  input wire [FV_TAG_N*FV_FTB_W-1:0] sch_ftab;  // entries by tag
  // Chroma reads of md
  input wire md_mc_crd_valid;  // request offered
  output wire md_mc_crd_ready;  // mc takes it
  input wire [CRQ_W-1:0] md_mc_crd_data;  // LIST [0], TAG, CX, CY (signed)
  output wire md_mc_crd_rvalid;  // response beat
  output wire [CRD_W-1:0] md_mc_crd_rdata;  // Cb samples 0..8 at [71:0], Cr at [143:72]
  // Burst requests to fv_mc_cfetch
  output wire crd_ar_valid;  // burst request offered
  input wire crd_ar_ready;  // fv_mc_cfetch takes it
  output wire [FV_MRQ_W-1:0] crd_ar_data;  // FV_MRQ record
  output wire [7:0] crd_ar_rt;  // route: side, last burst of the request, first buffer row
  // Beats from fv_mc_cfetch
  input wire crd_bt_valid;  // beat of a request's burst
  input wire [RB_AW-1:0] crd_bt_addr;  // buffer row
  input wire [BPR_W-1:0] crd_bt_part;  // beat part of the tile row
  input wire crd_bt_side;  // tile column side
  input wire crd_bt_last;  // last beat of the request
  input wire [FV_MEM_DATA_W-1:0] crd_bt_data;  // beat data

  generate
    if (FV_CFG_ERR != 0) begin : g_bad_cfg
      $error("fv_mc_crd: configuration constraint violated (FV_CFG_ERR)");
    end
    if ((BPR != 1) && (BPR != 2)) begin : g_bad_bpr
      $error("fv_mc_crd: AXI data width must be 128 or 64 bits");
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // Planner
  // ---------------------------------------------------------------------------------------
  localparam [2:0] PL_IDLE = 3'd0;  // waiting for a request and a free slot
  localparam [2:0] PL_P1 = 3'd1;  // clamped ranges and sample selects
  localparam [2:0] PL_P2 = 3'd2;  // tiles, tile-row product
  localparam [2:0] PL_P3 = 3'd3;  // tile indices, rows per burst
  localparam [2:0] PL_ISSUE = 3'd4;  // burst b = 0..3

  reg  [         2:0] pl_st_q;
  reg  [         1:0] pl_b_q;
  reg  [         1:0] pl_wslot_q;  // slot of the request in planning
  reg  [         2:0] pl_used_q;  // slots planned and not yet answered, 0..SLOTS
  reg                 pl_ar_v_q;
  reg  [FV_MRQ_W-1:0] pl_ar_q;
  reg  [         7:0] pl_rt_q;

  wire                rq_list = md_mc_crd_data[0];
  wire [FV_TAG_W-1:0] rq_tag = md_mc_crd_data[1+:FV_TAG_W];
  wire [      CW-1:0] rq_cx = md_mc_crd_data[1+FV_TAG_W+:CW];
  wire [      CW-1:0] rq_cy = md_mc_crd_data[1+FV_TAG_W+CW+:CW];
  wire                rq_fire = md_mc_crd_valid && md_mc_crd_ready;
  assign md_mc_crd_ready = (pl_st_q == PL_IDLE) && (pl_used_q < SLOTS[2:0]);

  // Frame-table entry of the request's tag
  reg     [FV_FTB_W-1:0] rq_ftb;
  integer                kt;
  always @* begin
    rq_ftb = {FV_FTB_W{1'b0}};
    for (kt = 0; kt < FV_TAG_N; kt = kt + 1) begin
      if (rq_tag == kt[FV_TAG_W-1:0]) rq_ftb = sch_ftab[kt*FV_FTB_W+:FV_FTB_W];
    end
  end

  // Request registered at acceptance
  reg                            p0_list_q;
  reg        [     FV_TAG_W-1:0] p0_tag_q;
  reg        [      FV_CH_W-1:0] p0_ch_q;
  reg        [     FV_MBX_W-1:0] p0_wm1_q;
  reg        [     FV_MBY_W-1:0] p0_hm1_q;
  reg        [FV_MEM_ADDR_W-1:0] p0_base_q;
  reg signed [         CO_W-1:0] p0_x0_q;
  reg signed [         CO_W-1:0] p0_y0_q;

  always @(posedge clk) begin
    if (rq_fire) begin
      p0_list_q <= rq_list;
      p0_tag_q <= rq_tag;
      p0_ch_q <= rq_ftb[FV_FTB_CH_LSB+:FV_CH_W];
      p0_wm1_q <= rq_ftb[FV_FTB_MBWM1_LSB+:FV_MBX_W];
      p0_hm1_q <= rq_ftb[FV_FTB_MBHM1_LSB+:FV_MBY_W];
      p0_base_q <= rq_list ? rq_ftb[FV_FTB_REFC_LSB+FV_MEM_ADDR_W+:FV_MEM_ADDR_W] :
                             rq_ftb[FV_FTB_REFC_LSB+:FV_MEM_ADDR_W];
      p0_x0_q <= $signed({{(CO_W - CW) {rq_cx[CW-1]}}, rq_cx});
      p0_y0_q <= $signed({{(CO_W - CW) {rq_cy[CW-1]}}, rq_cy});
    end
  end

  // Clamp to 0 .. vmax
  function [CO_W-1:0] fv_clampc;
    input signed [CO_W-1:0] v;
    input [CO_W-1:0] vmax;
    begin
      if (v < 0) fv_clampc = {CO_W{1'b0}};
      else if (v > $signed(vmax)) fv_clampc = vmax;
      else fv_clampc = $unsigned(v);
    end
  endfunction

  wire       [CO_W-1:0] pl_xmax = {{(CO_W - FV_MBX_W - 3) {1'b0}}, p0_wm1_q, 3'b111};
  wire       [CO_W-1:0] pl_ymax = {{(CO_W - FV_MBY_W - 3) {1'b0}}, p0_hm1_q, 3'b111};

  // P1: clamped sample columns and rows of the area (the first and last give the ranges)
  reg        [CO_W-1:0] p1_xc_q                                                      [0:8];
  reg        [CO_W-1:0] p1_yc_q                                                      [0:8];
  reg signed [CO_W-1:0] p1_off                                                       [0:8];
  integer               pi;
  integer               qi;
  always @* begin
    for (pi = 0; pi < 9; pi = pi + 1) p1_off[pi] = $signed(pi[CO_W-1:0]);
  end
  always @(posedge clk) begin
    if (pl_st_q == PL_P1) begin
      for (qi = 0; qi < 9; qi = qi + 1) begin
        p1_xc_q[qi] <= fv_clampc(p0_x0_q + p1_off[qi], pl_xmax);
        p1_yc_q[qi] <= fv_clampc(p0_y0_q + p1_off[qi], pl_ymax);
      end
    end
  end

  // P2: tiles, product ty0 x W_mb, per-sample column selects and buffer rows
  wire [FV_MBX_W+2:0] pl_xa = p1_xc_q[0][FV_MBX_W+2:0];
  wire [FV_MBX_W+2:0] pl_xb = p1_xc_q[8][FV_MBX_W+2:0];
  wire [FV_MBY_W+2:0] pl_ya = p1_yc_q[0][FV_MBY_W+2:0];
  wire [FV_MBY_W+2:0] pl_yb = p1_yc_q[8][FV_MBY_W+2:0];
  wire [FV_MBX_W-1:0] pl_tx0 = pl_xa[FV_MBX_W+2:3];
  wire [FV_MBX_W-1:0] pl_tx1 = pl_xb[FV_MBX_W+2:3];
  wire [FV_MBY_W-1:0] pl_ty0 = pl_ya[FV_MBY_W+2:3];
  wire [FV_MBY_W-1:0] pl_ty1 = pl_yb[FV_MBY_W+2:3];
  wire [FV_MBX_W:0] pl_w = {1'b0, p0_wm1_q} + {{FV_MBX_W{1'b0}}, 1'b1};
  wire [    TI_W-1:0] pl_prod = {{(TI_W - FV_MBY_W) {1'b0}}, pl_ty0} *
                                {{(TI_W - FV_MBX_W - 1) {1'b0}}, pl_w};

  reg [TI_W-1:0] p2_prod_q;
  reg [FV_MBX_W-1:0] p2_tx0_q;
  reg [FV_MBX_W-1:0] p2_tx1_q;
  reg p2_two_x_q;
  reg p2_two_y_q;
  reg [2:0] p2_ya_q;  // first row mod 8
  reg [2:0] p2_yb_q;  // last row mod 8
  reg [3:0] p2_cc_q[0:8];  // column of sample i in the fetched 16-sample row
  reg [3:0] p2_rs_q[0:8];  // buffer row offset of area row r
  reg [CO_W-1:0] p2_dx;
  reg [CO_W-1:0] p2_dy;
  reg [3:0] p2_cc_d[0:8];
  reg [3:0] p2_rs_d[0:8];
  integer ci;
  integer di;
  always @* begin
    for (ci = 0; ci < 9; ci = ci + 1) begin
      p2_dx       = p1_xc_q[ci] - {p1_xc_q[0][CO_W-1:3], 3'b000};
      p2_dy       = p1_yc_q[ci] - p1_yc_q[0];
      p2_cc_d[ci] = p2_dx[3:0];
      p2_rs_d[ci] = p2_dy[3:0];
    end
  end
  always @(posedge clk) begin
    if (pl_st_q == PL_P2) begin
      p2_prod_q  <= pl_prod;
      p2_tx0_q   <= pl_tx0;
      p2_tx1_q   <= pl_tx1;
      p2_two_x_q <= (pl_tx1 != pl_tx0);
      p2_two_y_q <= (pl_ty1 != pl_ty0);
      p2_ya_q    <= pl_ya[2:0];
      p2_yb_q    <= pl_yb[2:0];
      for (di = 0; di < 9; di = di + 1) begin
        p2_cc_q[di] <= p2_cc_d[di];
        p2_rs_q[di] <= p2_rs_d[di];
      end
    end
  end

  // P3: tile indices and rows of the four bursts
  reg [TI_W-1:0] p3_tile_q[0:3];
  reg [3:0] p3_nrow_q[0:3];
  reg [2:0] p3_trow_q[0:3];
  reg [3:0] p3_brow_q[0:3];  // first buffer row offset of burst b
  wire [TI_W-1:0] pl_row1 = p2_prod_q + {{(TI_W - FV_MBX_W - 1) {1'b0}}, pl_w};
  wire [     3:0] pl_n0 = p2_two_y_q ? (4'd8 - {1'b0, p2_ya_q}) :
                                       ({1'b0, p2_yb_q} - {1'b0, p2_ya_q} + 4'd1);
  wire [3:0] pl_n1 = {1'b0, p2_yb_q} + 4'd1;
  integer bi;
  always @(posedge clk) begin
    if (pl_st_q == PL_P3) begin
      for (bi = 0; bi < 4; bi = bi + 1) begin
        p3_tile_q[bi] <= ((bi >= 2) ? pl_row1 : p2_prod_q) +
                         {{(TI_W - FV_MBX_W) {1'b0}}, ((bi % 2) == 1) ? p2_tx1_q : p2_tx0_q};
        p3_nrow_q[bi] <= (bi >= 2) ? pl_n1 : pl_n0;
        p3_trow_q[bi] <= (bi >= 2) ? 3'd0 : p2_ya_q;
        p3_brow_q[bi] <= (bi >= 2) ? pl_n0 : 4'd0;
      end
    end
  end

  // Burst issue
  wire pl_b_exists = (!pl_b_q[0] || p2_two_x_q) && (!pl_b_q[1] || p2_two_y_q);
  wire pl_b_last = (pl_b_q == 2'd3) || ((pl_b_q == 2'd2) && !p2_two_x_q) ||
                   ((pl_b_q == 2'd1) && !p2_two_y_q) ||
                   ((pl_b_q == 2'd0) && !p2_two_x_q && !p2_two_y_q);
  wire pl_load = (pl_st_q == PL_ISSUE) && pl_b_exists && (!pl_ar_v_q || crd_ar_ready);
  wire pl_step = (pl_st_q == PL_ISSUE) && (!pl_b_exists || pl_load);
  wire pl_end = pl_step && ((pl_b_q == 2'd3) || (pl_b_exists && pl_b_last));

  reg [2:0] pl_st_nxt;
  always @* begin
    pl_st_nxt = pl_st_q;
    case (pl_st_q)
      PL_IDLE:  if (rq_fire) pl_st_nxt = PL_P1;
      PL_P1:    pl_st_nxt = PL_P2;
      PL_P2:    pl_st_nxt = PL_P3;
      PL_P3:    pl_st_nxt = PL_ISSUE;
      PL_ISSUE: if (pl_end) pl_st_nxt = PL_IDLE;
      default:  pl_st_nxt = PL_IDLE;
    endcase
  end

  wire rs_done;  // a slot's nine beats are sent

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pl_st_q    <= PL_IDLE;
      pl_b_q     <= 2'd0;
      pl_wslot_q <= 2'd0;
      pl_used_q  <= 3'd0;
      pl_ar_v_q  <= 1'b0;
    end else begin
      pl_st_q   <= pl_st_nxt;
      pl_used_q <= pl_used_q + {2'b00, rq_fire} - {2'b00, rs_done};
      if (pl_st_q == PL_P3) pl_b_q <= 2'd0;
      else if (pl_step) pl_b_q <= pl_b_q + 2'd1;
      if (pl_end) pl_wslot_q <= pl_wslot_q + 2'd1;
      if (pl_load) pl_ar_v_q <= 1'b1;
      else if (pl_ar_v_q && crd_ar_ready) pl_ar_v_q <= 1'b0;
    end
  end

  // First buffer row of the slot: 9 x slot
  wire [RB_AW-1:0] pl_slot_row = {1'b0, pl_wslot_q, 3'b000} + {4'd0, pl_wslot_q};
  wire [FV_MEM_ADDR_W-1:0] pl_off = {
    {(FV_MEM_ADDR_W - TI_W - 7) {1'b0}}, p3_tile_q[pl_b_q], p3_trow_q[pl_b_q], 4'b0000
  };
  wire [5:0] pl_len6 = (BPR == 2) ? ({1'b0, p3_nrow_q[pl_b_q], 1'b0} - 6'd1) :
                                    ({2'b00, p3_nrow_q[pl_b_q]} - 6'd1);
  always @(posedge clk) begin
    if (pl_load) begin
      pl_ar_q[FV_MRQ_ADDR_LSB+:FV_MRQ_ADDR_W] <= p0_base_q + pl_off;
      pl_ar_q[FV_MRQ_LEN_LSB+:FV_MRQ_LEN_W] <= pl_len6[FV_MEM_LEN_W-1:0];
      pl_ar_q[FV_MRQ_CH_LSB+:FV_MRQ_CH_W] <= p0_ch_q;
      pl_ar_q[FV_MRQ_TAG_LSB+:FV_MRQ_TAG_W] <= p0_tag_q;
      pl_ar_q[FV_MRQ_TAGV_LSB+:FV_MRQ_TAGV_W] <= 1'b1;
      pl_ar_q[FV_MRQ_CLI_LSB+:FV_MRQ_CLI_W] <= FV_CLI_CFETCH;
      pl_rt_q <= {pl_b_q[0], pl_b_last, pl_slot_row + {2'b00, p3_brow_q[pl_b_q]}};
    end
  end

  assign crd_ar_valid = pl_ar_v_q;
  assign crd_ar_data  = pl_ar_q;
  assign crd_ar_rt    = pl_rt_q;

  // Per-slot selects for the response (written at the end of planning)
  reg     [9*4-1:0] sl_cc_q[0:SLOTS-1];
  reg     [9*4-1:0] sl_rs_q[0:SLOTS-1];
  integer           si;
  always @(posedge clk) begin
    if (pl_st_q == PL_P3) begin
      for (si = 0; si < 9; si = si + 1) begin
        sl_cc_q[pl_wslot_q][4*si+:4] <= p2_cc_q[si];
        sl_rs_q[pl_wslot_q][4*si+:4] <= p2_rs_q[si];
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Buffer and responses
  // ---------------------------------------------------------------------------------------
  reg  [2:0] rs_arr_q;  // slots whose beats are all in, not yet answered
  reg  [1:0] rs_rslot_q;  // slot being answered
  reg        rs_act_q;
  reg  [3:0] rs_r_q;  // area row 0..8
  wire       rs_start = !rs_act_q && (rs_arr_q != 3'd0);
  wire       rs_last = rs_act_q && (rs_r_q == 4'd8);
  assign rs_done = rs_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rs_arr_q   <= 3'd0;
      rs_rslot_q <= 2'd0;
      rs_act_q   <= 1'b0;
      rs_r_q     <= 4'd0;
    end else begin
      rs_arr_q <= rs_arr_q + {2'b00, crd_bt_valid && crd_bt_last} - {2'b00, rs_start};
      if (rs_start) begin
        rs_act_q <= 1'b1;
        rs_r_q   <= 4'd0;
      end else if (rs_act_q) begin
        rs_act_q <= !rs_last;
        rs_r_q   <= rs_r_q + 4'd1;
      end
      if (rs_last) rs_rslot_q <= rs_rslot_q + 2'd1;
    end
  end

  // Read row of area row r: slot row + the clamped row offset
  reg     [3:0] rs_rsel;
  integer       ri;
  always @* begin
    rs_rsel = 4'd0;
    for (ri = 0; ri < 9; ri = ri + 1) begin
      if (rs_r_q == ri[3:0]) rs_rsel = sl_rs_q[rs_rslot_q][4*ri+:4];
    end
  end
  wire [RB_AW-1:0] rs_slot_row = {1'b0, rs_rslot_q, 3'b000} + {4'd0, rs_rslot_q};
  wire [RB_AW-1:0] rs_raddr = rs_slot_row + {2'b00, rs_rsel};
  wire [2*128-1:0] rs_rdata;

  genvar gs;
  genvar gp;
  generate
    for (gs = 0; gs < 2; gs = gs + 1) begin : g_side
      for (gp = 0; gp < BPR; gp = gp + 1) begin : g_part
        fv_ram_1r1w #(
          .WIDTH (FV_MEM_DATA_W),
          .DEPTH (RB_DEPTH),
          .ADDR_W(RB_AW)
        ) u_ram (
          .clk    (clk),
          .wr_en  (crd_bt_valid && (crd_bt_side == gs[0]) && (crd_bt_part == gp[BPR_W-1:0])),
          .wr_addr(crd_bt_addr),
          .wr_data(crd_bt_data),
          .rd_en  (rs_act_q),
          .rd_addr(rs_raddr),
          .rd_data(rs_rdata[gs*128+gp*FV_MEM_DATA_W+:FV_MEM_DATA_W])
        );
      end
    end
  endgenerate

  // Sample selection one cycle after the read, response register
  reg                 rd_v_q;
  reg     [      1:0] rd_slot_q;
  reg                 ro_v_q;
  reg     [CRD_W-1:0] ro_data_q;
  reg     [CRD_W-1:0] rd_sel;
  integer             ei;
  always @* begin
    for (ei = 0; ei < 9; ei = ei + 1) begin
      rd_sel[8*ei+:8]    = rs_rdata[{sl_cc_q[rd_slot_q][4*ei+:4], 1'b0, 3'b000}+:8];
      rd_sel[72+8*ei+:8] = rs_rdata[{sl_cc_q[rd_slot_q][4*ei+:4], 1'b1, 3'b000}+:8];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_v_q <= 1'b0;
      ro_v_q <= 1'b0;
    end else begin
      rd_v_q <= rs_act_q;
      ro_v_q <= rd_v_q;
    end
  end

  always @(posedge clk) begin
    if (rs_act_q) rd_slot_q <= rs_rslot_q;
    if (rd_v_q) ro_data_q <= rd_sel;
  end

  assign md_mc_crd_rvalid = ro_v_q;
  assign md_mc_crd_rdata  = ro_data_q;

  // Clamped coordinates above the tile bits, the rows of the range ends (their selects carry
  // them), and bits the planner does not need
  wire crd_unused = ^{pl_xa[2:0], pl_xb[2:0], pl_len6[5], p2_dx[CO_W-1:4], p2_dy[CO_W-1:4],
                      p1_xc_q[0][CO_W-1:FV_MBX_W+3], p1_xc_q[8][CO_W-1:FV_MBX_W+3],
                      p1_yc_q[0][CO_W-1:FV_MBY_W+3], p1_yc_q[8][CO_W-1:FV_MBY_W+3], p0_list_q,
                      rq_ftb};

endmodule
