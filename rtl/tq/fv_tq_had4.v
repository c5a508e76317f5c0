// fv_tq_had4: 4x4 Hadamard transform of the Intra16x16 luma DC terms, forward and inverse.
// Function: Y = H X H with H the 4x4 Hadamard matrix of doc/algorithms-coding.rst (SATD);
//   forward mode (tq_in_fwd = 1) shifts every final element right by one (floor):
//   YD = (H WD H) >> 1; inverse mode (clause 8.5.10) returns f = H c H unshifted.
// Stages: 1 row sums and differences, 2 row outputs, 3 column sums and differences,
//   4 column outputs and the forward shift (one add level per stage).
// Latency: 4 cycles, fully pipelined, no back-pressure. Element 4i+j is row i, column j
//   (row i = y / 4 of the 4x4 block that owns the DC term).
// Handshakes: tq_in_valid / tq_out_valid; tq_in_sb travels with the block.
// Reset: rst_n clears the valid pipeline; data registers load with valid only.
module fv_tq_had4 #(
  parameter integer IW   = 16,  // input width, signed
  parameter integer SB_W = 1    // sideband width
) (
  // Clock and reset
  input  wire                 clk,           // clock
  input  wire                 rst_n,         // reset, active low, asynchronous
  // Input matrix
  input  wire                 tq_in_valid,   // matrix present
  input  wire                 tq_in_fwd,     // 1: forward (>> 1), 0: inverse
  input  wire [    16*IW-1:0] tq_in_data,    // element 4i+j at [(4i+j)*IW +: IW]
  input  wire [     SB_W-1:0] tq_in_sb,      // sideband
  // Output matrix
  output wire                 tq_out_valid,  // result present
  output wire [16*(IW+4)-1:0] tq_out_data,   // element 4i+j at [(4i+j)*(IW+4) +: IW+4]
  output wire [     SB_W-1:0] tq_out_sb      // sideband
);

  localparam integer W1 = IW + 1;
  localparam integer W2 = IW + 2;
  localparam integer W3 = IW + 3;
  localparam integer W4 = IW + 4;

  generate
    if ((IW < 4) || (SB_W < 1)) begin : g_bad_param
      $error("fv_tq_had4: IW must be at least 4 and SB_W at least 1");
    end
  endgenerate

  reg              tq_valid_s1;
  reg              tq_valid_s2;
  reg              tq_valid_s3;
  reg              tq_valid_s4;
  reg              tq_fwd_s1;
  reg              tq_fwd_s2;
  reg              tq_fwd_s3;
  reg  [16*W1-1:0] tq_bf_s1;  // per row: s01, d01, s23, d23
  reg  [16*W2-1:0] tq_row_s2;
  reg  [16*W3-1:0] tq_bf_s3;  // per column: s01, d01, s23, d23 at rows 0..3
  reg  [16*W4-1:0] tq_out_s4;
  reg  [ SB_W-1:0] tq_sb_s1;
  reg  [ SB_W-1:0] tq_sb_s2;
  reg  [ SB_W-1:0] tq_sb_s3;
  reg  [ SB_W-1:0] tq_sb_s4;
  wire [16*W1-1:0] tq_bf_nxt1;
  wire [16*W2-1:0] tq_row_nxt2;
  wire [16*W3-1:0] tq_bf_nxt3;
  wire [16*W4-1:0] tq_out_nxt4;

  // y0 = s01 + s23, y1 = s01 - s23, y2 = d01 - d23, y3 = d01 + d23
  genvar gi;
  generate
    for (gi = 0; gi < 4; gi = gi + 1) begin : g_pass
      wire [IW-1:0] a0 = tq_in_data[(4*gi+0)*IW +: IW];
      wire [IW-1:0] a1 = tq_in_data[(4*gi+1)*IW +: IW];
      wire [IW-1:0] a2 = tq_in_data[(4*gi+2)*IW +: IW];
      wire [IW-1:0] a3 = tq_in_data[(4*gi+3)*IW +: IW];
      assign tq_bf_nxt1[(4*gi+0)*W1 +: W1] = {a0[IW-1], a0} + {a1[IW-1], a1};
      assign tq_bf_nxt1[(4*gi+1)*W1 +: W1] = {a0[IW-1], a0} - {a1[IW-1], a1};
      assign tq_bf_nxt1[(4*gi+2)*W1 +: W1] = {a2[IW-1], a2} + {a3[IW-1], a3};
      assign tq_bf_nxt1[(4*gi+3)*W1 +: W1] = {a2[IW-1], a2} - {a3[IW-1], a3};
      wire [W1-1:0] s01 = tq_bf_s1[(4*gi+0)*W1 +: W1];
      wire [W1-1:0] d01 = tq_bf_s1[(4*gi+1)*W1 +: W1];
      wire [W1-1:0] s23 = tq_bf_s1[(4*gi+2)*W1 +: W1];
      wire [W1-1:0] d23 = tq_bf_s1[(4*gi+3)*W1 +: W1];
      assign tq_row_nxt2[(4*gi+0)*W2 +: W2] = {s01[W1-1], s01} + {s23[W1-1], s23};
      assign tq_row_nxt2[(4*gi+1)*W2 +: W2] = {s01[W1-1], s01} - {s23[W1-1], s23};
      assign tq_row_nxt2[(4*gi+2)*W2 +: W2] = {d01[W1-1], d01} - {d23[W1-1], d23};
      assign tq_row_nxt2[(4*gi+3)*W2 +: W2] = {d01[W1-1], d01} + {d23[W1-1], d23};
      // Column gi
      wire [W2-1:0] b0 = tq_row_s2[(0+gi)*W2 +: W2];
      wire [W2-1:0] b1 = tq_row_s2[(4+gi)*W2 +: W2];
      wire [W2-1:0] b2 = tq_row_s2[(8+gi)*W2 +: W2];
      wire [W2-1:0] b3 = tq_row_s2[(12+gi)*W2 +: W2];
      assign tq_bf_nxt3[(0+gi)*W3 +: W3]  = {b0[W2-1], b0} + {b1[W2-1], b1};
      assign tq_bf_nxt3[(4+gi)*W3 +: W3]  = {b0[W2-1], b0} - {b1[W2-1], b1};
      assign tq_bf_nxt3[(8+gi)*W3 +: W3]  = {b2[W2-1], b2} + {b3[W2-1], b3};
      assign tq_bf_nxt3[(12+gi)*W3 +: W3] = {b2[W2-1], b2} - {b3[W2-1], b3};
      wire [W3-1:0] cs01 = tq_bf_s3[(0+gi)*W3 +: W3];
      wire [W3-1:0] cd01 = tq_bf_s3[(4+gi)*W3 +: W3];
      wire [W3-1:0] cs23 = tq_bf_s3[(8+gi)*W3 +: W3];
      wire [W3-1:0] cd23 = tq_bf_s3[(12+gi)*W3 +: W3];
      wire [W4-1:0] y0 = {cs01[W3-1], cs01} + {cs23[W3-1], cs23};
      wire [W4-1:0] y1 = {cs01[W3-1], cs01} - {cs23[W3-1], cs23};
      wire [W4-1:0] y2 = {cd01[W3-1], cd01} - {cd23[W3-1], cd23};
      wire [W4-1:0] y3 = {cd01[W3-1], cd01} + {cd23[W3-1], cd23};
      assign tq_out_nxt4[(0+gi)*W4 +: W4]  = tq_fwd_s3 ? {y0[W4-1], y0[W4-1:1]} : y0;
      assign tq_out_nxt4[(4+gi)*W4 +: W4]  = tq_fwd_s3 ? {y1[W4-1], y1[W4-1:1]} : y1;
      assign tq_out_nxt4[(8+gi)*W4 +: W4]  = tq_fwd_s3 ? {y2[W4-1], y2[W4-1:1]} : y2;
      assign tq_out_nxt4[(12+gi)*W4 +: W4] = tq_fwd_s3 ? {y3[W4-1], y3[W4-1:1]} : y3;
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
      tq_bf_s1  <= tq_bf_nxt1;
      tq_fwd_s1 <= tq_in_fwd;
      tq_sb_s1  <= tq_in_sb;
    end
    if (tq_valid_s1) begin
      tq_row_s2 <= tq_row_nxt2;
      tq_fwd_s2 <= tq_fwd_s1;
      tq_sb_s2  <= tq_sb_s1;
    end
    if (tq_valid_s2) begin
      tq_bf_s3  <= tq_bf_nxt3;
      tq_fwd_s3 <= tq_fwd_s2;
      tq_sb_s3  <= tq_sb_s2;
    end
    if (tq_valid_s3) begin
      tq_out_s4 <= tq_out_nxt4;
      tq_sb_s4  <= tq_sb_s3;
    end
  end

  assign tq_out_valid = tq_valid_s4;
  assign tq_out_data  = tq_out_s4;
  assign tq_out_sb    = tq_sb_s4;

endmodule
