// fv_rfn_tree: refinement SAD tree (doc/fme.rst, SAD tree pipeline): from the 256 absolute
//   differences of one 16x16 position to the nine partition SADs of doc/algorithms-me.rst
//   (refinement, window, SAD tree and costs), PIDX order: 16x16, 16x8 top, bottom, 8x16 left,
//   right, 8x8 quadrants 0..3.
// Function: s2 sums each row of four of every 4x4 block (64 sums of 10 bits), s3 the 4x4 SADs
//   (16 of 12 bits), s4 the 8x8 quadrant SADs (4 of 14 bits), s5 the nine partition SADs
//   (16 bits). Every stage holds at most a two-level add of narrow operands.
// Latency: 4 cycles, ad_s1 registered at edge t gives sad_s5 after edge t + 4; one position per
//   cycle. Handshakes: none (vld_* marks a valid position; datapath registers load on it).
// Reset: rst_n clears the valid pipeline; the sums are datapath registers with enables.
module fv_rfn_tree (
  // Clock and reset
  input  wire          clk,     // clock
  input  wire          rst_n,   // reset, active low, asynchronous
  // Absolute differences of one position
  input  wire          vld_s1,  // ad_s1 holds a position
  input  wire [2047:0] ad_s1,   // pixel (i, j) at [8 (16 j + i) +: 8]
  // Partition SADs
  output reg           vld_s5,  // sad_s5 holds a position
  output reg  [ 143:0] sad_s5   // partition PIDX at [16 PIDX +: 16]
);

  localparam integer ROWSUM_W = 10;  // sum of four 8-bit differences
  localparam integer SAD4_W = 12;  // 4x4 SAD
  localparam integer SAD8_W = 14;  // 8x8 SAD
  localparam integer SADP_W = 16;  // partition SAD (16x16 at most 65,280)

  reg                    vld_s2;  // stage valids
  reg                    vld_s3;
  reg                    vld_s4;
  reg  [64*ROWSUM_W-1:0] rowsum_s2;  // block b = bx + 4 by, row r: element 4 b + r
  reg  [  16*SAD4_W-1:0] sad4_s3;  // 4x4 block bx + 4 by
  reg  [   4*SAD8_W-1:0] sad8_s4;  // quadrant q (raster)
  wire [64*ROWSUM_W-1:0] rowsum_d;  // next-state values
  wire [  16*SAD4_W-1:0] sad4_d;
  wire [   4*SAD8_W-1:0] sad8_d;
  wire [   9*SADP_W-1:0] sadp_d;

  // s2: row sums of four
  genvar gb;
  genvar gr;
  generate
    for (gb = 0; gb < 16; gb = gb + 1) begin : g_blk
      for (gr = 0; gr < 4; gr = gr + 1) begin : g_row
        localparam integer PX = 4 * (gb % 4);  // first pixel of the row
        localparam integer PY = 4 * (gb / 4) + gr;
        assign rowsum_d[(4*gb+gr)*ROWSUM_W+:ROWSUM_W] =
          {2'b00, ad_s1[8*(16*PY+PX)+:8]} + {2'b00, ad_s1[8*(16*PY+PX+1)+:8]} +
          {2'b00, ad_s1[8*(16*PY+PX+2)+:8]} + {2'b00, ad_s1[8*(16*PY+PX+3)+:8]};
      end
      // s3: 4x4 SAD of block gb
      assign sad4_d[gb*SAD4_W+:SAD4_W] =
        {2'b00, rowsum_s2[(4*gb)*ROWSUM_W+:ROWSUM_W]} +
        {2'b00, rowsum_s2[(4*gb+1)*ROWSUM_W+:ROWSUM_W]} +
        {2'b00, rowsum_s2[(4*gb+2)*ROWSUM_W+:ROWSUM_W]} +
        {2'b00, rowsum_s2[(4*gb+3)*ROWSUM_W+:ROWSUM_W]};
    end
  endgenerate

  // s4: 8x8 quadrant SADs; quadrant q covers blocks (2 (q % 2) .. +1, 2 (q / 2) .. +1)
  genvar gq;
  generate
    for (gq = 0; gq < 4; gq = gq + 1) begin : g_quad
      localparam integer B0 = 2 * (gq % 2) + 8 * (gq / 2);  // top-left block of the quadrant
      assign sad8_d[gq*SAD8_W+:SAD8_W] =
        {2'b00, sad4_s3[B0*SAD4_W+:SAD4_W]} + {2'b00, sad4_s3[(B0+1)*SAD4_W+:SAD4_W]} +
        {2'b00, sad4_s3[(B0+4)*SAD4_W+:SAD4_W]} + {2'b00, sad4_s3[(B0+5)*SAD4_W+:SAD4_W]};
    end
  endgenerate

  // s5: partition SADs from the quadrants
  wire [SADP_W-1:0] q0 = {2'b00, sad8_s4[0*SAD8_W+:SAD8_W]};
  wire [SADP_W-1:0] q1 = {2'b00, sad8_s4[1*SAD8_W+:SAD8_W]};
  wire [SADP_W-1:0] q2 = {2'b00, sad8_s4[2*SAD8_W+:SAD8_W]};
  wire [SADP_W-1:0] q3 = {2'b00, sad8_s4[3*SAD8_W+:SAD8_W]};
  assign sadp_d[0*SADP_W+:SADP_W] = q0 + q1 + q2 + q3;  // 16x16
  assign sadp_d[1*SADP_W+:SADP_W] = q0 + q1;  // 16x8 top
  assign sadp_d[2*SADP_W+:SADP_W] = q2 + q3;  // 16x8 bottom
  assign sadp_d[3*SADP_W+:SADP_W] = q0 + q2;  // 8x16 left
  assign sadp_d[4*SADP_W+:SADP_W] = q1 + q3;  // 8x16 right
  assign sadp_d[5*SADP_W+:SADP_W] = q0;  // 8x8 quadrants
  assign sadp_d[6*SADP_W+:SADP_W] = q1;
  assign sadp_d[7*SADP_W+:SADP_W] = q2;
  assign sadp_d[8*SADP_W+:SADP_W] = q3;

  // Valid pipeline (control)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vld_s2 <= 1'b0;
      vld_s3 <= 1'b0;
      vld_s4 <= 1'b0;
      vld_s5 <= 1'b0;
    end else begin
      vld_s2 <= vld_s1;
      vld_s3 <= vld_s2;
      vld_s4 <= vld_s3;
      vld_s5 <= vld_s4;
    end
  end

  // Datapath registers, loaded with their stage's valid
  always @(posedge clk) begin
    if (vld_s1) rowsum_s2 <= rowsum_d;
    if (vld_s2) sad4_s3 <= sad4_d;
    if (vld_s3) sad8_s4 <= sad8_d;
    if (vld_s4) sad_s5 <= sadp_d;
  end

endmodule
