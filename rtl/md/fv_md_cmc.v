// fv_md_cmc: chroma prediction of one list for the skip test (clause 8.4.2.2.2 of the H.264
//   standard; doc/algorithms-coding.rst, Motion compensation): for the 8x8 Cb and Cr blocks of
//   the MB, ((8 - xF)(8 - yF) A + xF (8 - yF) B + (8 - xF) yF C + xF yF D + 32) >> 6, with the
//   fractional part (xF, yF) = (mvC.x & 7, mvC.y & 7) of the chroma MV (the luma MV in eighth
//   chroma samples).
// Function: the caller streams the 9x9 reference area of each component one row a cycle (row
//   i = reference row (mvC.y >> 3) + i of the block, nine samples from column mvC.x >> 3, as
//   the md_mc_crd beats of doc/md.rst carry them); each row after the first starts output row
//   r = i - 1 from rows r and r + 1: s1 the four weights and the row pair registered, s2 the
//   sixteen weighted sums (four products each) with the rounding and the shift.
// Latency: output row r is valid 2 cycles after area row r + 1 enters; rows may enter every
//   cycle, with gaps; a new block starts with md_cmc_row_first.
// Handshakes: valid pulses, no back-pressure. Reset: rst_n clears the valids; data registers
//   load with enables.
module fv_md_cmc #(
  parameter integer SB_W = 1  // sideband width
) (
  // Clock and reset
  input  wire            clk,               // clock
  input  wire            rst_n,             // reset, active low, asynchronous
  // Area rows
  input  wire            md_cmc_row_valid,  // an area row
  input  wire            md_cmc_row_first,  // area row 0 of a block
  input  wire [9*16-1:0] md_cmc_row_data,   // Cb samples 0..8 at [71:0], Cr at [143:72]
  input  wire [     2:0] md_cmc_row_xfrac,  // xF
  input  wire [     2:0] md_cmc_row_yfrac,  // yF
  input  wire [SB_W-1:0] md_cmc_row_sb,     // sideband
  // Prediction rows
  output reg             md_cmc_out_valid,  // output row present
  output reg  [ 8*8-1:0] md_cmc_out_cb,     // Cb samples x = 0..7
  output reg  [ 8*8-1:0] md_cmc_out_cr,     // Cr samples x = 0..7
  output reg  [SB_W-1:0] md_cmc_out_sb      // sideband
);

  generate
    if (SB_W < 1) begin : g_bad_param
      $error("fv_md_cmc: SB_W must be at least 1");
    end
  endgenerate

  // Previous area row of the block
  reg  [9*16-1:0] md_cmc_prev_q;
  reg             md_cmc_have_q;  // a previous row of the block is held
  wire            md_cmc_go = md_cmc_row_valid && !md_cmc_row_first && md_cmc_have_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_cmc_have_q <= 1'b0;
    end else if (md_cmc_row_valid) begin
      md_cmc_have_q <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (md_cmc_row_valid) begin
      md_cmc_prev_q <= md_cmc_row_data;
    end
  end

  // s1: weights and the two rows
  reg             md_cmc_v_s1;
  reg  [     6:0] md_cmc_wa_s1;  // (8 - xF)(8 - yF)
  reg  [     6:0] md_cmc_wb_s1;  // xF (8 - yF)
  reg  [     6:0] md_cmc_wc_s1;  // (8 - xF) yF
  reg  [     6:0] md_cmc_wd_s1;  // xF yF
  reg  [9*16-1:0] md_cmc_top_s1;
  reg  [9*16-1:0] md_cmc_bot_s1;
  reg  [SB_W-1:0] md_cmc_sb_s1;
  wire [     3:0] md_cmc_ix = 4'd8 - {1'b0, md_cmc_row_xfrac};
  wire [     3:0] md_cmc_iy = 4'd8 - {1'b0, md_cmc_row_yfrac};
  wire [     7:0] md_cmc_pa = md_cmc_ix * md_cmc_iy;
  wire [     7:0] md_cmc_pb = {1'b0, md_cmc_row_xfrac} * md_cmc_iy;
  wire [     7:0] md_cmc_pc = md_cmc_ix * {1'b0, md_cmc_row_yfrac};
  wire [     7:0] md_cmc_pd = {1'b0, md_cmc_row_xfrac} * {1'b0, md_cmc_row_yfrac};
  // The weights sum to 64; only (8 - 0)(8 - 0) = 64 needs bit 6, and then the others are 0
  wire            md_cmc_w_unused = &{1'b0, md_cmc_pa[7], md_cmc_pb[7], md_cmc_pc[7], md_cmc_pd[7]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_cmc_v_s1 <= 1'b0;
    end else begin
      md_cmc_v_s1 <= md_cmc_go;
    end
  end

  always @(posedge clk) begin
    if (md_cmc_go) begin
      md_cmc_wa_s1  <= md_cmc_pa[6:0];
      md_cmc_wb_s1  <= md_cmc_pb[6:0];
      md_cmc_wc_s1  <= md_cmc_pc[6:0];
      md_cmc_wd_s1  <= md_cmc_pd[6:0];
      md_cmc_top_s1 <= md_cmc_prev_q;
      md_cmc_bot_s1 <= md_cmc_row_data;
      md_cmc_sb_s1  <= md_cmc_row_sb;
    end
  end

  // s2: weighted sums, (sum + 32) >> 6 (the sum is at most 64 x 255 + 32, 15 bits)
  wire [8*8-1:0] md_cmc_cb_nxt;
  wire [8*8-1:0] md_cmc_cr_nxt;

  genvar gx;
  generate
    for (gx = 0; gx < 8; gx = gx + 1) begin : g_smp
      wire [14:0] wa = {8'd0, md_cmc_wa_s1};
      wire [14:0] wb = {8'd0, md_cmc_wb_s1};
      wire [14:0] wc = {8'd0, md_cmc_wc_s1};
      wire [14:0] wd = {8'd0, md_cmc_wd_s1};
      wire [14:0] scb = wa * {7'd0, md_cmc_top_s1[gx*8 +: 8]} +
        wb * {7'd0, md_cmc_top_s1[(gx+1)*8 +: 8]} + wc * {7'd0, md_cmc_bot_s1[gx*8 +: 8]} +
        wd * {7'd0, md_cmc_bot_s1[(gx+1)*8 +: 8]} + 15'd32;
      wire [14:0] scr = wa * {7'd0, md_cmc_top_s1[(9+gx)*8 +: 8]} +
        wb * {7'd0, md_cmc_top_s1[(10+gx)*8 +: 8]} + wc * {7'd0, md_cmc_bot_s1[(9+gx)*8 +: 8]} +
        wd * {7'd0, md_cmc_bot_s1[(10+gx)*8 +: 8]} + 15'd32;
      // The rounding bits are shifted out; the top bit is zero
      wire sum_unused = &{1'b0, scb[14], scb[5:0], scr[14], scr[5:0]};
      assign md_cmc_cb_nxt[gx*8 +: 8] = scb[13:6];
      assign md_cmc_cr_nxt[gx*8 +: 8] = scr[13:6];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_cmc_out_valid <= 1'b0;
    end else begin
      md_cmc_out_valid <= md_cmc_v_s1;
    end
  end

  always @(posedge clk) begin
    if (md_cmc_v_s1) begin
      md_cmc_out_cb <= md_cmc_cb_nxt;
      md_cmc_out_cr <= md_cmc_cr_nxt;
      md_cmc_out_sb <= md_cmc_sb_s1;
    end
  end

endmodule
