// fv_md_satd4: SATD4 of one 4x4 block (doc/algorithms-coding.rst, Costs, SATD):
//   d = source - prediction, t = H d H^T, SATD4 = (sum of |t| + 1) >> 1.
// Function: stage 1 the differences (9 bits) and both butterfly levels of each row (11 bits);
//   stage 2 both butterfly levels of each column (13 bits); stage 3 the absolute values and four
//   partial sums of four (15 bits); stage 4 the final sum (17 bits), plus one, shifted right.
//   The butterfly order differs from H's row order; the sum of magnitudes does not depend on it.
// Latency: 4 cycles from md_sd_in_valid to md_sd_out_valid; a block may enter every cycle.
// Handshakes: valid qualifies the input and the output; the sideband travels with the block.
// Reset: rst_n clears the valid pipeline; data registers load with valid only.
// Layout: sample (x, y) of the block at element 4y + x (8 bits each).
module fv_md_satd4 #(
  parameter integer SB_W = 1  // sideband width
) (
  // Clock and reset
  input  wire            clk,              // clock
  input  wire            rst_n,            // reset, active low, asynchronous
  // Input block
  input  wire            md_sd_in_valid,   // block present
  input  wire [16*8-1:0] md_sd_in_src,     // source samples
  input  wire [16*8-1:0] md_sd_in_pred,    // prediction samples
  input  wire [SB_W-1:0] md_sd_in_sb,      // sideband
  // Result
  output wire            md_sd_out_valid,  // SATD4 present, 4 cycles after the input
  output wire [    14:0] md_sd_out_satd,   // SATD4, at most 32,640
  output wire [SB_W-1:0] md_sd_out_sb      // sideband
);

  localparam integer DW = 9;  // difference
  localparam integer RW = 11;  // after the row transform
  localparam integer CW = 13;  // after the column transform
  localparam integer PW = 15;  // partial sum of four magnitudes
  localparam integer SW = 17;  // sum of sixteen magnitudes (one spare bit)

  generate
    if (SB_W < 1) begin : g_bad_param
      $error("fv_md_satd4: SB_W must be at least 1");
    end
  endgenerate

  // Valid pipeline
  reg             md_sd_v_s1;
  reg             md_sd_v_s2;
  reg             md_sd_v_s3;
  reg             md_sd_v_s4;
  // Sideband pipeline
  reg [ SB_W-1:0] md_sd_sb_s1;
  reg [ SB_W-1:0] md_sd_sb_s2;
  reg [ SB_W-1:0] md_sd_sb_s3;
  reg [ SB_W-1:0] md_sd_sb_s4;
  // Data pipeline
  reg [16*RW-1:0] md_sd_row_s1;
  reg [16*CW-1:0] md_sd_col_s2;
  reg [ 4*PW-1:0] md_sd_part_s3;
  reg [     14:0] md_sd_satd_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_sd_v_s1 <= 1'b0;
      md_sd_v_s2 <= 1'b0;
      md_sd_v_s3 <= 1'b0;
      md_sd_v_s4 <= 1'b0;
    end else begin
      md_sd_v_s1 <= md_sd_in_valid;
      md_sd_v_s2 <= md_sd_v_s1;
      md_sd_v_s3 <= md_sd_v_s2;
      md_sd_v_s4 <= md_sd_v_s3;
    end
  end

  // Stage 1: differences and the row transform (two butterfly levels). Arithmetic is two's
  // complement on unsigned vectors with explicit sign extension.
  reg     [16*RW-1:0] md_sd_row_nxt;
  integer             kr;
  always @* begin
    for (kr = 0; kr < 4; kr = kr + 1) begin : g_row
      reg [DW-1:0] d0;
      reg [DW-1:0] d1;
      reg [DW-1:0] d2;
      reg [DW-1:0] d3;
      reg [RW-1:0] a0;
      reg [RW-1:0] a1;
      reg [RW-1:0] a2;
      reg [RW-1:0] a3;
      d0 = {1'b0, md_sd_in_src[(4*kr+0)*8 +: 8]} - {1'b0, md_sd_in_pred[(4*kr+0)*8 +: 8]};
      d1 = {1'b0, md_sd_in_src[(4*kr+1)*8 +: 8]} - {1'b0, md_sd_in_pred[(4*kr+1)*8 +: 8]};
      d2 = {1'b0, md_sd_in_src[(4*kr+2)*8 +: 8]} - {1'b0, md_sd_in_pred[(4*kr+2)*8 +: 8]};
      d3 = {1'b0, md_sd_in_src[(4*kr+3)*8 +: 8]} - {1'b0, md_sd_in_pred[(4*kr+3)*8 +: 8]};
      a0 = {{(RW - DW) {d0[DW-1]}}, d0} + {{(RW - DW) {d3[DW-1]}}, d3};
      a3 = {{(RW - DW) {d0[DW-1]}}, d0} - {{(RW - DW) {d3[DW-1]}}, d3};
      a1 = {{(RW - DW) {d1[DW-1]}}, d1} + {{(RW - DW) {d2[DW-1]}}, d2};
      a2 = {{(RW - DW) {d1[DW-1]}}, d1} - {{(RW - DW) {d2[DW-1]}}, d2};
      md_sd_row_nxt[(4*kr+0)*RW +: RW] = a0 + a1;
      md_sd_row_nxt[(4*kr+1)*RW +: RW] = a0 - a1;
      md_sd_row_nxt[(4*kr+2)*RW +: RW] = a3 + a2;
      md_sd_row_nxt[(4*kr+3)*RW +: RW] = a3 - a2;
    end
  end

  // Stage 2: the column transform (two butterfly levels)
  reg     [16*CW-1:0] md_sd_col_nxt;
  integer             kc;
  always @* begin
    for (kc = 0; kc < 4; kc = kc + 1) begin : g_col
      reg [CW-1:0] r0;
      reg [CW-1:0] r1;
      reg [CW-1:0] r2;
      reg [CW-1:0] r3;
      reg [CW-1:0] b0;
      reg [CW-1:0] b1;
      reg [CW-1:0] b2;
      reg [CW-1:0] b3;
      r0 = {{(CW - RW) {md_sd_row_s1[(0+kc)*RW+RW-1]}}, md_sd_row_s1[(0+kc)*RW +: RW]};
      r1 = {{(CW - RW) {md_sd_row_s1[(4+kc)*RW+RW-1]}}, md_sd_row_s1[(4+kc)*RW +: RW]};
      r2 = {{(CW - RW) {md_sd_row_s1[(8+kc)*RW+RW-1]}}, md_sd_row_s1[(8+kc)*RW +: RW]};
      r3 = {{(CW - RW) {md_sd_row_s1[(12+kc)*RW+RW-1]}}, md_sd_row_s1[(12+kc)*RW +: RW]};
      b0 = r0 + r3;
      b3 = r0 - r3;
      b1 = r1 + r2;
      b2 = r1 - r2;
      md_sd_col_nxt[(0+kc)*CW +: CW] = b0 + b1;
      md_sd_col_nxt[(4+kc)*CW +: CW] = b0 - b1;
      md_sd_col_nxt[(8+kc)*CW +: CW] = b3 + b2;
      md_sd_col_nxt[(12+kc)*CW +: CW] = b3 - b2;
    end
  end

  // Stage 3: magnitudes and four partial sums of four (one per transformed row)
  reg     [4*PW-1:0] md_sd_part_nxt;
  integer            kp;
  always @* begin
    for (kp = 0; kp < 4; kp = kp + 1) begin : g_part
      reg [CW-1:0] m0;
      reg [CW-1:0] m1;
      reg [CW-1:0] m2;
      reg [CW-1:0] m3;
      m0 = md_sd_col_s2[(4*kp+0)*CW+CW-1] ? (~md_sd_col_s2[(4*kp+0)*CW +: CW] + 1'b1) :
        md_sd_col_s2[(4*kp+0)*CW +: CW];
      m1 = md_sd_col_s2[(4*kp+1)*CW+CW-1] ? (~md_sd_col_s2[(4*kp+1)*CW +: CW] + 1'b1) :
        md_sd_col_s2[(4*kp+1)*CW +: CW];
      m2 = md_sd_col_s2[(4*kp+2)*CW+CW-1] ? (~md_sd_col_s2[(4*kp+2)*CW +: CW] + 1'b1) :
        md_sd_col_s2[(4*kp+2)*CW +: CW];
      m3 = md_sd_col_s2[(4*kp+3)*CW+CW-1] ? (~md_sd_col_s2[(4*kp+3)*CW +: CW] + 1'b1) :
        md_sd_col_s2[(4*kp+3)*CW +: CW];
      md_sd_part_nxt[kp*PW +: PW] = {2'b00, m0} + {2'b00, m1} + {2'b00, m2} + {2'b00, m3};
    end
  end

  // Stage 4: final sum, plus one, shift
  wire [SW-1:0] md_sd_sum_s3 = {2'b00, md_sd_part_s3[0*PW +: PW]} +
    {2'b00, md_sd_part_s3[1*PW +: PW]} + {2'b00, md_sd_part_s3[2*PW +: PW]} +
    {2'b00, md_sd_part_s3[3*PW +: PW]} + {{(SW - 1) {1'b0}}, 1'b1};
  // The spare top bit is zero (16 x 4,080 + 1 < 2^16)
  wire md_sd_sum_unused = &{1'b0, md_sd_sum_s3[SW-1], md_sd_sum_s3[0]};

  always @(posedge clk) begin
    if (md_sd_in_valid) begin
      md_sd_row_s1 <= md_sd_row_nxt;
      md_sd_sb_s1  <= md_sd_in_sb;
    end
    if (md_sd_v_s1) begin
      md_sd_col_s2 <= md_sd_col_nxt;
      md_sd_sb_s2  <= md_sd_sb_s1;
    end
    if (md_sd_v_s2) begin
      md_sd_part_s3 <= md_sd_part_nxt;
      md_sd_sb_s3   <= md_sd_sb_s2;
    end
    if (md_sd_v_s3) begin
      md_sd_satd_s4 <= md_sd_sum_s3[15:1];
      md_sd_sb_s4   <= md_sd_sb_s3;
    end
  end

  assign md_sd_out_valid = md_sd_v_s4;
  assign md_sd_out_satd  = md_sd_satd_s4;
  assign md_sd_out_sb    = md_sd_sb_s4;

endmodule
