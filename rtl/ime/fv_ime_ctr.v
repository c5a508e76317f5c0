// fv_ime_ctr: search center of one list (doc/algorithms-me.rst, search center): the 16x16
//   predictor rounded to the 4-pel grid, then the level, frame and belt clamps in that order.
// Function: g = (pmv + 8) >> 4 per component (grid units); level clamp to the MV range of the
//   level class (VMAX 64, 128, 256, 512) shrunk by the search range and margins; frame clamp of
//   the center block to one MB outside the coded picture; belt clamp to +/- CLAMP_X and to
//   [CY_MIN, CY_MAX] rows below the belt top. P frames use the P ranges and belt limits, B frames
//   the B ones. All bounds are multiples of the grid, so every clamp keeps g on the grid.
// Pipeline: stage 1 rounding, level clamp and the other bounds; stage 2 frame clamp; stage 3
//   belt clamp. Latency 3 cycles from in_valid to out_valid; one operation in flight at a time.
// Handshakes: none (in_valid / out_valid pulses). Reset: rst_n clears the valids; datapath
//   registers load with enables.
module fv_ime_ctr #(
  parameter integer MBX_W     = 8,    // MB column width
  parameter integer MBY_W     = 8,    // MB row width
  parameter integer BTOP_W    = 10,   // signed belt top, MB rows
  parameter integer GW        = 10,   // signed grid component width of the result
  parameter integer P_SR_X    = 128,  // P search range, full-pel
  parameter integer P_SR_Y    = 64,
  parameter integer B_SR_X    = 64,   // B search range per list, full-pel
  parameter integer B_SR_Y    = 32,
  parameter integer P_CLAMP_X = 40,   // belt center clamp limits, full-pel (doc/belt.rst)
  parameter integer P_CY_MIN  = 72,
  parameter integer P_CY_MAX  = 168,
  parameter integer B_CLAMP_X = 56,
  parameter integer B_CY_MIN  = 40,
  parameter integer B_CY_MAX  = 104
) (
  // Clock and reset
  input  wire              clk,        // clock
  input  wire              rst_n,      // reset, active low, asynchronous
  // Operands (held while in_valid is high)
  input  wire              in_valid,   // operands valid
  input  wire              in_bfr,     // B frame: B ranges and limits
  input  wire [      27:0] in_pmv,     // 16x16 predictor, quarter-pel, x at [13:0]
  input  wire [ MBX_W-1:0] in_mbx,     // MB column
  input  wire [ MBY_W-1:0] in_mby,     // MB row
  input  wire [ MBX_W-1:0] in_mbwm1,   // frame width in MBs minus 1
  input  wire [ MBY_W-1:0] in_mbhm1,   // frame height in MBs minus 1
  input  wire [BTOP_W-1:0] in_btop,    // belt top of the list's belt, MB rows, signed
  input  wire [       1:0] in_vcls,    // level class: VMAX = 64 << in_vcls
  // Result
  output wire              out_valid,  // pulse: out_gx, out_gy valid (held until next result)
  output wire [    GW-1:0] out_gx,     // center, grid units, signed
  output wire [    GW-1:0] out_gy
);

  localparam integer IW = 14;  // signed intermediate width

  // Level clamp bounds, grid units: grid_lo(a) = (a + 3) >> 2, grid_hi(a) = a >> 2.
  localparam integer PXLO = (-2048 + P_SR_X + 4 + 3) >>> 2;
  localparam integer PXHI = (2047 - P_SR_X - 4) >>> 2;
  localparam integer BXLO = (-2048 + B_SR_X + 4 + 3) >>> 2;
  localparam integer BXHI = (2047 - B_SR_X - 4) >>> 2;
  localparam integer PYLO0 = (-64 + P_SR_Y + 3 + 3) >>> 2;
  localparam integer PYLO1 = (-128 + P_SR_Y + 3 + 3) >>> 2;
  localparam integer PYLO2 = (-256 + P_SR_Y + 3 + 3) >>> 2;
  localparam integer PYLO3 = (-512 + P_SR_Y + 3 + 3) >>> 2;
  localparam integer PYHI0 = (64 - 1 - P_SR_Y - 3) >>> 2;
  localparam integer PYHI1 = (128 - 1 - P_SR_Y - 3) >>> 2;
  localparam integer PYHI2 = (256 - 1 - P_SR_Y - 3) >>> 2;
  localparam integer PYHI3 = (512 - 1 - P_SR_Y - 3) >>> 2;
  localparam integer BYLO0 = (-64 + B_SR_Y + 3 + 3) >>> 2;
  localparam integer BYLO1 = (-128 + B_SR_Y + 3 + 3) >>> 2;
  localparam integer BYLO2 = (-256 + B_SR_Y + 3 + 3) >>> 2;
  localparam integer BYLO3 = (-512 + B_SR_Y + 3 + 3) >>> 2;
  localparam integer BYHI0 = (64 - 1 - B_SR_Y - 3) >>> 2;
  localparam integer BYHI1 = (128 - 1 - B_SR_Y - 3) >>> 2;
  localparam integer BYHI2 = (256 - 1 - B_SR_Y - 3) >>> 2;
  localparam integer BYHI3 = (512 - 1 - B_SR_Y - 3) >>> 2;

  localparam integer I_PCYMIN_INT = P_CY_MIN / 4;  // typed belt bounds, grid units
  localparam signed [IW-1:0] I_PCYMIN = $signed(I_PCYMIN_INT[IW-1:0]);
  localparam integer I_PCYMAX_INT = P_CY_MAX / 4;
  localparam signed [IW-1:0] I_PCYMAX = $signed(I_PCYMAX_INT[IW-1:0]);
  localparam integer I_BCYMIN_INT = B_CY_MIN / 4;
  localparam signed [IW-1:0] I_BCYMIN = $signed(I_BCYMIN_INT[IW-1:0]);
  localparam integer I_BCYMAX_INT = B_CY_MAX / 4;
  localparam signed [IW-1:0] I_BCYMAX = $signed(I_BCYMAX_INT[IW-1:0]);
  localparam integer I_PCX_INT = P_CLAMP_X / 4;
  localparam signed [IW-1:0] I_PCX = $signed(I_PCX_INT[IW-1:0]);
  localparam integer I_BCX_INT = B_CLAMP_X / 4;
  localparam signed [IW-1:0] I_BCX = $signed(I_BCX_INT[IW-1:0]);
  localparam signed [IW-1:0] C_ONE = 1;

  generate
    if (P_CLAMP_X % 4 != 0 || B_CLAMP_X % 4 != 0 || P_CY_MIN % 4 != 0 || P_CY_MAX % 4 != 0 ||
        B_CY_MIN % 4 != 0 || B_CY_MAX % 4 != 0 || MBX_W > IW - 4 || MBY_W > IW - 4 ||
        BTOP_W > IW - 4 || GW > IW) begin : g_bad_par
      $error("fv_ime_ctr: belt limits must be multiples of 4 and widths fit the datapath");
      fv_ime_illegal_parameter u_stop ();
    end
  endgenerate


  // ---------------------------------------------------------------------------------------------
  // Stage 1: rounding to the grid, level clamp; frame and belt bounds.
  // ---------------------------------------------------------------------------------------------
  wire signed [IW-1:0] c_pmvx = $signed({{(IW - 14) {in_pmv[13]}}, in_pmv[13:0]});
  wire signed [IW-1:0] c_pmvy = $signed({{(IW - 14) {in_pmv[27]}}, in_pmv[27:14]});
  wire signed [IW-1:0] c_gx0 = (c_pmvx + 8) >>> 4;
  wire signed [IW-1:0] c_gy0 = (c_pmvy + 8) >>> 4;
  reg signed  [IW-1:0] c_ylo;  // level class bounds
  reg signed  [IW-1:0] c_yhi;

  always @(*) begin
    case ({
      in_bfr, in_vcls
    })
      3'b000:  {c_ylo, c_yhi} = {PYLO0[IW-1:0], PYHI0[IW-1:0]};
      3'b001:  {c_ylo, c_yhi} = {PYLO1[IW-1:0], PYHI1[IW-1:0]};
      3'b010:  {c_ylo, c_yhi} = {PYLO2[IW-1:0], PYHI2[IW-1:0]};
      3'b011:  {c_ylo, c_yhi} = {PYLO3[IW-1:0], PYHI3[IW-1:0]};
      3'b100:  {c_ylo, c_yhi} = {BYLO0[IW-1:0], BYHI0[IW-1:0]};
      3'b101:  {c_ylo, c_yhi} = {BYLO1[IW-1:0], BYHI1[IW-1:0]};
      3'b110:  {c_ylo, c_yhi} = {BYLO2[IW-1:0], BYHI2[IW-1:0]};
      default: {c_ylo, c_yhi} = {BYLO3[IW-1:0], BYHI3[IW-1:0]};
    endcase
  end

  wire signed [IW-1:0] c_xlo = in_bfr ? $signed(BXLO[IW-1:0]) : $signed(PXLO[IW-1:0]);
  wire signed [IW-1:0] c_xhi = in_bfr ? $signed(BXHI[IW-1:0]) : $signed(PXHI[IW-1:0]);
  wire signed [IW-1:0] c_mbx = $signed({{(IW - MBX_W) {1'b0}}, in_mbx});
  wire signed [IW-1:0] c_mby = $signed({{(IW - MBY_W) {1'b0}}, in_mby});
  wire signed [IW-1:0] c_mbw = $signed({{(IW - MBX_W) {1'b0}}, in_mbwm1}) + C_ONE;
  wire signed [IW-1:0] c_mbh = $signed({{(IW - MBY_W) {1'b0}}, in_mbhm1}) + C_ONE;
  wire signed [IW-1:0] c_btop = $signed({{(IW - BTOP_W) {in_btop[BTOP_W-1]}}, in_btop});
  // Belt rows: the center block's top row lies CY_MIN .. CY_MAX rows below BT, that is
  // g.y in [CY_MIN / 4 - 4 (mby - BTOP), CY_MAX / 4 - 4 (mby - BTOP)].
  wire signed [IW-1:0] c_rel4 = (c_mby - c_btop) <<< 2;
  wire signed [IW-1:0] c_cymin = in_bfr ? I_BCYMIN : I_PCYMIN;
  wire signed [IW-1:0] c_cymax = in_bfr ? I_BCYMAX : I_PCYMAX;
  wire signed [IW-1:0] c_cx = in_bfr ? I_BCX : I_PCX;

  // Clip3(lo, hi, v) of each stage: v < lo gives lo, else v > hi gives hi, else v
  wire signed [IW-1:0] c_gx1 = (c_gx0 < c_xlo) ? c_xlo : ((c_gx0 > c_xhi) ? c_xhi : c_gx0);
  wire signed [IW-1:0] c_gy1 = (c_gy0 < c_ylo) ? c_ylo : ((c_gy0 > c_yhi) ? c_yhi : c_gy0);

  reg                  c_v1_q;
  reg signed  [IW-1:0] c_gx1_q;
  reg signed  [IW-1:0] c_gy1_q;
  reg signed  [IW-1:0] c_fxlo_q;  // frame bounds
  reg signed  [IW-1:0] c_fxhi_q;
  reg signed  [IW-1:0] c_fylo_q;
  reg signed  [IW-1:0] c_fyhi_q;
  reg signed  [IW-1:0] c_bxlo_q;  // belt bounds
  reg signed  [IW-1:0] c_bxhi_q;
  reg signed  [IW-1:0] c_bylo_q;
  reg signed  [IW-1:0] c_byhi_q;

  always @(posedge clk) begin
    if (in_valid) begin
      c_gx1_q  <= c_gx1;
      c_gy1_q  <= c_gy1;
      c_fxlo_q <= -((c_mbx + 1) <<< 2);
      c_fxhi_q <= (c_mbw - c_mbx) <<< 2;
      c_fylo_q <= -((c_mby + 1) <<< 2);
      c_fyhi_q <= (c_mbh - c_mby) <<< 2;
      c_bxlo_q <= -c_cx;
      c_bxhi_q <= c_cx;
      c_bylo_q <= c_cymin - c_rel4;
      c_byhi_q <= c_cymax - c_rel4;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stage 2: frame clamp. Stage 3: belt clamp (last, so that it always holds).
  // ---------------------------------------------------------------------------------------------
  wire signed [IW-1:0] c_gx2;
  wire signed [IW-1:0] c_gy2;
  wire signed [IW-1:0] c_gx3;
  wire signed [IW-1:0] c_gy3;
  reg                  c_v2_q;
  reg signed  [IW-1:0] c_gx2_q;
  reg signed  [IW-1:0] c_gy2_q;
  reg                  c_v3_q;
  reg signed  [IW-1:0] c_gx3_q;
  reg signed  [IW-1:0] c_gy3_q;

  assign c_gx2 = (c_gx1_q < c_fxlo_q) ? c_fxlo_q : ((c_gx1_q > c_fxhi_q) ? c_fxhi_q : c_gx1_q);
  assign c_gy2 = (c_gy1_q < c_fylo_q) ? c_fylo_q : ((c_gy1_q > c_fyhi_q) ? c_fyhi_q : c_gy1_q);
  assign c_gx3 = (c_gx2_q < c_bxlo_q) ? c_bxlo_q : ((c_gx2_q > c_bxhi_q) ? c_bxhi_q : c_gx2_q);
  assign c_gy3 = (c_gy2_q < c_bylo_q) ? c_bylo_q : ((c_gy2_q > c_byhi_q) ? c_byhi_q : c_gy2_q);

  always @(posedge clk) begin
    if (c_v1_q) begin
      c_gx2_q <= c_gx2;
      c_gy2_q <= c_gy2;
    end
    if (c_v2_q) begin
      c_gx3_q <= c_gx3;
      c_gy3_q <= c_gy3;
    end
  end

  // The belt bounds are read one stage later than they were formed; they stay valid because
  // their registers load only with the next in_valid, which the caller issues after out_valid.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_v1_q <= 1'b0;
      c_v2_q <= 1'b0;
      c_v3_q <= 1'b0;
    end else begin
      c_v1_q <= in_valid;
      c_v2_q <= c_v1_q;
      c_v3_q <= c_v2_q;
    end
  end

  assign out_valid = c_v3_q;
  assign out_gx    = c_gx3_q[GW-1:0];
  assign out_gy    = c_gy3_q[GW-1:0];

  wire c_unused = &{1'b0, c_gx3_q[IW-1:GW], c_gy3_q[IW-1:GW]};

endmodule
