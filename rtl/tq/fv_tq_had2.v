// fv_tq_had2: 2x2 Hadamard transform of the chroma DC terms, Y = H2 c H2 with
//   H2 = [[1, 1], [1, -1]] (doc/algorithms-coding.rst, forward: no shift; clause 8.5.11.1,
//   inverse: the same transform). Element 2i+j is row i, column j: chroma4x4BlkIdx order.
// Stages: 1 row sums and differences, 2 column sums and differences.
// Latency: 2 cycles, fully pipelined, no back-pressure.
// Handshakes: tq_in_valid / tq_out_valid; tq_in_sb travels with the matrix.
// Reset: rst_n clears the valid pipeline; data registers load with valid only.
module fv_tq_had2 #(
  parameter integer IW   = 16,  // input width, signed
  parameter integer SB_W = 1    // sideband width
) (
  // Clock and reset
  input  wire                clk,           // clock
  input  wire                rst_n,         // reset, active low, asynchronous
  // Input matrix
  input  wire                tq_in_valid,   // matrix present
  input  wire [    4*IW-1:0] tq_in_data,    // element 2i+j at [(2i+j)*IW +: IW]
  input  wire [    SB_W-1:0] tq_in_sb,      // sideband
  // Output matrix
  output wire                tq_out_valid,  // result present
  output wire [4*(IW+2)-1:0] tq_out_data,   // element 2i+j at [(2i+j)*(IW+2) +: IW+2]
  output wire [    SB_W-1:0] tq_out_sb      // sideband
);

  localparam integer W1 = IW + 1;
  localparam integer W2 = IW + 2;

  generate
    if ((IW < 2) || (SB_W < 1)) begin : g_bad_param
      $error("fv_tq_had2: IW must be at least 2 and SB_W at least 1");
    end
  endgenerate

  reg             tq_valid_s1;
  reg             tq_valid_s2;
  reg  [4*W1-1:0] tq_row_s1;
  reg  [4*W2-1:0] tq_col_s2;
  reg  [SB_W-1:0] tq_sb_s1;
  reg  [SB_W-1:0] tq_sb_s2;
  wire [4*W1-1:0] tq_row_nxt;
  wire [4*W2-1:0] tq_col_nxt;

  wire [  IW-1:0] c00 = tq_in_data[0*IW +: IW];
  wire [  IW-1:0] c01 = tq_in_data[1*IW +: IW];
  wire [  IW-1:0] c10 = tq_in_data[2*IW +: IW];
  wire [  IW-1:0] c11 = tq_in_data[3*IW +: IW];
  wire [  W1-1:0] r00 = tq_row_s1[0*W1 +: W1];
  wire [  W1-1:0] r01 = tq_row_s1[1*W1 +: W1];
  wire [  W1-1:0] r10 = tq_row_s1[2*W1 +: W1];
  wire [  W1-1:0] r11 = tq_row_s1[3*W1 +: W1];

  // Rows: (c0 + c1, c0 - c1); columns of the row results likewise
  assign tq_row_nxt[0*W1 +: W1] = {c00[IW-1], c00} + {c01[IW-1], c01};
  assign tq_row_nxt[1*W1 +: W1] = {c00[IW-1], c00} - {c01[IW-1], c01};
  assign tq_row_nxt[2*W1 +: W1] = {c10[IW-1], c10} + {c11[IW-1], c11};
  assign tq_row_nxt[3*W1 +: W1] = {c10[IW-1], c10} - {c11[IW-1], c11};
  assign tq_col_nxt[0*W2 +: W2] = {r00[W1-1], r00} + {r10[W1-1], r10};
  assign tq_col_nxt[1*W2 +: W2] = {r01[W1-1], r01} + {r11[W1-1], r11};
  assign tq_col_nxt[2*W2 +: W2] = {r00[W1-1], r00} - {r10[W1-1], r10};
  assign tq_col_nxt[3*W2 +: W2] = {r01[W1-1], r01} - {r11[W1-1], r11};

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
      tq_row_s1 <= tq_row_nxt;
      tq_sb_s1  <= tq_in_sb;
    end
    if (tq_valid_s1) begin
      tq_col_s2 <= tq_col_nxt;
      tq_sb_s2  <= tq_sb_s1;
    end
  end

  assign tq_out_valid = tq_valid_s2;
  assign tq_out_data  = tq_col_s2;
  assign tq_out_sb    = tq_sb_s2;

endmodule
