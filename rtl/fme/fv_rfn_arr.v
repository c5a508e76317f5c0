// fv_rfn_arr: position sequencer, reference array and absolute differences of the refinement
//   (doc/fme.rst, SAD tree pipeline, reference array).
// Function: takes an aligned 22 x 20 window from fv_rfn_load into the active array (pixel
//   (c, r) = reference column X + C.x - 3 + c, row Y + C.y - 2 + r) and issues its 35 positions
//   on consecutive cycles, dx outer (-3..3), dy inner (-2..2). Position (dx, dy) reads row
//   dy + 2 + j of the array for row j of the block (a 5:1 row select) and columns 0..15; after
//   the fifth dy the array shifts left by one column, so dx needs no column select. The next
//   window is taken in the cycle of the last position, so windows follow without a gap; the
//   first window of an MB starts from an idle sequencer and waits for mb_ok (current MB
//   loaded, compare pipeline free).
//   s1 registers the 256 absolute differences |Cur - Ref| and the position's MV, predictor,
//   QP and information word.
// Latency: the position issued in cycle t is in the s1 registers after edge t + 1.
// Handshakes: shd_full/shd_take (take pulses in the cycle the array loads). cur_we writes one
//   row of the current MB; the writer keeps the rows stable while an MB's positions issue.
// Reset: rst_n clears the sequencer state and the s1 valid; the arrays have enables.
module fv_rfn_arr #(
  parameter integer INFO_W = 11  // position information word (layout below)
) (
  // Clock and reset
  input  wire              clk,             // clock
  input  wire              rst_n,           // reset, active low, asynchronous
  // Aligned window from the loader
  input  wire              shd_full,        // a window is ready
  input  wire [    3519:0] shd_data,        // pixel (c, r) at [8 (22 r + c) +: 8]
  input  wire [      11:0] shd_cx,          // candidate, full-pel, signed
  input  wire [      11:0] shd_cy,
  input  wire              shd_list,        // list of the window
  input  wire [       1:0] shd_n,           // window index in the MB
  input  wire              shd_first_mb,    // first window of the MB
  input  wire              shd_last_mb,     // last window of the MB
  input  wire              shd_first_list,  // first window of its list in the MB
  input  wire [      27:0] shd_pmv,         // predictor of the window's list
  input  wire [       5:0] shd_qp,          // row QP
  input  wire              mb_ok,           // the first window of an MB may start
  output wire              shd_take,        // window taken into the active array
  // Current MB rows
  input  wire              cur_we,          // write row cur_row
  input  wire [       3:0] cur_row,         // luma row
  input  wire [     127:0] cur_data,        // 16 pixels, pixel i at [8 i +: 8]
  // Position outputs (s1)
  output reg               vld_s1,          // a position
  output reg  [    2047:0] ad_s1,           // |Cur - Ref|, pixel (i, j) at [8 (16 j + i) +: 8]
  output reg  [      27:0] mv_s1,           // quarter-pel MV of the position
  output reg  [      27:0] pmv_s1,          // predictor
  output reg  [       5:0] qp_s1,           // row QP
  output reg  [INFO_W-1:0] info_s1,         // position information
  output wire              last_issue,      // the MB's last position issues this cycle
  output reg               last_s1          // the same, one cycle later (s1)
);

  // Position information layout (shared with fv_rfn_best)
  localparam integer INF_DX = 0;  // dx + 3, 3 bits
  localparam integer INF_DY = 3;  // dy + 2, 3 bits
  localparam integer INF_N = 6;  // window index, 2 bits
  localparam integer INF_LIST = 8;  // list
  localparam integer INF_FIRST = 9;  // first position of its list in the MB
  localparam integer INF_LAST = 10;  // last position of the MB

  localparam integer AW = 22;  // active array width (columns)
  localparam integer AH = 20;  // active array height (rows)
  localparam [2:0] DX_LAST = 3'd6;
  localparam [2:0] DY_LAST = 3'd4;

  // Elaboration check
  generate
    if (INFO_W != 11) begin : g_bad_info
      initial $fatal(1, "fv_rfn_arr: INFO_W must be 11");
    end
  endgenerate

  // Sequencer state (control)
  reg         sq_run;  // a window is issuing
  reg  [ 2:0] sq_dx;  // dx + 3
  reg  [ 2:0] sq_dy;  // dy + 2
  // Window registers (datapath)
  reg  [11:0] wn_cx;
  reg  [11:0] wn_cy;
  reg         wn_list;
  reg  [ 1:0] wn_n;
  reg         wn_last_mb;
  reg         wn_first_list;
  reg  [27:0] wn_pmv;
  reg  [ 5:0] wn_qp;

  wire        sq_col_end = (sq_dy == DY_LAST);
  wire        sq_at_last = sq_run & sq_col_end & (sq_dx == DX_LAST);
  // The first window of an MB starts only from an idle sequencer: mb_ok is formed from state
  // that the previous MB's last issue updates at the end of that cycle
  assign shd_take   = shd_full & (~sq_run | sq_at_last) & (~shd_first_mb | (mb_ok & ~sq_run));
  assign last_issue = wn_last_mb & sq_at_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_run <= 1'b0;
      sq_dx  <= 3'd0;
      sq_dy  <= 3'd0;
    end else if (shd_take) begin
      sq_run <= 1'b1;
      sq_dx  <= 3'd0;
      sq_dy  <= 3'd0;
    end else if (sq_at_last) begin
      sq_run <= 1'b0;
    end else if (sq_run) begin
      sq_dy <= sq_col_end ? 3'd0 : sq_dy + 3'd1;
      if (sq_col_end) sq_dx <= sq_dx + 3'd1;
    end
  end

  always @(posedge clk) begin
    if (shd_take) begin
      wn_cx         <= shd_cx;
      wn_cy         <= shd_cy;
      wn_list       <= shd_list;
      wn_n          <= shd_n;
      wn_last_mb    <= shd_last_mb;
      wn_first_list <= shd_first_list;
      wn_pmv        <= shd_pmv;
      wn_qp         <= shd_qp;
    end
  end

  // Active array: load on take, shift left by one column after each column of five
  reg  [8*AW*AH-1:0] act;
  wire [8*AW*AH-1:0] act_shl;
  genvar gr;
  generate
    for (gr = 0; gr < AH; gr = gr + 1) begin : g_shl
      assign act_shl[8*AW*gr+:8*AW] = {8'd0, act[8*AW*gr+8+:8*(AW-1)]};
    end
  endgenerate

  always @(posedge clk) begin
    if (shd_take) act <= shd_data;
    else if (sq_run & sq_col_end) act <= act_shl;
  end

  // Current MB
  reg [127:0] cur[0:15];
  always @(posedge clk) begin
    if (cur_we) cur[cur_row] <= cur_data;
  end

  // Row select and absolute differences
  wire [2047:0] ad_d;
  genvar gj;
  genvar gi;
  generate
    for (gj = 0; gj < 16; gj = gj + 1) begin : g_j
      reg [8*16-1:0] ref_row;  // row dy + 2 + j, columns 0..15
      always @(*) begin
        case (sq_dy)
          3'd0:    ref_row = act[8*AW*(gj+0)+:8*16];
          3'd1:    ref_row = act[8*AW*(gj+1)+:8*16];
          3'd2:    ref_row = act[8*AW*(gj+2)+:8*16];
          3'd3:    ref_row = act[8*AW*(gj+3)+:8*16];
          default: ref_row = act[8*AW*(gj+4)+:8*16];
        endcase
      end
      for (gi = 0; gi < 16; gi = gi + 1) begin : g_i
        wire [7:0] c = cur[gj][8*gi+:8];
        wire [7:0] r = ref_row[8*gi+:8];
        assign ad_d[8*(16*gj+gi)+:8] = (c > r) ? (c - r) : (r - c);
      end
    end
  endgenerate

  // Position MV: 4 (C + (dx, dy)), 12-bit full-pel components
  wire [      11:0] pos_x = wn_cx + {{9{1'b0}}, sq_dx} - 12'd3;
  wire [      11:0] pos_y = wn_cy + {{9{1'b0}}, sq_dy} - 12'd2;
  wire              is_first = wn_first_list & (sq_dx == 3'd0) & (sq_dy == 3'd0);
  wire [INFO_W-1:0] info_d;
  assign info_d[INF_DX+:3] = sq_dx;
  assign info_d[INF_DY+:3] = sq_dy;
  assign info_d[INF_N+:2]  = wn_n;
  assign info_d[INF_LIST]  = wn_list;
  assign info_d[INF_FIRST] = is_first;
  assign info_d[INF_LAST]  = last_issue;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vld_s1  <= 1'b0;
      last_s1 <= 1'b0;
    end else begin
      vld_s1  <= sq_run;
      last_s1 <= last_issue;
    end
  end

  always @(posedge clk) begin
    if (sq_run) begin
      ad_s1   <= ad_d;
      mv_s1   <= {pos_y, 2'b00, pos_x, 2'b00};
      pmv_s1  <= wn_pmv;
      qp_s1   <= wn_qp;
      info_s1 <= info_d;
    end
  end

endmodule
