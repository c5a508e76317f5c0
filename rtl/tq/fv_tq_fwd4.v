// fv_tq_fwd4: 4x4 forward core transform W = Cf X Cf^T (doc/algorithms-coding.rst, Forward
//   transform), exact integers, one whole 4x4 block per cycle.
// Function: stage 1 transforms the four rows (X Cf^T), stage 2 the four columns. Element e of
//   a block is row e / 4, column e % 4 (row-major, x fastest); W[i][j] is element 4i + j.
// Latency: 2 cycles, fully pipelined (a block may enter every cycle); no back-pressure.
// Widths: residual IW bits signed in, IW + 6 bits signed out (the row and column gains are 6).
// Arithmetic: two's complement on unsigned vectors with explicit sign extension.
// Timing: each stage holds two adds of at most IW + 6 bits (15 bits for IW = 9).
// Handshakes: tq_in_valid qualifies the input; tq_out_valid the output. The sideband tq_in_sb
//   travels with the block unchanged.
// Reset: rst_n clears the valid pipeline; data registers load only with a valid block.
module fv_tq_fwd4 #(
  parameter integer IW   = 9,  // residual width, signed
  parameter integer SB_W = 1   // sideband width
) (
  // Clock and reset
  input  wire                 clk,           // clock
  input  wire                 rst_n,         // reset, active low, asynchronous
  // Input block
  input  wire                 tq_in_valid,   // block present
  input  wire [    16*IW-1:0] tq_in_res,     // residual, element e at [e*IW +: IW]
  input  wire [     SB_W-1:0] tq_in_sb,      // sideband
  // Output block
  output wire                 tq_out_valid,  // coefficients present
  output wire [16*(IW+6)-1:0] tq_out_coef,   // W, element 4i+j at [(4i+j)*(IW+6) +: IW+6]
  output wire [     SB_W-1:0] tq_out_sb      // sideband
);

  localparam integer MW = IW + 3;  // after the row pass
  localparam integer OW = IW + 6;  // after the column pass

  generate
    if ((IW < 2) || (IW > 20) || (SB_W < 1)) begin : g_bad_param
      $error("fv_tq_fwd4: IW must be 2..20 and SB_W at least 1");
    end
  endgenerate

  reg              tq_valid_s1;
  reg              tq_valid_s2;
  reg  [16*MW-1:0] tq_row_s1;  // X Cf^T
  reg  [16*OW-1:0] tq_col_s2;  // Cf X Cf^T
  reg  [ SB_W-1:0] tq_sb_s1;
  reg  [ SB_W-1:0] tq_sb_s2;
  wire [16*MW-1:0] tq_row_nxt;
  wire [16*OW-1:0] tq_col_nxt;

  // Row pass: y0 = s03 + s12, y1 = 2 d03 + d12, y2 = s03 - s12, y3 = d03 - 2 d12
  genvar gi;
  generate
    for (gi = 0; gi < 4; gi = gi + 1) begin : g_row
      wire [IW-1:0] x0 = tq_in_res[(4*gi+0)*IW +: IW];
      wire [IW-1:0] x1 = tq_in_res[(4*gi+1)*IW +: IW];
      wire [IW-1:0] x2 = tq_in_res[(4*gi+2)*IW +: IW];
      wire [IW-1:0] x3 = tq_in_res[(4*gi+3)*IW +: IW];
      wire [MW-1:0] s03 = {{3{x0[IW-1]}}, x0} + {{3{x3[IW-1]}}, x3};
      wire [MW-1:0] d03 = {{3{x0[IW-1]}}, x0} - {{3{x3[IW-1]}}, x3};
      wire [MW-1:0] s12 = {{3{x1[IW-1]}}, x1} + {{3{x2[IW-1]}}, x2};
      wire [MW-1:0] d12 = {{3{x1[IW-1]}}, x1} - {{3{x2[IW-1]}}, x2};
      assign tq_row_nxt[(4*gi+0)*MW +: MW] = s03 + s12;
      assign tq_row_nxt[(4*gi+1)*MW +: MW] = {d03[MW-2:0], 1'b0} + d12;
      assign tq_row_nxt[(4*gi+2)*MW +: MW] = s03 - s12;
      assign tq_row_nxt[(4*gi+3)*MW +: MW] = d03 - {d12[MW-2:0], 1'b0};
    end
  endgenerate

  // Column pass on the registered row results
  generate
    for (gi = 0; gi < 4; gi = gi + 1) begin : g_col
      wire [MW-1:0] x0 = tq_row_s1[(0+gi)*MW +: MW];
      wire [MW-1:0] x1 = tq_row_s1[(4+gi)*MW +: MW];
      wire [MW-1:0] x2 = tq_row_s1[(8+gi)*MW +: MW];
      wire [MW-1:0] x3 = tq_row_s1[(12+gi)*MW +: MW];
      wire [OW-1:0] s03 = {{3{x0[MW-1]}}, x0} + {{3{x3[MW-1]}}, x3};
      wire [OW-1:0] d03 = {{3{x0[MW-1]}}, x0} - {{3{x3[MW-1]}}, x3};
      wire [OW-1:0] s12 = {{3{x1[MW-1]}}, x1} + {{3{x2[MW-1]}}, x2};
      wire [OW-1:0] d12 = {{3{x1[MW-1]}}, x1} - {{3{x2[MW-1]}}, x2};
      assign tq_col_nxt[(0+gi)*OW +: OW]  = s03 + s12;
      assign tq_col_nxt[(4+gi)*OW +: OW]  = {d03[OW-2:0], 1'b0} + d12;
      assign tq_col_nxt[(8+gi)*OW +: OW]  = s03 - s12;
      assign tq_col_nxt[(12+gi)*OW +: OW] = d03 - {d12[OW-2:0], 1'b0};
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

  // Data registers (enabled by the stage's valid)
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
  assign tq_out_coef  = tq_col_s2;
  assign tq_out_sb    = tq_sb_s2;

endmodule
