// fv_tq_quant: forward quantization of one 4x4 block (16 lanes) per cycle.
// Function (doc/algorithms-coding.rst, Quantization): level = Sign(W) * ((Abs(W) * MF + f)
//   >> qbits), qbits = 15 + QP/6, MF by QP%6 and the lane's position class, f = F_INTRA or
//   F_INTER by QP/6; DC mode (Intra16x16 luma DC, chroma DC): MF of class a on every lane,
//   2 f and qbits + 1. Every level is clamped to magnitude 2063. AC mode forces lane 0 to 0
//   (the DC term is coded in the DC block); zero mode forces every lane to 0 (skip MBs).
// Stages: 1 signed product W * MF; 2 magnitude plus rounding (|P| + f = f + ~P + 1 for a
//   negative product, one three-input add); 3 shift by qbits, clamp, sign restore.
// Latency: 3 cycles, fully pipelined, no back-pressure. Lane e is position (e / 4, e % 4).
// Handshakes: tq_in_valid qualifies the input, tq_out_valid the output; tq_in_sb travels with
//   the block. Reset: rst_n clears the valid pipeline; data registers load with valid only.
module fv_tq_quant #(
  parameter integer IW   = 16,  // coefficient width, signed (|W| <= 32,640 in DC mode)
  parameter integer LW   = 16,  // level width, signed
  parameter integer SB_W = 1    // sideband width
) (
  // Clock and reset
  input  wire             clk,           // clock
  input  wire             rst_n,         // reset, active low, asynchronous
  // Input block and its parameters
  input  wire             tq_in_valid,   // block present
  input  wire [16*IW-1:0] tq_in_coef,    // coefficients, lane e at [e*IW +: IW]
  input  wire [      3:0] tq_in_q6,      // QP / 6 of the block's component
  input  wire [      2:0] tq_in_r6,      // QP % 6
  input  wire             tq_in_intra,   // 1: f = F_INTRA, 0: f = F_INTER
  input  wire             tq_in_dc,      // 1: DC quantizer (class a, 2 f, qbits + 1)
  input  wire             tq_in_ac,      // 1: lane 0 level forced to 0
  input  wire             tq_in_zero,    // 1: every level forced to 0
  input  wire [ SB_W-1:0] tq_in_sb,      // sideband
  // Output levels
  output wire             tq_out_valid,  // levels present
  output wire [16*LW-1:0] tq_out_level,  // levels, lane e at [e*LW +: LW]
  output wire [ SB_W-1:0] tq_out_sb      // sideband
);

  localparam integer PW = IW + 15;  // signed product width (MF < 2^14, one sign bit)
  localparam integer SW = PW;  // magnitude-plus-rounding width
  localparam [31:0] LEVEL_MAX = 32'd2063;  // codable magnitude bound of Main profile

  generate
    if ((IW < 8) || (IW > 18) || (LW < 12) || (SB_W < 1)) begin : g_bad_param
      $error("fv_tq_quant: IW must be 8..18, LW at least 12, SB_W at least 1");
    end
  endgenerate

  // MF[r6][class]; class a: both coordinates even, b: both odd, c: otherwise
  function automatic [13:0] mf_tab;
    input [2:0] r6;
    input [1:0] cls;  // 0 a, 1 b, 2 c
    begin
      case ({
        r6, cls
      })
        {3'd0, 2'd0} : mf_tab = 14'd13107;
        {3'd1, 2'd0} : mf_tab = 14'd11916;
        {3'd2, 2'd0} : mf_tab = 14'd10082;
        {3'd3, 2'd0} : mf_tab = 14'd9362;
        {3'd4, 2'd0} : mf_tab = 14'd8192;
        {3'd5, 2'd0} : mf_tab = 14'd7282;
        {3'd0, 2'd1} : mf_tab = 14'd5243;
        {3'd1, 2'd1} : mf_tab = 14'd4660;
        {3'd2, 2'd1} : mf_tab = 14'd4194;
        {3'd3, 2'd1} : mf_tab = 14'd3647;
        {3'd4, 2'd1} : mf_tab = 14'd3355;
        {3'd5, 2'd1} : mf_tab = 14'd2893;
        {3'd0, 2'd2} : mf_tab = 14'd8066;
        {3'd1, 2'd2} : mf_tab = 14'd7490;
        {3'd2, 2'd2} : mf_tab = 14'd6554;
        {3'd3, 2'd2} : mf_tab = 14'd5825;
        {3'd4, 2'd2} : mf_tab = 14'd5243;
        {3'd5, 2'd2} : mf_tab = 14'd4559;
        default:       mf_tab = 14'd0;
      endcase
    end
  endfunction

  // F_INTRA[q6] = floor(2^(15+q6) / 3), F_INTER[q6] = floor(2^(15+q6) / 6), as constants
  function automatic [21:0] f_tab;
    input [3:0] q6;
    input intra;
    begin
      case ({
        intra, q6
      })
        {1'b1, 4'd0} : f_tab = 22'd10922;
        {1'b1, 4'd1} : f_tab = 22'd21845;
        {1'b1, 4'd2} : f_tab = 22'd43690;
        {1'b1, 4'd3} : f_tab = 22'd87381;
        {1'b1, 4'd4} : f_tab = 22'd174762;
        {1'b1, 4'd5} : f_tab = 22'd349525;
        {1'b1, 4'd6} : f_tab = 22'd699050;
        {1'b1, 4'd7} : f_tab = 22'd1398101;
        {1'b1, 4'd8} : f_tab = 22'd2796202;
        {1'b0, 4'd0} : f_tab = 22'd5461;
        {1'b0, 4'd1} : f_tab = 22'd10922;
        {1'b0, 4'd2} : f_tab = 22'd21845;
        {1'b0, 4'd3} : f_tab = 22'd43690;
        {1'b0, 4'd4} : f_tab = 22'd87381;
        {1'b0, 4'd5} : f_tab = 22'd174762;
        {1'b0, 4'd6} : f_tab = 22'd349525;
        {1'b0, 4'd7} : f_tab = 22'd699050;
        {1'b0, 4'd8} : f_tab = 22'd1398101;
        default:       f_tab = 22'd0;
      endcase
    end
  endfunction

  // Stage registers
  reg              tq_valid_s1;
  reg              tq_valid_s2;
  reg              tq_valid_s3;
  reg  [16*PW-1:0] tq_prod_s1;  // W * MF, signed
  reg  [     22:0] tq_f_s1;  // rounding term (2 f in DC mode)
  reg  [      4:0] tq_sh_s1;  // qbits or qbits + 1
  reg              tq_ac_s1;
  reg              tq_zero_s1;
  reg  [ SB_W-1:0] tq_sb_s1;
  reg  [16*SW-1:0] tq_mag_s2;  // |W| * MF + f, unsigned
  reg  [     15:0] tq_neg_s2;  // sign of W per lane
  reg  [      4:0] tq_sh_s2;
  reg              tq_ac_s2;
  reg              tq_zero_s2;
  reg  [ SB_W-1:0] tq_sb_s2;
  reg  [16*LW-1:0] tq_lvl_s3;
  reg  [ SB_W-1:0] tq_sb_s3;
  wire [16*PW-1:0] tq_prod_nxt;
  wire [16*SW-1:0] tq_mag_nxt;
  wire [     15:0] tq_neg_nxt;
  wire [16*LW-1:0] tq_lvl_nxt;
  wire [     21:0] tq_f_sel;

  assign tq_f_sel = f_tab(tq_in_q6, tq_in_intra);

  genvar gl;
  generate
    for (gl = 0; gl < 16; gl = gl + 1) begin : g_lane
      // Stage 1: product with the lane's MF
      localparam integer ROW = gl / 4;
      localparam integer COL = gl % 4;
      localparam [1:0] CLS = ((ROW % 2 == 0) && (COL % 2 == 0)) ? 2'd0 :
                             ((ROW % 2 == 1) && (COL % 2 == 1)) ? 2'd1 : 2'd2;
      wire [  13:0] mf = mf_tab(tq_in_r6, tq_in_dc ? 2'd0 : CLS);
      wire [IW-1:0] w = tq_in_coef[gl*IW +: IW];
      // low PW bits of the two's complement product: exact, the product fits PW bits
      wire [PW-1:0] wx = {{(PW - IW) {w[IW-1]}}, w};
      wire [PW-1:0] mfx = {{(PW - 14) {1'b0}}, mf};
      assign tq_prod_nxt[gl*PW +: PW] = wx * mfx;
      // Stage 2: |P| + f in one add: f + ~P + 1 for a negative product
      wire [PW-1:0] ps = tq_prod_s1[gl*PW +: PW];
      wire          neg = ps[PW-1];
      wire [SW-1:0] pm = neg ? ~ps : ps;
      assign tq_mag_nxt[gl*SW +: SW] = pm + {{(SW-23){1'b0}}, tq_f_s1} + {{(SW-1){1'b0}}, neg};
      assign tq_neg_nxt[gl] = neg;
      // Stage 3: shift by qbits, clamp to 2063, restore the sign, apply AC and zero forcing
      wire [SW-1:0] mag = tq_mag_s2[gl*SW +: SW] >> tq_sh_s2;
      wire [  11:0] mag_c = (mag > LEVEL_MAX[SW-1:0]) ? 12'd2063 : mag[11:0];
      wire          kill = tq_zero_s2 || (tq_ac_s2 && (gl == 0));
      wire [LW-1:0] lvl_p = {{(LW - 12) {1'b0}}, mag_c};
      assign tq_lvl_nxt[gl*LW +: LW] = kill ? {LW{1'b0}} : tq_neg_s2[gl] ? (~lvl_p + 1'b1) : lvl_p;
    end
  endgenerate

  // Valid pipeline (control, reset)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tq_valid_s1 <= 1'b0;
      tq_valid_s2 <= 1'b0;
      tq_valid_s3 <= 1'b0;
    end else begin
      tq_valid_s1 <= tq_in_valid;
      tq_valid_s2 <= tq_valid_s1;
      tq_valid_s3 <= tq_valid_s2;
    end
  end

  // Stage 1 data
  always @(posedge clk) begin
    if (tq_in_valid) begin
      tq_prod_s1 <= tq_prod_nxt;
      tq_f_s1    <= tq_in_dc ? {tq_f_sel, 1'b0} : {1'b0, tq_f_sel};
      tq_sh_s1   <= 5'd15 + {1'b0, tq_in_q6} + {4'd0, tq_in_dc};
      tq_ac_s1   <= tq_in_ac;
      tq_zero_s1 <= tq_in_zero;
      tq_sb_s1   <= tq_in_sb;
    end
  end

  // Stage 2 data
  always @(posedge clk) begin
    if (tq_valid_s1) begin
      tq_mag_s2  <= tq_mag_nxt;
      tq_neg_s2  <= tq_neg_nxt;
      tq_sh_s2   <= tq_sh_s1;
      tq_ac_s2   <= tq_ac_s1;
      tq_zero_s2 <= tq_zero_s1;
      tq_sb_s2   <= tq_sb_s1;
    end
  end

  // Stage 3 data
  always @(posedge clk) begin
    if (tq_valid_s2) begin
      tq_lvl_s3 <= tq_lvl_nxt;
      tq_sb_s3  <= tq_sb_s2;
    end
  end

  assign tq_out_valid = tq_valid_s3;
  assign tq_out_level = tq_lvl_s3;
  assign tq_out_sb    = tq_sb_s3;

endmodule
