// fv_tq_dequant: dequantization (scaling) of one block (16 lanes) per cycle, flat scaling.
// Function (doc/algorithms-coding.rst, Dequantization; the standard's clause 8.5.12.1, 8.5.10,
//   8.5.11.2 with LevelScale = 16 v): t = c * v[QP%6][class], then by mode
//   4x4 (normal): d = t << QP/6
//   luma DC:      QP/6 >= 6: d = (16 t) << (QP/6 - 6); else d = (16 t + 2^(5 - QP/6)) >> (6 - QP/6)
//   chroma DC:    d = ((16 t) << QP/6) >> 5
//   DC modes use class a on every lane. The result saturates to OW bits (for levels produced by
//   fv_tq_quant from real residuals |d| stays below 2^16, so the saturation never acts).
// Stages: 1 product c * v; 2 shift, rounding and saturation.
// Latency: 2 cycles, fully pipelined, no back-pressure. Lane e is position (e / 4, e % 4).
// Handshakes: tq_in_valid / tq_out_valid; tq_in_sb travels with the block.
// Reset: rst_n clears the valid pipeline; data registers load with valid only.
module fv_tq_dequant #(
  parameter integer IW   = 18,  // input width, signed (levels, or inverse-Hadamard DC values)
  parameter integer OW   = 18,  // output width, signed, saturating
  parameter integer SB_W = 1    // sideband width
) (
  // Clock and reset
  input  wire             clk,           // clock
  input  wire             rst_n,         // reset, active low, asynchronous
  // Input block and its parameters
  input  wire             tq_in_valid,   // block present
  input  wire [16*IW-1:0] tq_in_coef,    // lane e at [e*IW +: IW]
  input  wire [      3:0] tq_in_q6,      // QP / 6 of the block's component
  input  wire [      2:0] tq_in_r6,      // QP % 6
  input  wire [      1:0] tq_in_mode,    // 0: 4x4, 1: luma DC, 2: chroma DC
  input  wire [ SB_W-1:0] tq_in_sb,      // sideband
  // Output block
  output wire             tq_out_valid,  // scaled coefficients present
  output wire [16*OW-1:0] tq_out_coef,   // lane e at [e*OW +: OW]
  output wire [ SB_W-1:0] tq_out_sb      // sideband
);

  localparam integer TW = IW + 6;  // c * v (v < 32)
  localparam integer XW = TW + 13;  // after a left shift by up to 12 (4 + QP/6)
  localparam [XW-1:0] ONE = 1;
  localparam [1:0] MODE_4X4 = 2'd0;
  localparam [1:0] MODE_LDC = 2'd1;

  generate
    if ((IW < 12) || (OW < 16) || (OW > XW) || (SB_W < 1)) begin : g_bad_param
      $error("fv_tq_dequant: IW must be at least 12, OW 16..IW+19, SB_W at least 1");
    end
  endgenerate

  // v[r6][class] = normAdjust4x4 (clause 8.5.9)
  function automatic [4:0] v_tab;
    input [2:0] r6;
    input [1:0] cls;  // 0 a, 1 b, 2 c
    begin
      case ({
        r6, cls
      })
        {3'd0, 2'd0} : v_tab = 5'd10;
        {3'd1, 2'd0} : v_tab = 5'd11;
        {3'd2, 2'd0} : v_tab = 5'd13;
        {3'd3, 2'd0} : v_tab = 5'd14;
        {3'd4, 2'd0} : v_tab = 5'd16;
        {3'd5, 2'd0} : v_tab = 5'd18;
        {3'd0, 2'd1} : v_tab = 5'd16;
        {3'd1, 2'd1} : v_tab = 5'd18;
        {3'd2, 2'd1} : v_tab = 5'd20;
        {3'd3, 2'd1} : v_tab = 5'd23;
        {3'd4, 2'd1} : v_tab = 5'd25;
        {3'd5, 2'd1} : v_tab = 5'd29;
        {3'd0, 2'd2} : v_tab = 5'd13;
        {3'd1, 2'd2} : v_tab = 5'd14;
        {3'd2, 2'd2} : v_tab = 5'd16;
        {3'd3, 2'd2} : v_tab = 5'd18;
        {3'd4, 2'd2} : v_tab = 5'd20;
        {3'd5, 2'd2} : v_tab = 5'd23;
        default:       v_tab = 5'd0;
      endcase
    end
  endfunction

  reg              tq_valid_s1;
  reg              tq_valid_s2;
  reg  [16*TW-1:0] tq_t_s1;  // c * v
  reg  [      3:0] tq_q6_s1;
  reg  [      1:0] tq_mode_s1;
  reg  [ SB_W-1:0] tq_sb_s1;
  reg  [16*OW-1:0] tq_d_s2;
  reg  [ SB_W-1:0] tq_sb_s2;
  wire [16*TW-1:0] tq_t_nxt;
  wire [16*OW-1:0] tq_d_nxt;

  genvar gl;
  generate
    for (gl = 0; gl < 16; gl = gl + 1) begin : g_lane
      localparam integer ROW = gl / 4;
      localparam integer COL = gl % 4;
      localparam [1:0] CLS = ((ROW % 2 == 0) && (COL % 2 == 0)) ? 2'd0 :
                             ((ROW % 2 == 1) && (COL % 2 == 1)) ? 2'd1 : 2'd2;
      // Stage 1: product with v (low TW bits of the two's complement product are exact)
      wire [   4:0] v = v_tab(tq_in_r6, (tq_in_mode == MODE_4X4) ? CLS : 2'd0);
      wire [IW-1:0] c = tq_in_coef[gl*IW +: IW];
      wire [TW-1:0] cx = {{(TW - IW) {c[IW-1]}}, c};
      wire [TW-1:0] vx = {{(TW - 5) {1'b0}}, v};
      assign tq_t_nxt[gl*TW +: TW] = cx * vx;
      // Stage 2: shift and rounding by mode, then saturation to OW bits
      wire [TW-1:0] t = tq_t_s1[gl*TW +: TW];
      wire [XW-1:0] tx = {{(XW - TW) {t[TW-1]}}, t};
      wire [XW-1:0] t16 = {tx[XW-5:0], 4'd0};
      reg  [XW-1:0] d;
      always @* begin
        case (tq_mode_s1)
          MODE_4X4: d = tx << tq_q6_s1;
          MODE_LDC: begin
            if (tq_q6_s1 >= 4'd6) begin
              d = t16 << (tq_q6_s1 - 4'd6);
            end else begin
              d = $unsigned($signed(t16 + (ONE << (4'd5 - tq_q6_s1))) >>> (4'd6 - tq_q6_s1));
            end
          end
          default:  d = $unsigned($signed(t16 << tq_q6_s1) >>> 5);
        endcase
      end
      // saturation: the value fits OW bits when bits XW-1..OW-1 are all equal
      wire fits = (d[XW-1:OW-1] == {(XW-OW+1){1'b0}}) || (d[XW-1:OW-1] == {(XW-OW+1){1'b1}});
      assign tq_d_nxt[gl*OW +: OW] = fits ? d[OW-1:0] :
                                     d[XW-1] ? {1'b1, {(OW-1){1'b0}}} : {1'b0, {(OW-1){1'b1}}};
    end
  endgenerate

  // Valid pipeline (control, reset)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tq_valid_s1 <= 1'b0;
      tq_valid_s2 <= 1'b0;
    end else begin
      tq_valid_s1 <= tq_in_valid;
      tq_valid_s2 <= tq_valid_s1;
    end
  end

  // Data registers
  always @(posedge clk) begin
    if (tq_in_valid) begin
      tq_t_s1    <= tq_t_nxt;
      tq_q6_s1   <= tq_in_q6;
      tq_mode_s1 <= tq_in_mode;
      tq_sb_s1   <= tq_in_sb;
    end
    if (tq_valid_s1) begin
      tq_d_s2  <= tq_d_nxt;
      tq_sb_s2 <= tq_sb_s1;
    end
  end

  assign tq_out_valid = tq_valid_s2;
  assign tq_out_coef  = tq_d_s2;
  assign tq_out_sb    = tq_sb_s2;

endmodule
