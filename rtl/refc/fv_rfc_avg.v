// fv_rfc_avg: 4x4 averager to one 6-bit subsampled pixel (doc/algorithms-me.rst, 4x4
// averaging to 6-bit pixels): avg_out = (sum of the 16 pixels of avg_blk) >> 6, 0..63.
// Function: stage 1 adds the four pixels of each row (four 10-bit sums), stage 2 adds the row
//   sums and keeps bits 11:6 of the 12-bit total (truncation, never saturates).
// Latency: 2 cycles, fully pipelined (one block per cycle); avg_out_valid follows
//   avg_in_valid by two edges; the output holds its value while no new block arrives.
// Handshakes: none (valid strobes, no back-pressure).
// Block layout: pixel (i, j) (column i, row j, 0..3) at bits 8 (4 j + i) + 7 .. 8 (4 j + i),
//   the belt word layout of doc/belt.rst.
module fv_rfc_avg (
  // Clock and reset
  input  wire         clk,            // core clock
  input  wire         rst_n,          // reset, active low, asynchronous
  // Input block
  input  wire         avg_in_valid,   // avg_blk holds a block
  input  wire [127:0] avg_blk,        // 4x4 pixels, 8 bits each
  // Output pixel
  output wire         avg_out_valid,  // avg_out holds the result of the block two edges ago
  output wire [  5:0] avg_out         // subsampled pixel
);

  reg         avg_v1_q;  // stage 1 holds a block
  reg         avg_v2_q;  // stage 2 holds a result
  reg  [ 9:0] avg_row_q                           [0:3];  // row sums, stage 1
  reg  [ 5:0] avg_pix_q;  // result, stage 2
  wire [ 9:0] avg_row                             [0:3];  // row sums
  wire [11:0] avg_sum;  // block sum

  genvar gr;
  generate
    for (gr = 0; gr < 4; gr = gr + 1) begin : g_row
      assign avg_row[gr] = {2'b00, avg_blk[32*gr+0+:8]} + {2'b00, avg_blk[32*gr+8+:8]} +
                           {2'b00, avg_blk[32*gr+16+:8]} + {2'b00, avg_blk[32*gr+24+:8]};
    end
  endgenerate

  assign avg_sum = {2'b00, avg_row_q[0]} + {2'b00, avg_row_q[1]} + {2'b00, avg_row_q[2]} +
                   {2'b00, avg_row_q[3]};

  // Control registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      avg_v1_q <= 1'b0;
      avg_v2_q <= 1'b0;
    end else begin
      avg_v1_q <= avg_in_valid;
      avg_v2_q <= avg_v1_q;
    end
  end

  // Datapath registers (enabled by the stage valid)
  always @(posedge clk) begin
    if (avg_in_valid) begin
      avg_row_q[0] <= avg_row[0];
      avg_row_q[1] <= avg_row[1];
      avg_row_q[2] <= avg_row[2];
      avg_row_q[3] <= avg_row[3];
    end
    if (avg_v1_q) begin
      avg_pix_q <= avg_sum[11:6];
    end
  end

  assign avg_out_valid = avg_v2_q;
  assign avg_out       = avg_pix_q;
  // low sum bits, dropped by the truncation
  wire avg_unused = &{1'b0, avg_sum[5:0]};

endmodule
