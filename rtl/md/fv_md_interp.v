// fv_md_interp: quarter-sample luma interpolation of one list (clause 8.4.2.2.1 of the H.264
//   standard; doc/algorithms-coding.rst, Motion compensation) for mode decision's candidate
//   predictions, one output row of up to 16 samples a cycle.
// Function: the caller streams the integer window of a block of w x h samples (w, h = 16 or 8)
//   one row a cycle: window row i is the reference row (iy - 2 + i), i = 0 .. h + 4, samples
//   at columns ix - 2 .. ix + 18 (21 samples; an 8-wide block uses the first 13), where
//   (ix, iy) is the block origin plus the integer part of the MV. Stages: s1 the row and the
//   pair sums of the horizontal 6-tap; s2 the intermediate b1 of the row, pushed with the row
//   into six-row windows; from the sixth row on, each push starts output row r = i - 5: s3 the
//   vertical pair sums of the samples (h1) and of b1 (j1); s4 h1 and j1; s5 b = Clip1((b1 +
//   16) >> 5), h likewise, j = Clip1((j1 + 512) >> 10); s6 the sample or average of the MV's
//   fractional position (xFrac, yFrac), as the standard's Table 8-12 positions G, a .. r.
// Latency: output row r is valid 6 cycles after window row r + 5 enters (md_ip_out_valid).
//   Rows may enter every cycle; gaps are allowed. A new block starts with md_ip_row_first.
// Handshakes: valid pulses, no back-pressure; md_ip_out_sb carries md_ip_row_sb of window row
//   r + 5. Reset: rst_n clears the valids; data registers load with enables.
module fv_md_interp #(
  parameter integer SB_W = 1  // sideband width
) (
  // Clock and reset
  input  wire            clk,              // clock
  input  wire            rst_n,            // reset, active low, asynchronous
  // Window rows
  input  wire            md_ip_row_valid,  // a window row
  input  wire            md_ip_row_first,  // window row 0 of a block
  input  wire [21*8-1:0] md_ip_row_data,   // samples at columns ix - 2 + k, k = 0..20
  input  wire [     1:0] md_ip_row_xfrac,  // xFrac of the block's MV (mv.x & 3)
  input  wire [     1:0] md_ip_row_yfrac,  // yFrac of the block's MV (mv.y & 3)
  input  wire [SB_W-1:0] md_ip_row_sb,     // sideband
  // Prediction rows
  output reg             md_ip_out_valid,  // output row present
  output reg  [16*8-1:0] md_ip_out_data,   // samples x = 0..15 of the row
  output reg  [SB_W-1:0] md_ip_out_sb      // sideband
);

  localparam integer NW = 21;  // window row samples
  localparam integer NO = 16;  // output lanes
  localparam integer B1W = 15;  // b1, h1: -2,550 .. 10,710
  localparam integer J1W = 21;  // j1: |j1| <= 556,920
  localparam integer PW = 16;  // pair sums of b1
  localparam integer FW = 4;  // {xFrac, yFrac}

  generate
    if (SB_W < 1) begin : g_bad_param
      $error("fv_md_interp: SB_W must be at least 1");
    end
  endgenerate

  // Six-tap of three pair sums: p1 - 5 p2 + 20 p3 (e + j, f + i, g + h)
  function automatic signed [J1W-1:0] tap3;
    input signed [J1W-1:0] p1;
    input signed [J1W-1:0] p2;
    input signed [J1W-1:0] p3;
    begin
      tap3 = p1 - (p2 <<< 2) - p2 + (p3 <<< 4) + (p3 <<< 2);
    end
  endfunction

  // The same six-tap in the width of b1 and h1 (8-bit samples: no overflow in 15 bits)
  function automatic signed [B1W-1:0] tap3b;
    input signed [B1W-1:0] p1;
    input signed [B1W-1:0] p2;
    input signed [B1W-1:0] p3;
    begin
      tap3b = p1 - (p2 <<< 2) - p2 + (p3 <<< 4) + (p3 <<< 2);
    end
  endfunction

  // Clip1((v + 16) >> 5) of b1 or h1, and Clip1((v + 512) >> 10) of j1
  function automatic [7:0] clip_b;
    input signed [B1W-1:0] v;
    reg signed [B1W-1:0] t;
    begin
      t      = (v + 15'sd16) >>> 5;
      clip_b = t[B1W-1] ? 8'd0 : ((t > 15'sd255) ? 8'd255 : t[7:0]);
    end
  endfunction

  function automatic [7:0] clip_j;
    input signed [J1W-1:0] v;
    reg signed [J1W-1:0] t;
    begin
      t      = (v + 21'sd512) >>> 10;
      clip_j = t[J1W-1] ? 8'd0 : ((t > 21'sd255) ? 8'd255 : t[7:0]);
    end
  endfunction

  function automatic [7:0] avg2;
    input [7:0] a;
    input [7:0] b;
    begin
      avg2 = {1'b0, a[7:1]} + {1'b0, b[7:1]} + {7'd0, a[0] | b[0]};
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // s1: the row and the horizontal pair sums (for b1 at columns x + 1/2, x = 0..15)
  // ---------------------------------------------------------------------------------------
  reg                   md_ip_v_s1;
  reg                   md_ip_first_s1;
  reg     [   NW*8-1:0] md_ip_row_s1;
  reg     [     FW-1:0] md_ip_frac_s1;
  reg     [   SB_W-1:0] md_ip_sb_s1;
  reg     [NO*3*10-1:0] md_ip_hp_s1;  // per lane: e + j, f + i, g + h (10 bits each)

  reg     [NO*3*10-1:0] md_ip_hp_nxt;
  integer               kh;
  always @* begin
    for (kh = 0; kh < NO; kh = kh + 1) begin
      md_ip_hp_nxt[(3*kh+0)*10 +: 10] = {2'd0, md_ip_row_data[(kh+0)*8 +: 8]} +
        {2'd0, md_ip_row_data[(kh+5)*8 +: 8]};
      md_ip_hp_nxt[(3*kh+1)*10 +: 10] = {2'd0, md_ip_row_data[(kh+1)*8 +: 8]} +
        {2'd0, md_ip_row_data[(kh+4)*8 +: 8]};
      md_ip_hp_nxt[(3*kh+2)*10 +: 10] = {2'd0, md_ip_row_data[(kh+2)*8 +: 8]} +
        {2'd0, md_ip_row_data[(kh+3)*8 +: 8]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_ip_v_s1 <= 1'b0;
    end else begin
      md_ip_v_s1 <= md_ip_row_valid;
    end
  end

  always @(posedge clk) begin
    if (md_ip_row_valid) begin
      md_ip_first_s1 <= md_ip_row_first;
      md_ip_row_s1   <= md_ip_row_data;
      md_ip_frac_s1  <= {md_ip_row_xfrac, md_ip_row_yfrac};
      md_ip_sb_s1    <= md_ip_row_sb;
      md_ip_hp_s1    <= md_ip_hp_nxt;
    end
  end

  // ---------------------------------------------------------------------------------------
  // s2: b1 of the row; six-row windows of samples and of b1 (index 5 is the newest row)
  // ---------------------------------------------------------------------------------------
  reg     [  NW*8-1:0] md_ip_win_q                                                      [0:5];
  reg     [NO*B1W-1:0] md_ip_b1w_q                                                      [0:5];
  reg     [       2:0] md_ip_cnt_q;  // rows of the block in the window, saturating at 6
  reg                  md_ip_go_s2;  // the window holds rows r .. r + 5 of output row r
  reg     [    FW-1:0] md_ip_frac_s2;
  reg     [  SB_W-1:0] md_ip_sb_s2;
  reg     [NO*B1W-1:0] md_ip_b1_nxt;
  integer              kb;
  integer              kw;

  always @* begin
    for (kb = 0; kb < NO; kb = kb + 1) begin
      md_ip_b1_nxt[kb*B1W +: B1W] = $unsigned(
        tap3b(
          $signed(
            {{(B1W - 10) {1'b0}}, md_ip_hp_s1[(3*kb+0)*10 +: 10]}
          ),
          $signed(
            {{(B1W - 10) {1'b0}}, md_ip_hp_s1[(3*kb+1)*10 +: 10]}
          ),
          $signed(
            {{(B1W - 10) {1'b0}}, md_ip_hp_s1[(3*kb+2)*10 +: 10]})
        )
      );
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_ip_cnt_q <= 3'd0;
      md_ip_go_s2 <= 1'b0;
    end else begin
      md_ip_go_s2 <= md_ip_v_s1 && (md_ip_first_s1 ? 1'b0 : (md_ip_cnt_q >= 3'd5));
      if (md_ip_v_s1) begin
        if (md_ip_first_s1) begin
          md_ip_cnt_q <= 3'd1;
        end else if (md_ip_cnt_q != 3'd6) begin
          md_ip_cnt_q <= md_ip_cnt_q + 3'd1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (md_ip_v_s1) begin
      for (kw = 0; kw < 5; kw = kw + 1) begin
        md_ip_win_q[kw] <= md_ip_win_q[kw+1];
        md_ip_b1w_q[kw] <= md_ip_b1w_q[kw+1];
      end
      md_ip_win_q[5] <= md_ip_row_s1;
      md_ip_b1w_q[5] <= md_ip_b1_nxt;
      md_ip_frac_s2  <= md_ip_frac_s1;
      md_ip_sb_s2    <= md_ip_sb_s1;
    end
  end

  // ---------------------------------------------------------------------------------------
  // s3: vertical pair sums of the samples (h1 at columns x + 2 and x + 3, i.e. 17 columns)
  // and of b1 (j1 at 16 lanes); the rows and b1 values that the positions use directly
  // ---------------------------------------------------------------------------------------
  reg                   md_ip_v_s3;
  reg     [     FW-1:0] md_ip_frac_s3;
  reg     [   SB_W-1:0] md_ip_sb_s3;
  reg     [17*3*10-1:0] md_ip_vp_s3;  // h1 pair sums, column c = x + 2, c = 2..18
  reg     [NO*3*PW-1:0] md_ip_jp_s3;  // j1 pair sums
  reg     [ NO*B1W-1:0] md_ip_b1r2_s3;  // b1 of window row r + 2 (integer row of G)
  reg     [ NO*B1W-1:0] md_ip_b1r3_s3;  // b1 of window row r + 3
  reg     [   17*8-1:0] md_ip_g2_s3;  // samples of window row r + 2, columns 2..18
  reg     [   NO*8-1:0] md_ip_g3_s3;  // samples of window row r + 3, columns 2..17

  reg     [17*3*10-1:0] md_ip_vp_nxt;
  reg     [NO*3*PW-1:0] md_ip_jp_nxt;
  integer               kv;
  always @* begin
    for (kv = 0; kv < 17; kv = kv + 1) begin
      md_ip_vp_nxt[(3*kv+0)*10 +: 10] = {2'd0, md_ip_win_q[0][(kv+2)*8 +: 8]} +
        {2'd0, md_ip_win_q[5][(kv+2)*8 +: 8]};
      md_ip_vp_nxt[(3*kv+1)*10 +: 10] = {2'd0, md_ip_win_q[1][(kv+2)*8 +: 8]} +
        {2'd0, md_ip_win_q[4][(kv+2)*8 +: 8]};
      md_ip_vp_nxt[(3*kv+2)*10 +: 10] = {2'd0, md_ip_win_q[2][(kv+2)*8 +: 8]} +
        {2'd0, md_ip_win_q[3][(kv+2)*8 +: 8]};
    end
    for (kv = 0; kv < NO; kv = kv + 1) begin
      md_ip_jp_nxt[(3*kv+0)*PW +: PW] =
        {md_ip_b1w_q[0][kv*B1W+B1W-1], md_ip_b1w_q[0][kv*B1W +: B1W]} +
        {md_ip_b1w_q[5][kv*B1W+B1W-1], md_ip_b1w_q[5][kv*B1W +: B1W]};
      md_ip_jp_nxt[(3*kv+1)*PW +: PW] =
        {md_ip_b1w_q[1][kv*B1W+B1W-1], md_ip_b1w_q[1][kv*B1W +: B1W]} +
        {md_ip_b1w_q[4][kv*B1W+B1W-1], md_ip_b1w_q[4][kv*B1W +: B1W]};
      md_ip_jp_nxt[(3*kv+2)*PW +: PW] =
        {md_ip_b1w_q[2][kv*B1W+B1W-1], md_ip_b1w_q[2][kv*B1W +: B1W]} +
        {md_ip_b1w_q[3][kv*B1W+B1W-1], md_ip_b1w_q[3][kv*B1W +: B1W]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_ip_v_s3 <= 1'b0;
    end else begin
      md_ip_v_s3 <= md_ip_go_s2;
    end
  end

  always @(posedge clk) begin
    if (md_ip_go_s2) begin
      md_ip_frac_s3 <= md_ip_frac_s2;
      md_ip_sb_s3   <= md_ip_sb_s2;
      md_ip_vp_s3   <= md_ip_vp_nxt;
      md_ip_jp_s3   <= md_ip_jp_nxt;
      md_ip_b1r2_s3 <= md_ip_b1w_q[2];
      md_ip_b1r3_s3 <= md_ip_b1w_q[3];
      md_ip_g2_s3   <= md_ip_win_q[2][2*8 +: 17*8];
      md_ip_g3_s3   <= md_ip_win_q[3][2*8 +: NO*8];
    end
  end

  // ---------------------------------------------------------------------------------------
  // s4: h1 and j1
  // ---------------------------------------------------------------------------------------
  reg                  md_ip_v_s4;
  reg     [    FW-1:0] md_ip_frac_s4;
  reg     [  SB_W-1:0] md_ip_sb_s4;
  reg     [17*B1W-1:0] md_ip_h1_s4;
  reg     [NO*J1W-1:0] md_ip_j1_s4;
  reg     [NO*B1W-1:0] md_ip_b1r2_s4;
  reg     [NO*B1W-1:0] md_ip_b1r3_s4;
  reg     [  17*8-1:0] md_ip_g2_s4;
  reg     [  NO*8-1:0] md_ip_g3_s4;

  reg     [17*B1W-1:0] md_ip_h1_nxt;
  reg     [NO*J1W-1:0] md_ip_j1_nxt;
  integer              kt;
  always @* begin
    for (kt = 0; kt < 17; kt = kt + 1) begin
      md_ip_h1_nxt[kt*B1W +: B1W] = $unsigned(
        tap3b(
          $signed(
            {{(B1W - 10) {1'b0}}, md_ip_vp_s3[(3*kt+0)*10 +: 10]}
          ),
          $signed(
            {{(B1W - 10) {1'b0}}, md_ip_vp_s3[(3*kt+1)*10 +: 10]}
          ),
          $signed(
            {{(B1W - 10) {1'b0}}, md_ip_vp_s3[(3*kt+2)*10 +: 10]})
        )
      );
    end
    for (kt = 0; kt < NO; kt = kt + 1) begin
      md_ip_j1_nxt[kt*J1W +: J1W] = $unsigned(
        tap3(
          $signed(
            {{(J1W - PW) {md_ip_jp_s3[(3*kt+0)*PW+PW-1]}}, md_ip_jp_s3[(3*kt+0)*PW +: PW]}
          ),
          $signed(
            {{(J1W - PW) {md_ip_jp_s3[(3*kt+1)*PW+PW-1]}}, md_ip_jp_s3[(3*kt+1)*PW +: PW]}
          ),
          $signed(
            {{(J1W - PW) {md_ip_jp_s3[(3*kt+2)*PW+PW-1]}}, md_ip_jp_s3[(3*kt+2)*PW +: PW]})
        )
      );
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_ip_v_s4 <= 1'b0;
    end else begin
      md_ip_v_s4 <= md_ip_v_s3;
    end
  end

  always @(posedge clk) begin
    if (md_ip_v_s3) begin
      md_ip_frac_s4 <= md_ip_frac_s3;
      md_ip_sb_s4   <= md_ip_sb_s3;
      md_ip_h1_s4   <= md_ip_h1_nxt;
      md_ip_j1_s4   <= md_ip_j1_nxt;
      md_ip_b1r2_s4 <= md_ip_b1r2_s3;
      md_ip_b1r3_s4 <= md_ip_b1r3_s3;
      md_ip_g2_s4   <= md_ip_g2_s3;
      md_ip_g3_s4   <= md_ip_g3_s3;
    end
  end

  // ---------------------------------------------------------------------------------------
  // s5: rounded half samples b (rows r and r + 1), h (columns x and x + 1), j
  // ---------------------------------------------------------------------------------------
  reg                md_ip_v_s5;
  reg     [  FW-1:0] md_ip_frac_s5;
  reg     [SB_W-1:0] md_ip_sb_s5;
  reg     [NO*8-1:0] md_ip_b0_s5;  // b at (x + 1/2, y)
  reg     [NO*8-1:0] md_ip_b1_s5;  // b at (x + 1/2, y + 1)
  reg     [17*8-1:0] md_ip_h_s5;  // h at (x + c, y + 1/2), c = 0..16
  reg     [NO*8-1:0] md_ip_j_s5;  // j at (x + 1/2, y + 1/2)
  reg     [17*8-1:0] md_ip_g2_s5;  // G row, columns x .. x + 16
  reg     [NO*8-1:0] md_ip_g3_s5;  // G row + 1

  reg     [NO*8-1:0] md_ip_b0_nxt;
  reg     [NO*8-1:0] md_ip_b1r_nxt;
  reg     [17*8-1:0] md_ip_h_nxt;
  reg     [NO*8-1:0] md_ip_j_nxt;
  integer            kr;
  always @* begin
    for (kr = 0; kr < NO; kr = kr + 1) begin
      md_ip_b0_nxt[kr*8 +: 8]  = clip_b($signed(md_ip_b1r2_s4[kr*B1W +: B1W]));
      md_ip_b1r_nxt[kr*8 +: 8] = clip_b($signed(md_ip_b1r3_s4[kr*B1W +: B1W]));
      md_ip_j_nxt[kr*8 +: 8]   = clip_j($signed(md_ip_j1_s4[kr*J1W +: J1W]));
    end
    for (kr = 0; kr < 17; kr = kr + 1) begin
      md_ip_h_nxt[kr*8 +: 8] = clip_b($signed(md_ip_h1_s4[kr*B1W +: B1W]));
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_ip_v_s5 <= 1'b0;
    end else begin
      md_ip_v_s5 <= md_ip_v_s4;
    end
  end

  always @(posedge clk) begin
    if (md_ip_v_s4) begin
      md_ip_frac_s5 <= md_ip_frac_s4;
      md_ip_sb_s5   <= md_ip_sb_s4;
      md_ip_b0_s5   <= md_ip_b0_nxt;
      md_ip_b1_s5   <= md_ip_b1r_nxt;
      md_ip_h_s5    <= md_ip_h_nxt;
      md_ip_j_s5    <= md_ip_j_nxt;
      md_ip_g2_s5   <= md_ip_g2_s4;
      md_ip_g3_s5   <= md_ip_g3_s4;
    end
  end

  // ---------------------------------------------------------------------------------------
  // s6: the position of (xFrac, yFrac) (clause 8.4.2.2.1, Table 8-12)
  // ---------------------------------------------------------------------------------------
  reg     [NO*8-1:0] md_ip_out_nxt;
  integer            kq;
  always @* begin
    for (kq = 0; kq < NO; kq = kq + 1) begin : g_pos
      reg [7:0] g;
      reg [7:0] gr;  // G at (x + 1, y)
      reg [7:0] gd;  // G at (x, y + 1)
      reg [7:0] b;
      reg [7:0] bd;  // b at (x + 1/2, y + 1)
      reg [7:0] h;
      reg [7:0] hr;  // h at (x + 1, y + 1/2)
      reg [7:0] j;
      g  = md_ip_g2_s5[kq*8 +: 8];
      gr = md_ip_g2_s5[(kq+1)*8 +: 8];
      gd = md_ip_g3_s5[kq*8 +: 8];
      b  = md_ip_b0_s5[kq*8 +: 8];
      bd = md_ip_b1_s5[kq*8 +: 8];
      h  = md_ip_h_s5[kq*8 +: 8];
      hr = md_ip_h_s5[(kq+1)*8 +: 8];
      j  = md_ip_j_s5[kq*8 +: 8];
      case (md_ip_frac_s5)
        4'b00_00: md_ip_out_nxt[kq*8 +: 8] = g;  // G
        4'b00_01: md_ip_out_nxt[kq*8 +: 8] = avg2(g, h);  // d
        4'b00_10: md_ip_out_nxt[kq*8 +: 8] = h;  // h
        4'b00_11: md_ip_out_nxt[kq*8 +: 8] = avg2(gd, h);  // n
        4'b01_00: md_ip_out_nxt[kq*8 +: 8] = avg2(g, b);  // a
        4'b01_01: md_ip_out_nxt[kq*8 +: 8] = avg2(b, h);  // e
        4'b01_10: md_ip_out_nxt[kq*8 +: 8] = avg2(h, j);  // i
        4'b01_11: md_ip_out_nxt[kq*8 +: 8] = avg2(h, bd);  // p
        4'b10_00: md_ip_out_nxt[kq*8 +: 8] = b;  // b
        4'b10_01: md_ip_out_nxt[kq*8 +: 8] = avg2(b, j);  // f
        4'b10_10: md_ip_out_nxt[kq*8 +: 8] = j;  // j
        4'b10_11: md_ip_out_nxt[kq*8 +: 8] = avg2(j, bd);  // q
        4'b11_00: md_ip_out_nxt[kq*8 +: 8] = avg2(gr, b);  // c
        4'b11_01: md_ip_out_nxt[kq*8 +: 8] = avg2(b, hr);  // g
        4'b11_10: md_ip_out_nxt[kq*8 +: 8] = avg2(j, hr);  // k
        default:  md_ip_out_nxt[kq*8 +: 8] = avg2(hr, bd);  // r
      endcase
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_ip_out_valid <= 1'b0;
    end else begin
      md_ip_out_valid <= md_ip_v_s5;
    end
  end

  always @(posedge clk) begin
    if (md_ip_v_s5) begin
      md_ip_out_data <= md_ip_out_nxt;
      md_ip_out_sb   <= md_ip_sb_s5;
    end
  end

endmodule
