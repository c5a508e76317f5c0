// fv_tq_inv4: 4x4 inverse core transform with the standard's final (h + 32) >> 6 (clause
//   8.5.12.2), exact integers, one whole block per cycle.
// Function: rows first (horizontal), then columns, each 1-D pass
//   e = d0 + d2, f = d0 - d2, g = (d1 >> 1) - d3, h = d1 + (d3 >> 1),
//   out = (e + h, f + g, f - g, e - h); finally r = (x + 32) >> 6 per element.
// Stages: 1 row e/f/g/h, 2 row outputs, 3 column e/f/g/h, 4 column outputs with + 32 and
//   the shift (one add level per stage at up to IW + 4 bits).
// Latency: 4 cycles, fully pipelined, no back-pressure. Element e is row e / 4, column e % 4.
// Handshakes: tq_in_valid / tq_out_valid; tq_in_sb travels with the block.
// Reset: rst_n clears the valid pipeline; data registers load with valid only.
module fv_tq_inv4 #(
  parameter integer IW   = 18,  // scaled coefficient width, signed
  parameter integer SB_W = 1    // sideband width
) (
  // Clock and reset
  input  wire                 clk,           // clock
  input  wire                 rst_n,         // reset, active low, asynchronous
  // Input block
  input  wire                 tq_in_valid,   // block present
  input  wire [    16*IW-1:0] tq_in_coef,    // d, element 4i+j at [(4i+j)*IW +: IW]
  input  wire [     SB_W-1:0] tq_in_sb,      // sideband
  // Output residual
  output wire                 tq_out_valid,  // residual present
  output wire [16*(IW-2)-1:0] tq_out_res,    // r, element e at [e*(IW-2) +: IW-2]
  output wire [     SB_W-1:0] tq_out_sb      // sideband
);

  localparam integer W1 = IW + 1;  // row e, f, g, h
  localparam integer W2 = IW + 2;  // row outputs
  localparam integer W3 = IW + 3;  // column e, f, g, h
  localparam integer W4 = IW + 4;  // column outputs
  localparam integer RW = IW - 2;  // (x + 32) >> 6
  localparam [W4-1:0] RND = 32;  // rounding term of the final shift

  generate
    if ((IW < 8) || (SB_W < 1)) begin : g_bad_param
      $error("fv_tq_inv4: IW must be at least 8 and SB_W at least 1");
    end
  endgenerate

  reg              tq_valid_s1;
  reg              tq_valid_s2;
  reg              tq_valid_s3;
  reg              tq_valid_s4;
  reg  [16*W1-1:0] tq_efgh_s1;  // per row i: e, f, g, h at elements 4i..4i+3
  reg  [16*W2-1:0] tq_row_s2;
  reg  [16*W3-1:0] tq_efgh_s3;  // per column j: e, f, g, h at elements j, 4+j, 8+j, 12+j
  reg  [16*RW-1:0] tq_res_s4;
  reg  [ SB_W-1:0] tq_sb_s1;
  reg  [ SB_W-1:0] tq_sb_s2;
  reg  [ SB_W-1:0] tq_sb_s3;
  reg  [ SB_W-1:0] tq_sb_s4;
  wire [16*W1-1:0] tq_efgh_nxt1;
  wire [16*W2-1:0] tq_row_nxt2;
  wire [16*W3-1:0] tq_efgh_nxt3;
  wire [16*RW-1:0] tq_res_nxt4;

  genvar gi;
  generate
    for (gi = 0; gi < 4; gi = gi + 1) begin : g_pass
      // Stage 1: row i
      wire [IW-1:0] r0 = tq_in_coef[(4*gi+0)*IW +: IW];
      wire [IW-1:0] r1 = tq_in_coef[(4*gi+1)*IW +: IW];
      wire [IW-1:0] r2 = tq_in_coef[(4*gi+2)*IW +: IW];
      wire [IW-1:0] r3 = tq_in_coef[(4*gi+3)*IW +: IW];
      assign tq_efgh_nxt1[(4*gi+0)*W1 +: W1] = {r0[IW-1], r0} + {r2[IW-1], r2};
      assign tq_efgh_nxt1[(4*gi+1)*W1 +: W1] = {r0[IW-1], r0} - {r2[IW-1], r2};
      assign tq_efgh_nxt1[(4*gi+2)*W1 +: W1] = {r1[IW-1], r1[IW-1], r1[IW-1:1]} - {r3[IW-1], r3};
      assign tq_efgh_nxt1[(4*gi+3)*W1 +: W1] = {r1[IW-1], r1} + {r3[IW-1], r3[IW-1], r3[IW-1:1]};
      // Stage 2: row outputs
      wire [W1-1:0] re = tq_efgh_s1[(4*gi+0)*W1 +: W1];
      wire [W1-1:0] rf = tq_efgh_s1[(4*gi+1)*W1 +: W1];
      wire [W1-1:0] rg = tq_efgh_s1[(4*gi+2)*W1 +: W1];
      wire [W1-1:0] rh = tq_efgh_s1[(4*gi+3)*W1 +: W1];
      assign tq_row_nxt2[(4*gi+0)*W2 +: W2] = {re[W1-1], re} + {rh[W1-1], rh};
      assign tq_row_nxt2[(4*gi+1)*W2 +: W2] = {rf[W1-1], rf} + {rg[W1-1], rg};
      assign tq_row_nxt2[(4*gi+2)*W2 +: W2] = {rf[W1-1], rf} - {rg[W1-1], rg};
      assign tq_row_nxt2[(4*gi+3)*W2 +: W2] = {re[W1-1], re} - {rh[W1-1], rh};
      // Stage 3: column j = gi
      wire [W2-1:0] c0 = tq_row_s2[(0+gi)*W2 +: W2];
      wire [W2-1:0] c1 = tq_row_s2[(4+gi)*W2 +: W2];
      wire [W2-1:0] c2 = tq_row_s2[(8+gi)*W2 +: W2];
      wire [W2-1:0] c3 = tq_row_s2[(12+gi)*W2 +: W2];
      assign tq_efgh_nxt3[(0+gi)*W3 +: W3]  = {c0[W2-1], c0} + {c2[W2-1], c2};
      assign tq_efgh_nxt3[(4+gi)*W3 +: W3]  = {c0[W2-1], c0} - {c2[W2-1], c2};
      assign tq_efgh_nxt3[(8+gi)*W3 +: W3]  = {c1[W2-1], c1[W2-1], c1[W2-1:1]} - {c3[W2-1], c3};
      assign tq_efgh_nxt3[(12+gi)*W3 +: W3] = {c1[W2-1], c1} + {c3[W2-1], c3[W2-1], c3[W2-1:1]};
      // Stage 4: column outputs, + 32, >> 6
      wire [W3-1:0] ce = tq_efgh_s3[(0+gi)*W3 +: W3];
      wire [W3-1:0] cf = tq_efgh_s3[(4+gi)*W3 +: W3];
      wire [W3-1:0] cg = tq_efgh_s3[(8+gi)*W3 +: W3];
      wire [W3-1:0] ch = tq_efgh_s3[(12+gi)*W3 +: W3];
      wire [W4-1:0] o0 = {ce[W3-1], ce} + {ch[W3-1], ch} + RND;
      wire [W4-1:0] o1 = {cf[W3-1], cf} + {cg[W3-1], cg} + RND;
      wire [W4-1:0] o2 = {cf[W3-1], cf} - {cg[W3-1], cg} + RND;
      wire [W4-1:0] o3 = {ce[W3-1], ce} - {ch[W3-1], ch} + RND;
      // the six low bits are dropped by the shift
      wire          round_unused = ^{o0[5:0], o1[5:0], o2[5:0], o3[5:0]};
      assign tq_res_nxt4[(0+gi)*RW +: RW]  = o0[W4-1:6];
      assign tq_res_nxt4[(4+gi)*RW +: RW]  = o1[W4-1:6];
      assign tq_res_nxt4[(8+gi)*RW +: RW]  = o2[W4-1:6];
      assign tq_res_nxt4[(12+gi)*RW +: RW] = o3[W4-1:6];
    end
  endgenerate

  // Valid pipeline (control, reset)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tq_valid_s1 <= 1'b0;
      tq_valid_s2 <= 1'b0;
      tq_valid_s3 <= 1'b0;
      tq_valid_s4 <= 1'b0;
    end else begin
      tq_valid_s1 <= tq_in_valid;
      tq_valid_s2 <= tq_valid_s1;
      tq_valid_s3 <= tq_valid_s2;
      tq_valid_s4 <= tq_valid_s3;
    end
  end

  // Data registers
  always @(posedge clk) begin
    if (tq_in_valid) begin
      tq_efgh_s1 <= tq_efgh_nxt1;
      tq_sb_s1   <= tq_in_sb;
    end
    if (tq_valid_s1) begin
      tq_row_s2 <= tq_row_nxt2;
      tq_sb_s2  <= tq_sb_s1;
    end
    if (tq_valid_s2) begin
      tq_efgh_s3 <= tq_efgh_nxt3;
      tq_sb_s3   <= tq_sb_s2;
    end
    if (tq_valid_s3) begin
      tq_res_s4 <= tq_res_nxt4;
      tq_sb_s4  <= tq_sb_s3;
    end
  end

  assign tq_out_valid = tq_valid_s4;
  assign tq_out_res   = tq_res_s4;
  assign tq_out_sb    = tq_sb_s4;

endmodule
