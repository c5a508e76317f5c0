// fv_src_sub: 4x4 averaging of the current MB to 6-bit pixels (doc/algorithms-me.rst, 4x4
//   averaging to 6-bit pixels; doc/src.rst, subsampling and output).
// Function: for each luma row r (in order 0..15) adds the four pixels of each 4-pixel column
//   group p into accumulator p; after rows 3, 7, 11 and 15 stores (sum >> 6) as element
//   4 (r / 4) + p of the 16 subsampled pixels and starts the next band at zero.
// Latency: a row at edge t updates sub after edge t (one cycle).
// Handshakes: luma_valid is an event; sub holds its value until the next band overwrites it.
module fv_src_sub #(
  parameter integer SUBPIX_W = 6  // subsampled pixel width
) (
  // Clock (datapath only: every band starts from zero, nothing needs a reset)
  input  wire                   clk,         // core clock
  // Luma rows
  input  wire                   luma_valid,  // row event
  input  wire [            3:0] luma_row,    // row index
  input  wire [          127:0] luma_data,   // 16 pixels, pixel i at [8i +: 8]
  // Subsampled MB, pixel (p, q) at element 4q + p
  output wire [16*SUBPIX_W-1:0] sub
);

  // Elaboration-time parameter checks
  generate
    if (SUBPIX_W != 6) begin : g_bad_w
      $error("fv_src_sub: SUBPIX_W must be 6 (12-bit sums >> 6)");
      fv_src_illegal_parameter u_stop ();
    end
  endgenerate

  reg  [        11:0] sb_acc [ 0:3];  // band sums so far
  reg  [SUBPIX_W-1:0] sb_pix [0:15];
  wire [         9:0] sb_rsum[ 0:3];  // this row's four-pixel sums
  wire [        11:0] sb_sum [ 0:3];  // band sum including this row

  genvar p;
  generate
    for (p = 0; p < 4; p = p + 1) begin : g_col
      wire [9:0] s01 = {2'd0, luma_data[(4*p)*8+:8]} + {2'd0, luma_data[(4*p+1)*8+:8]};
      wire [9:0] s23 = {2'd0, luma_data[(4*p+2)*8+:8]} + {2'd0, luma_data[(4*p+3)*8+:8]};
      assign sb_rsum[p] = s01 + s23;
      assign sb_sum[p]  = ((luma_row[1:0] == 2'd0) ? 12'd0 : sb_acc[p]) + {2'd0, sb_rsum[p]};

      always @(posedge clk) begin
        if (luma_valid) sb_acc[p] <= sb_sum[p];
      end
    end
  endgenerate

  integer q;
  integer c;
  always @(posedge clk) begin
    if (luma_valid && (luma_row[1:0] == 2'd3)) begin
      for (q = 0; q < 4; q = q + 1) begin
        for (c = 0; c < 4; c = c + 1) begin
          if (luma_row[3:2] == q[1:0]) sb_pix[4*q+c] <= sb_sum[c][11:6];
        end
      end
    end
  end

  genvar e;
  generate
    for (e = 0; e < 16; e = e + 1) begin : g_out
      assign sub[e*SUBPIX_W+:SUBPIX_W] = sb_pix[e];
    end
  endgenerate

endmodule
