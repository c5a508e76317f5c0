// fv_md_reach: MC-reachable test (doc/algorithms-me.rst, MC-reachable range) of the eight
//   motion vectors of a derived candidate (P_Skip: element 0; B direct: element 2q + l, quadrant
//   q, list l). A quarter-pel MV of list X is reachable when, with ix = mv.x >> 2, iy = mv.y >>
//   2, BT = 16 BTOP[X] and Y0 = 16 MBY:
//     -16 K + 2 <= ix <= 16 K - 3,  BT - Y0 + 2 <= iy <= BT + ROWS - Y0 - 19,
//     -8192 <= mv.x <= 8191,  -4 VMAX <= mv.y <= 4 VMAX - 1,
//   K and ROWS of the frame type's belt (fv_belt.vh), VMAX = 64, 128, 256 or 512 by level_idc
//   (9..10, 11..20, 21..30, 31 and above). The x range of a 14-bit MV always holds.
// Function: s1 the row bounds BT - Y0 + 2, BT + ROWS - Y0 - 19 per list and the integer parts;
//   s2 the comparisons; md_rc_out_ok is the AND over the elements selected by md_rc_in_use.
// Latency: 2 cycles from md_rc_in_valid to md_rc_out_valid; fully pipelined.
// Handshakes: valid pulses, no back-pressure. Reset: rst_n clears the valids; data registers
//   load with enables.
module fv_md_reach #(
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
  md_rc_in_valid,
  md_rc_in_b,
  md_rc_in_mby,
  md_rc_in_btop,
  md_rc_in_level,
  md_rc_in_mv,
  md_rc_in_use,
  md_rc_out_valid,
  md_rc_out_ok,
  md_rc_out_each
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
  `include "fv_belt.vh"

  // Clock and reset
  input wire clk;  // clock
  input wire rst_n;  // reset, active low, asynchronous
  // Test request
  input wire md_rc_in_valid;  // MVs present
  input wire md_rc_in_b;  // 1: B frame (B belts), 0: P frame
  input wire [FV_MBY_W-1:0] md_rc_in_mby;  // MB row
  input wire [2*FV_BTOP_W-1:0] md_rc_in_btop;  // MBH BTOP[l], signed MB rows
  input wire [7:0] md_rc_in_level;  // level_idc of the frame
  input wire [8*FV_MV2_W-1:0] md_rc_in_mv;  // MV of element e = 2q + l
  input wire [7:0] md_rc_in_use;  // element e is tested
  // Result
  output reg md_rc_out_valid;  // result present, 2 cycles after the request
  output reg md_rc_out_ok;  // every tested element is reachable
  output reg [7:0] md_rc_out_each;  // element e is reachable (1 for elements not tested)

  localparam integer YW = 14;  // signed row bounds and iy, |value| < 4,096 + rows
  // Column bounds of ix: -16 K + 2 .. 16 K - 3
  localparam integer XLO_P_I = 2 - 16 * FV_BELT_P_K;
  localparam integer XHI_P_I = 16 * FV_BELT_P_K - 3;
  localparam integer XLO_B_I = 2 - 16 * FV_BELT_B_K;
  localparam integer XHI_B_I = 16 * FV_BELT_B_K - 3;
  localparam signed [YW-1:0] XLO_P = $signed(XLO_P_I[YW-1:0]);
  localparam signed [YW-1:0] XHI_P = $signed(XHI_P_I[YW-1:0]);
  localparam signed [YW-1:0] XLO_B = $signed(XLO_B_I[YW-1:0]);
  localparam signed [YW-1:0] XHI_B = $signed(XHI_B_I[YW-1:0]);
  localparam signed [YW-1:0] ROWS_P = $signed(CFG_P_BELT_ROWS[YW-1:0]);
  localparam signed [YW-1:0] ROWS_B = $signed(CFG_B_BELT_ROWS[YW-1:0]);

  generate
    if ((FV_CFG_ERR != 0) || (FV_BELT_CFG_OK == 0) || ((CFG_FME_EN != 0) && (CFG_FME_EN != 1)))
    begin : g_bad_cfg
      $error("fv_md_reach: configuration parameters out of range");
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // s1: row bounds per list, the integer parts, the x bounds and VMAX of the frame
  // ---------------------------------------------------------------------------------------
  reg md_rc_v_s1;
  reg signed [YW-1:0] md_rc_ylo_s1[0:1];
  reg signed [YW-1:0] md_rc_yhi_s1[0:1];
  reg [8*FV_MV2_W-1:0] md_rc_mv_s1;
  reg [7:0] md_rc_use_s1;
  reg md_rc_b_s1;
  reg signed [YW-1:0] md_rc_vmax4_s1;  // 4 VMAX

  wire signed [YW-1:0] md_rc_rows = md_rc_in_b ? ROWS_B : ROWS_P;
  wire signed [YW-1:0] md_rc_y0 = $signed({{(YW - FV_MBY_W - 4) {1'b0}}, md_rc_in_mby, 4'd0});
  reg signed [YW-1:0] md_rc_bt[0:1];
  integer kl;
  always @* begin
    for (kl = 0; kl < 2; kl = kl + 1) begin
      md_rc_bt[kl] = $signed(
        {
          {(YW - FV_BTOP_W - 4) {md_rc_in_btop[kl*FV_BTOP_W+FV_BTOP_W-1]}},
          md_rc_in_btop[kl*FV_BTOP_W +: FV_BTOP_W],
          4'd0
        }
      );
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_rc_v_s1 <= 1'b0;
    end else begin
      md_rc_v_s1 <= md_rc_in_valid;
    end
  end

  always @(posedge clk) begin
    if (md_rc_in_valid) begin
      md_rc_ylo_s1[0] <= md_rc_bt[0] - md_rc_y0 + 14'sd2;
      md_rc_ylo_s1[1] <= md_rc_bt[1] - md_rc_y0 + 14'sd2;
      md_rc_yhi_s1[0] <= md_rc_bt[0] + md_rc_rows - md_rc_y0 - 14'sd19;
      md_rc_yhi_s1[1] <= md_rc_bt[1] + md_rc_rows - md_rc_y0 - 14'sd19;
      md_rc_mv_s1 <= md_rc_in_mv;
      md_rc_use_s1 <= md_rc_in_use;
      md_rc_b_s1 <= md_rc_in_b;
      md_rc_vmax4_s1  <= (md_rc_in_level <= 8'd10) ? 14'sd256 :
        (md_rc_in_level <= 8'd20) ? 14'sd512 : (md_rc_in_level <= 8'd30) ? 14'sd1024 : 14'sd2048;
    end
  end

  // ---------------------------------------------------------------------------------------
  // s2: comparisons
  // ---------------------------------------------------------------------------------------
  reg     [7:0] md_rc_each_nxt;
  integer       ke;
  always @* begin
    for (ke = 0; ke < 8; ke = ke + 1) begin : g_el
      reg signed [FV_MV_W-1:0] mx;
      reg signed [FV_MV_W-1:0] my;
      reg signed [     YW-1:0] ix;
      reg signed [     YW-1:0] iy;
      reg signed [     YW-1:0] myx;
      mx = $signed(md_rc_mv_s1[ke*FV_MV2_W+FV_MV_X_LSB +: FV_MV_W]);
      my = $signed(md_rc_mv_s1[ke*FV_MV2_W+FV_MV_Y_LSB +: FV_MV_W]);
      ix = $signed({{(YW - FV_MV_W + 2) {mx[FV_MV_W-1]}}, mx[FV_MV_W-1:2]});
      iy = $signed({{(YW - FV_MV_W + 2) {my[FV_MV_W-1]}}, my[FV_MV_W-1:2]});
      myx = $signed({{(YW - FV_MV_W) {my[FV_MV_W-1]}}, my});
      md_rc_each_nxt[ke] = !md_rc_use_s1[ke] || (
        (ix >= (md_rc_b_s1 ? XLO_B : XLO_P)) && (ix <= (md_rc_b_s1 ? XHI_B : XHI_P)) &&
        (iy >= md_rc_ylo_s1[ke%2]) && (iy <= md_rc_yhi_s1[ke%2]) &&
        (myx >= -md_rc_vmax4_s1) && (myx <= md_rc_vmax4_s1 - 14'sd1));
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_rc_out_valid <= 1'b0;
    end else begin
      md_rc_out_valid <= md_rc_v_s1;
    end
  end

  always @(posedge clk) begin
    if (md_rc_v_s1) begin
      md_rc_out_each <= md_rc_each_nxt;
      md_rc_out_ok   <= &md_rc_each_nxt;
    end
  end

endmodule
