// fv_mc_lflt: luma quarter-sample interpolation of one 8x8 quadrant prediction per job, default
//   bi-prediction average and assembly of the luma prediction rows (doc/mc.rst, Luma datapath).
// Function: takes the 13 footprint rows of a job (13 pixels each, columns x - 2 .. x + 10 of
//   the quadrant's integer position) one per cycle; computes b1 per row (8 horizontal 6-tap
//   filters), then over the last six rows h1 (9 columns) and j1 (8 columns), rounds and
//   clips b, s, h, m and j, selects the two samples of the fraction (G, H, M, b, s, h, m, j)
//   and averages them; a Bi job pair averages list 0 and list 1; a left quadrant row waits in
//   a row register for the right quadrant row, and the full 16-pixel row is written as word
//   8 (q / 2) + r of the prediction half.
// Latency: output row r of a job is written 10 cycles after footprint row r + 5 enters.
// Handshakes: none (no back-pressure): lf_in_valid rows enter as they come; lf_wr_en writes
//   the mc to tq buffer; lf_done pulses with the MB's last luma write.
// Reset: rst_n clears valid bits and the write half; datapath registers load with enables.
module fv_mc_lflt #(
  parameter integer SB_W = 13  // sideband width (fixed layout below)
) (
  // Clock and reset
  input  wire            clk,          // clock
  input  wire            rst_n,        // reset, active low, async
  // Footprint rows
  input  wire            lf_in_valid,  // footprint row offered
  input  wire [13*8-1:0] lf_in_px,     // pixel c (0..12) at [8 c +: 8]
  input  wire [SB_W-1:0] lf_in_sb,     // sideband: row, fraction, quadrant, mode, last job
  // Prediction write (mc to tq buffer, luma words 0..15)
  output wire            lf_wr_en,     // write strobe
  output wire            lf_wr_half,   // half written
  output wire [     4:0] lf_wr_addr,   // word (luma row)
  output wire [   127:0] lf_wr_data,   // 16 prediction bytes
  output wire            lf_done       // pulse: last luma word of the MB written
);

  // Sideband fields
  localparam integer SB_K_LSB = 0;  // footprint row 0..12
  localparam integer SB_K_W = 4;
  localparam integer SB_FX_LSB = 4;  // horizontal fraction, quarter samples
  localparam integer SB_FY_LSB = 6;  // vertical fraction
  localparam integer SB_Q_LSB = 8;  // quadrant 0..3, raster
  localparam integer SB_MODE_LSB = 10;  // job mode, MODE_*
  localparam integer SB_LAST_LSB = 12;  // last job of the MB
  localparam [1:0] MODE_SINGLE = 2'd0;  // one list: the result is the prediction
  localparam [1:0] MODE_BI0 = 2'd1;  // list 0 of a Bi pair: held
  localparam [1:0] MODE_BI1 = 2'd2;  // list 1 of a Bi pair: averaged with the held rows
  localparam integer B1_W = 15;  // unrounded b1 / h1 width
  localparam integer J1_W = 21;  // unrounded j1 width

  generate
    if (SB_W != 13) begin : g_bad_sb
      $error("fv_mc_lflt: SB_W must be 13");
    end
  endgenerate

  // Clip1((x + 16) >> 5) of a 15-bit intermediate
  function [7:0] fv_rnd5;
    input [B1_W-1:0] x;
    reg signed [B1_W:0] t;
    begin
      t = ($signed({x[B1_W-1], x}) + 16) >>> 5;
      if (t < 0) fv_rnd5 = 8'd0;
      else if (t > 255) fv_rnd5 = 8'd255;
      else fv_rnd5 = t[7:0];
    end
  endfunction

  // Clip1((x + 512) >> 10) of a 21-bit intermediate
  function [7:0] fv_rnd10;
    input [J1_W-1:0] x;
    reg signed [J1_W:0] t;
    begin
      t = ($signed({x[J1_W-1], x}) + 512) >>> 10;
      if (t < 0) fv_rnd10 = 8'd0;
      else if (t > 255) fv_rnd10 = 8'd255;
      else fv_rnd10 = t[7:0];
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // Stage h: horizontal b1 of every entering row (8 filters), raw columns 2..10 delayed
  // alongside (3 cycles)
  // ---------------------------------------------------------------------------------------
  wire [       7:0] lf_hv;
  wire [8*B1_W-1:0] lf_b1_h3;
  genvar gi;
  generate
    for (gi = 0; gi < 8; gi = gi + 1) begin : g_hf
      wire [6*9-1:0] taps;
      genvar gt;
      for (gt = 0; gt < 6; gt = gt + 1) begin : g_t
        assign taps[gt*9 +: 9] = {1'b0, lf_in_px[8*(gi+gt) +: 8]};
      end
      fv_mc_tap6 #(
        .IN_W(9)
      ) u_tap (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (lf_in_valid),
        .in_taps  (taps),
        .out_valid(lf_hv[gi]),
        .out_sum  (lf_b1_h3[gi*B1_W +: B1_W])
      );
    end
  endgenerate

  reg [     2:0] lf_v_h;  // valid of the delay stages 1..3
  reg [ 9*8-1:0] lf_raw_h1;
  reg [ 9*8-1:0] lf_raw_h2;
  reg [ 9*8-1:0] lf_raw_h3;
  reg [SB_W-1:0] lf_sb_h1;
  reg [SB_W-1:0] lf_sb_h2;
  reg [SB_W-1:0] lf_sb_h3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lf_v_h <= 3'd0;
    end else begin
      lf_v_h <= {lf_v_h[1:0], lf_in_valid};
    end
  end

  always @(posedge clk) begin
    if (lf_in_valid) begin
      lf_raw_h1 <= lf_in_px[2*8 +: 9*8];
      lf_sb_h1  <= lf_in_sb;
    end
    if (lf_v_h[0]) begin
      lf_raw_h2 <= lf_raw_h1;
      lf_sb_h2  <= lf_sb_h1;
    end
    if (lf_v_h[1]) begin
      lf_raw_h3 <= lf_raw_h2;
      lf_sb_h3  <= lf_sb_h2;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Row window: the last six rows (index 0 newest); shifts with every valid row, so rows of
  // one job are consecutive in it (a job's rows enter without interruption by another job)
  // ---------------------------------------------------------------------------------------
  reg     [   9*8-1:0] lf_sr_raw                                          [0:5];
  reg     [8*B1_W-1:0] lf_sr_b1                                           [0:5];
  reg     [  SB_W-1:0] lf_sr_sb;  // sideband of the newest row
  reg                  lf_sr_v;  // the window took a row at the last edge
  integer              si;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lf_sr_v <= 1'b0;
    end else begin
      lf_sr_v <= lf_v_h[2];
    end
  end

  always @(posedge clk) begin
    if (lf_v_h[2]) begin
      lf_sr_raw[0] <= lf_raw_h3;
      lf_sr_b1[0]  <= lf_b1_h3;
      lf_sr_sb     <= lf_sb_h3;
      for (si = 1; si < 6; si = si + 1) begin
        lf_sr_raw[si] <= lf_sr_raw[si-1];
        lf_sr_b1[si]  <= lf_sr_b1[si-1];
      end
    end
  end

  // Output row r = k - 5 when the newest row is footprint row k >= 5
  wire              lf_row_go = lf_sr_v && (lf_sr_sb[SB_K_LSB +: SB_K_W] >= 4'd5);

  // ---------------------------------------------------------------------------------------
  // Stage v: vertical h1 (9 columns) and j1 (8 columns) over rows r .. r + 5, with G, H, M,
  // b1 (row r + 2) and s1 (row r + 3) delayed alongside (3 cycles)
  // ---------------------------------------------------------------------------------------
  wire [       8:0] lf_vhv;
  wire [9*B1_W-1:0] lf_h1_v3;
  wire [       7:0] lf_vjv;
  wire [8*J1_W-1:0] lf_j1_v3;
  generate
    for (gi = 0; gi < 9; gi = gi + 1) begin : g_vh
      wire [6*9-1:0] taps;
      genvar gt;
      for (gt = 0; gt < 6; gt = gt + 1) begin : g_t
        assign taps[gt*9 +: 9] = {1'b0, lf_sr_raw[5-gt][8*gi +: 8]};
      end
      fv_mc_tap6 #(
        .IN_W(9)
      ) u_tap (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (lf_row_go),
        .in_taps  (taps),
        .out_valid(lf_vhv[gi]),
        .out_sum  (lf_h1_v3[gi*B1_W +: B1_W])
      );
    end
    for (gi = 0; gi < 8; gi = gi + 1) begin : g_vj
      wire [6*B1_W-1:0] taps;
      genvar gt;
      for (gt = 0; gt < 6; gt = gt + 1) begin : g_t
        assign taps[gt*B1_W +: B1_W] = lf_sr_b1[5-gt][gi*B1_W +: B1_W];
      end
      fv_mc_tap6 #(
        .IN_W(B1_W)
      ) u_tap (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (lf_row_go),
        .in_taps  (taps),
        .out_valid(lf_vjv[gi]),
        .out_sum  (lf_j1_v3[gi*J1_W +: J1_W])
      );
    end
  endgenerate

  reg     [       2:0] lf_v_v;
  reg     [   9*8-1:0] lf_g_v [1:3];  // row r + 2, columns 2..10 (G at i, H at i + 1)
  reg     [   8*8-1:0] lf_m_v [1:3];  // row r + 3, columns 2..9 (M)
  reg     [8*B1_W-1:0] lf_b1_v[1:3];  // b1 of row r + 2
  reg     [8*B1_W-1:0] lf_s1_v[1:3];  // b1 of row r + 3
  reg     [  SB_W-1:0] lf_sb_v[1:3];
  integer              vi;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lf_v_v <= 3'd0;
    end else begin
      lf_v_v <= {lf_v_v[1:0], lf_row_go};
    end
  end

  always @(posedge clk) begin
    if (lf_row_go) begin
      lf_g_v[1]  <= lf_sr_raw[3];
      lf_m_v[1]  <= lf_sr_raw[2][0 +: 8*8];
      lf_b1_v[1] <= lf_sr_b1[3];
      lf_s1_v[1] <= lf_sr_b1[2];
      lf_sb_v[1] <= lf_sr_sb;
    end
    for (vi = 2; vi <= 3; vi = vi + 1) begin
      if (lf_v_v[vi-2]) begin
        lf_g_v[vi]  <= lf_g_v[vi-1];
        lf_m_v[vi]  <= lf_m_v[vi-1];
        lf_b1_v[vi] <= lf_b1_v[vi-1];
        lf_s1_v[vi] <= lf_s1_v[vi-1];
        lf_sb_v[vi] <= lf_sb_v[vi-1];
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stage c: rounding and clipping of b, s, h, m, j
  // ---------------------------------------------------------------------------------------
  reg                lf_v_c;
  reg     [ 9*8-1:0] lf_h_c;  // h at columns i (0..7) and m = h at i + 1
  reg     [ 8*8-1:0] lf_b_c;
  reg     [ 8*8-1:0] lf_s_c;
  reg     [ 8*8-1:0] lf_j_c;
  reg     [ 9*8-1:0] lf_g_c;
  reg     [ 8*8-1:0] lf_m_c;
  reg     [SB_W-1:0] lf_sb_c;
  integer            ci;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lf_v_c <= 1'b0;
    end else begin
      lf_v_c <= lf_v_v[2];
    end
  end

  always @(posedge clk) begin
    if (lf_v_v[2]) begin
      for (ci = 0; ci < 9; ci = ci + 1) begin
        lf_h_c[8*ci +: 8] <= fv_rnd5(lf_h1_v3[ci*B1_W +: B1_W]);
      end
      for (ci = 0; ci < 8; ci = ci + 1) begin
        lf_b_c[8*ci +: 8] <= fv_rnd5(lf_b1_v[3][ci*B1_W +: B1_W]);
        lf_s_c[8*ci +: 8] <= fv_rnd5(lf_s1_v[3][ci*B1_W +: B1_W]);
        lf_j_c[8*ci +: 8] <= fv_rnd10(lf_j1_v3[ci*J1_W +: J1_W]);
      end
      lf_g_c  <= lf_g_v[3];
      lf_m_c  <= lf_m_v[3];
      lf_sb_c <= lf_sb_v[3];
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stage q: sample selection by fraction and quarter-sample average (a + b + 1) >> 1; full
  // and half positions average a sample with itself
  // ---------------------------------------------------------------------------------------
  wire    [     1:0] lf_fx_c = lf_sb_c[SB_FX_LSB +: 2];
  wire    [     1:0] lf_fy_c = lf_sb_c[SB_FY_LSB +: 2];
  reg                lf_v_q;
  reg     [ 8*8-1:0] lf_pred_q;
  reg     [SB_W-1:0] lf_sb_q;
  reg     [ 8*8-1:0] lf_opa;
  reg     [ 8*8-1:0] lf_opb;
  reg     [     2:0] lf_sela;  // sample of operand a, SEL_*
  reg     [     2:0] lf_selb;  // sample of operand b
  integer            qi;
  integer            pi;

  // Samples of the standard's Figure 8-4 around output position i
  localparam [2:0] SEL_G = 3'd0;  // integer sample G
  localparam [2:0] SEL_H = 3'd1;  // integer sample right of G
  localparam [2:0] SEL_M = 3'd2;  // integer sample below G
  localparam [2:0] SEL_B = 3'd3;  // half sample b (right)
  localparam [2:0] SEL_S = 3'd4;  // half sample s (b of the row below)
  localparam [2:0] SEL_HH = 3'd5;  // half sample h (below)
  localparam [2:0] SEL_MM = 3'd6;  // half sample m (h of the column right)
  localparam [2:0] SEL_J = 3'd7;  // centre half sample j

  // Operand pair of each fraction (xFrac, yFrac), clause 8.4.2.2.1
  always @* begin
    case ({
      lf_fx_c, lf_fy_c
    })
      4'b00_00: {lf_sela, lf_selb} = {SEL_G, SEL_G};
      4'b00_01: {lf_sela, lf_selb} = {SEL_G, SEL_HH};  // d
      4'b00_10: {lf_sela, lf_selb} = {SEL_HH, SEL_HH};  // h
      4'b00_11: {lf_sela, lf_selb} = {SEL_M, SEL_HH};  // n
      4'b01_00: {lf_sela, lf_selb} = {SEL_G, SEL_B};  // a
      4'b01_01: {lf_sela, lf_selb} = {SEL_B, SEL_HH};  // e
      4'b01_10: {lf_sela, lf_selb} = {SEL_HH, SEL_J};  // i
      4'b01_11: {lf_sela, lf_selb} = {SEL_HH, SEL_S};  // p
      4'b10_00: {lf_sela, lf_selb} = {SEL_B, SEL_B};  // b
      4'b10_01: {lf_sela, lf_selb} = {SEL_B, SEL_J};  // f
      4'b10_10: {lf_sela, lf_selb} = {SEL_J, SEL_J};  // j
      4'b10_11: {lf_sela, lf_selb} = {SEL_J, SEL_S};  // q
      4'b11_00: {lf_sela, lf_selb} = {SEL_H, SEL_B};  // c
      4'b11_01: {lf_sela, lf_selb} = {SEL_B, SEL_MM};  // g
      4'b11_10: {lf_sela, lf_selb} = {SEL_J, SEL_MM};  // k
      default:  {lf_sela, lf_selb} = {SEL_MM, SEL_S};  // r
    endcase
  end

  // Sample sel at output column i
  function [7:0] fv_pick;
    input [2:0] sel;
    input integer i;
    input [9*8-1:0] g;
    input [8*8-1:0] m;
    input [8*8-1:0] b;
    input [8*8-1:0] s;
    input [9*8-1:0] h;
    input [8*8-1:0] j;
    begin
      case (sel)
        SEL_G:   fv_pick = g[8*i +: 8];
        SEL_H:   fv_pick = g[8*i+8 +: 8];
        SEL_M:   fv_pick = m[8*i +: 8];
        SEL_B:   fv_pick = b[8*i +: 8];
        SEL_S:   fv_pick = s[8*i +: 8];
        SEL_HH:  fv_pick = h[8*i +: 8];
        SEL_MM:  fv_pick = h[8*i+8 +: 8];
        default: fv_pick = j[8*i +: 8];
      endcase
    end
  endfunction

  always @* begin
    for (qi = 0; qi < 8; qi = qi + 1) begin
      lf_opa[8*qi +: 8] = fv_pick(lf_sela, qi, lf_g_c, lf_m_c, lf_b_c, lf_s_c, lf_h_c, lf_j_c);
      lf_opb[8*qi +: 8] = fv_pick(lf_selb, qi, lf_g_c, lf_m_c, lf_b_c, lf_s_c, lf_h_c, lf_j_c);
    end
  end

  wire [8*9-1:0] lf_sum_q;
  generate
    for (gi = 0; gi < 8; gi = gi + 1) begin : g_avg
      assign lf_sum_q[9*gi +: 9] = {1'b0, lf_opa[8*gi +: 8]} + {1'b0, lf_opb[8*gi +: 8]} + 9'd1;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lf_v_q <= 1'b0;
    end else begin
      lf_v_q <= lf_v_c;
    end
  end

  always @(posedge clk) begin
    if (lf_v_c) begin
      for (pi = 0; pi < 8; pi = pi + 1) begin
        lf_pred_q[8*pi +: 8] <= lf_sum_q[9*pi+1 +: 8];
      end
      lf_sb_q <= lf_sb_c;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stage o: Bi average, left-row hold, word write
  // ---------------------------------------------------------------------------------------
  wire [3:0] lf_k_q = lf_sb_q[SB_K_LSB +: SB_K_W];
  wire [2:0] lf_r_q = lf_k_q[2:0] + 3'd3;  // r = k - 5 (mod 8)
  wire [1:0] lf_quad_q = lf_sb_q[SB_Q_LSB +: 2];
  wire [1:0] lf_mode_q = lf_sb_q[SB_MODE_LSB +: 2];
  wire lf_last_q = lf_sb_q[SB_LAST_LSB];

  reg [8*8-1:0] lf_bi_hold[0:7];  // list-0 rows of the current Bi quadrant
  reg [8*8-1:0] lf_left_hold[0:7];  // rows of the left quadrant of the current half
  reg [8*8-1:0] lf_res_o;
  wire [8*9-1:0] lf_bisum_o;

  generate
    for (gi = 0; gi < 8; gi = gi + 1) begin : g_bi
      assign lf_bisum_o[9*gi +: 9] = {1'b0, lf_bi_hold[lf_r_q][8*gi +: 8]} +
                                     {1'b0, lf_pred_q[8*gi +: 8]} + 9'd1;
    end
  endgenerate

  integer oi;
  always @* begin
    for (oi = 0; oi < 8; oi = oi + 1) begin
      lf_res_o[8*oi +: 8] = (lf_mode_q == MODE_BI1) ? lf_bisum_o[9*oi+1 +: 8] :
                                                      lf_pred_q[8*oi +: 8];
    end
  end

  wire lf_final_o = lf_v_q && ((lf_mode_q == MODE_SINGLE) || (lf_mode_q == MODE_BI1));
  wire lf_write_o = lf_final_o && lf_quad_q[0];  // right quadrant: the row is complete

  always @(posedge clk) begin
    if (lf_v_q && (lf_mode_q == MODE_BI0)) lf_bi_hold[lf_r_q] <= lf_pred_q;
    if (lf_final_o && !lf_quad_q[0]) lf_left_hold[lf_r_q] <= lf_res_o;
  end

  reg         lf_wr_en_q;
  reg         lf_wr_half_q;
  reg         lf_done_q;
  reg [  4:0] lf_wr_addr_q;
  reg [127:0] lf_wr_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lf_wr_en_q   <= 1'b0;
      lf_done_q    <= 1'b0;
      lf_wr_half_q <= 1'b0;
    end else begin
      lf_wr_en_q <= lf_write_o;
      lf_done_q  <= lf_write_o && lf_last_q && (lf_r_q == 3'd7);
      if (lf_done_q) lf_wr_half_q <= !lf_wr_half_q;
    end
  end

  always @(posedge clk) begin
    if (lf_write_o) begin
      lf_wr_addr_q <= {1'b0, lf_quad_q[1], lf_r_q};
      lf_wr_data_q <= {lf_res_o, lf_left_hold[lf_r_q]};
    end
  end

  // Valid outputs of the filter instances (their timing equals the delay lines') and the
  // row bit the output stage does not need
  wire lf_unused = ^{lf_hv, lf_vhv, lf_vjv, lf_k_q[3]};

  assign lf_wr_en   = lf_wr_en_q;
  assign lf_wr_half = lf_wr_half_q;
  assign lf_wr_addr = lf_wr_addr_q;
  assign lf_wr_data = lf_wr_data_q;
  assign lf_done    = lf_done_q;

endmodule
