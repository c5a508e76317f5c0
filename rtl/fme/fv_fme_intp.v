// fv_fme_intp: half-pel sample plane of one 8x8 block (doc/fme.rst, interpolation;
//   doc/algorithms-me.rst, half-pel interpolation).
// Function: from the 14 x 14 integer window of a block (top-left at block pixel (-3, -3)) and
//   an offset (ox, oy) in {-2, 0, 2} quarter pels, forms the 64 samples of the standard's luma
//   interpolation: G, b, h or j. Horizontal pass over 13 window rows: H = b1 (6-tap) for a half
//   ox, 32 G for ox = 0; vertical pass: V = 6-tap over H for a half oy, 32 H for oy = 0;
//   sample = Clip1((V + 512) >> 10). Each pass is a pair-sum stage and a combine stage.
// Latency: 5 cycles (i1a, i1b, i2a, i2b, i3), one block per cycle; out_valid follows
//   in_valid, the tag travels along.
// Handshakes: none (no back-pressure; the caller issues at most one block per cycle).
// Reset: rst_n clears the valid bits; datapath registers load with their stage's valid.
module fv_fme_intp #(
  parameter integer TAG_W = 8  // caller's information carried with the block
) (
  // Clock and reset
  input  wire               clk,        // clock
  input  wire               rst_n,      // reset, active low, asynchronous
  // Block in
  input  wire               in_valid,   // block offered
  input  wire [14*14*8-1:0] in_win,     // window pixel (c, r) at [8 (14 r + c) +: 8]
  input  wire [        1:0] in_ox,      // FME_HO_* code of ox
  input  wire [        1:0] in_oy,      // FME_HO_* code of oy
  input  wire [  TAG_W-1:0] in_tag,     // carried to the output
  // Plane out
  output reg                out_valid,  // plane valid
  output reg  [  8*8*8-1:0] out_plane,  // sample (x, y) at [8 (8 y + x) +: 8]
  output reg  [  TAG_W-1:0] out_tag
);

  // Half-offset codes of in_ox, in_oy (quarter-pel offset -2, 0, +2); FME_HO_M is every code
  // that is neither of the other two
  localparam [1:0] FME_HO_Z = 2'd1;  // 0: integer
  localparam [1:0] FME_HO_P = 2'd2;  // +2: half sample right of / below; 0 (-2): left / above
  localparam integer WN = 14;  // window side
  localparam integer HR = 13;  // rows of the horizontal pass
  localparam integer PW1 = 10;  // pixel pair sum (unsigned)
  localparam integer HW = 15;  // H (signed)
  localparam integer PW2 = 16;  // H pair sum (signed)
  localparam integer VW = 20;  // V (signed)

  generate
    if (TAG_W < 1) begin : g_bad_tag
      initial $fatal(1, "fv_fme_intp: TAG_W must be at least 1");
    end
  endgenerate

  // ---------------------------------------------------------------------------------------------
  // Stage valid bits and flags
  // ---------------------------------------------------------------------------------------------
  reg             a1_valid;
  reg             b1_valid;
  reg             a2_valid;
  reg             b2_valid;
  reg             a1_hx;  // horizontal half
  reg             a1_hy;  // vertical half
  reg             b1_hy;
  reg             a2_hy;
  reg [TAG_W-1:0] a1_tag;
  reg [TAG_W-1:0] b1_tag;
  reg [TAG_W-1:0] a2_tag;
  reg [TAG_W-1:0] b2_tag;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a1_valid  <= 1'b0;
      b1_valid  <= 1'b0;
      a2_valid  <= 1'b0;
      b2_valid  <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      a1_valid  <= in_valid;
      b1_valid  <= a1_valid;
      a2_valid  <= b1_valid;
      b2_valid  <= a2_valid;
      out_valid <= b2_valid;
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      a1_hx  <= (in_ox != FME_HO_Z);
      a1_hy  <= (in_oy != FME_HO_Z);
      a1_tag <= in_tag;
    end
    if (a1_valid) begin
      b1_hy  <= a1_hy;
      b1_tag <= a1_tag;
    end
    if (b1_valid) begin
      a2_hy  <= b1_hy;
      a2_tag <= b1_tag;
    end
    if (a2_valid) begin
      b2_tag <= a2_tag;
    end
    if (b2_valid) begin
      out_tag <= b2_tag;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Horizontal pass: rows ry .. ry + 12 (ry = 1 for oy = +2), taps from column cx + x
  // (cx = 1 for ox = +2); i1a pair sums, i1b H
  // ---------------------------------------------------------------------------------------------
  wire                in_cx = (in_ox == FME_HO_P);
  wire                in_ry = (in_oy == FME_HO_P);
  wire [HR*8*PW1-1:0] a1_ej_d;
  wire [HR*8*PW1-1:0] a1_fi_d;
  wire [HR*8*PW1-1:0] a1_gh_d;
  wire [  HR*8*8-1:0] a1_g_d;
  reg  [HR*8*PW1-1:0] a1_ej;  // e + j
  reg  [HR*8*PW1-1:0] a1_fi;  // f + i
  reg  [HR*8*PW1-1:0] a1_gh;  // g + h
  reg  [  HR*8*8-1:0] a1_g;  // integer sample G
  wire [ HR*8*HW-1:0] b1_h_d;
  reg  [ HR*8*HW-1:0] b1_h;

  genvar gr;
  genvar gx;
  genvar gt;
  generate
    for (gr = 0; gr < HR; gr = gr + 1) begin : g_hrow
      // window row ry + r
      wire [WN*8-1:0] row = in_ry ? in_win[8*WN*(gr+1)+:8*WN] : in_win[8*WN*gr+:8*WN];
      for (gx = 0; gx < 8; gx = gx + 1) begin : g_hcol
        wire [6*8-1:0] tap;
        for (gt = 0; gt < 6; gt = gt + 1) begin : g_tap
          assign tap[8*gt+:8] = in_cx ? row[8*(gx+1+gt)+:8] : row[8*(gx+gt)+:8];
        end
        localparam integer E = 8 * gr + gx;
        assign a1_ej_d[PW1*E+:PW1] = {2'b00, tap[0+:8]} + {2'b00, tap[40+:8]};
        assign a1_fi_d[PW1*E+:PW1] = {2'b00, tap[8+:8]} + {2'b00, tap[32+:8]};
        assign a1_gh_d[PW1*E+:PW1] = {2'b00, tap[16+:8]} + {2'b00, tap[24+:8]};
        assign a1_g_d[8*E+:8]      = row[8*(gx+3)+:8];
        // b1 = (e + j) - 5 (f + i) + 20 (g + h), exact in 15 bits signed
        wire signed [HW-1:0] ej = $signed({5'b00000, a1_ej[PW1*E+:PW1]});
        wire signed [HW-1:0] fi = $signed({5'b00000, a1_fi[PW1*E+:PW1]});
        wire signed [HW-1:0] gh = $signed({5'b00000, a1_gh[PW1*E+:PW1]});
        wire signed [HW-1:0] b1v = ej - ((fi <<< 2) + fi) + ((gh <<< 4) + (gh <<< 2));
        wire        [HW-1:0] g32 = {2'b00, a1_g[8*E+:8], 5'b00000};
        assign b1_h_d[HW*E+:HW] = a1_hx ? $unsigned(b1v) : g32;
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (in_valid) begin
      a1_ej <= a1_ej_d;
      a1_fi <= a1_fi_d;
      a1_gh <= a1_gh_d;
      a1_g  <= a1_g_d;
    end
    if (a1_valid) begin
      b1_h <= b1_h_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Vertical pass over H rows y .. y + 5; i2a pair sums, i2b V
  // ---------------------------------------------------------------------------------------------
  wire [64*PW2-1:0] a2_ej_d;
  wire [64*PW2-1:0] a2_fi_d;
  wire [64*PW2-1:0] a2_gh_d;
  wire [ 64*HW-1:0] a2_c_d;
  reg  [64*PW2-1:0] a2_ej;
  reg  [64*PW2-1:0] a2_fi;
  reg  [64*PW2-1:0] a2_gh;
  reg  [ 64*HW-1:0] a2_c;  // H of row y + 3 (the integer row)
  wire [ 64*VW-1:0] b2_v_d;
  reg  [ 64*VW-1:0] b2_v;

  genvar gy;
  genvar gv;
  generate
    for (gy = 0; gy < 8; gy = gy + 1) begin : g_vrow
      for (gv = 0; gv < 8; gv = gv + 1) begin : g_vcol
        localparam integer E = 8 * gy + gv;
        wire signed [PW2-1:0] h0 = $signed({b1_h[HW*(8*gy+gv)+HW-1], b1_h[HW*(8*gy+gv)+:HW]});
        wire signed [PW2-1:0] h1 = $signed(
          {b1_h[HW*(8*(gy+1)+gv)+HW-1], b1_h[HW*(8*(gy+1)+gv)+:HW]}
        );
        wire signed [PW2-1:0] h2 = $signed(
          {b1_h[HW*(8*(gy+2)+gv)+HW-1], b1_h[HW*(8*(gy+2)+gv)+:HW]}
        );
        wire signed [PW2-1:0] h3 = $signed(
          {b1_h[HW*(8*(gy+3)+gv)+HW-1], b1_h[HW*(8*(gy+3)+gv)+:HW]}
        );
        wire signed [PW2-1:0] h4 = $signed(
          {b1_h[HW*(8*(gy+4)+gv)+HW-1], b1_h[HW*(8*(gy+4)+gv)+:HW]}
        );
        wire signed [PW2-1:0] h5 = $signed(
          {b1_h[HW*(8*(gy+5)+gv)+HW-1], b1_h[HW*(8*(gy+5)+gv)+:HW]}
        );
        wire signed [PW2-1:0] s_ej = h0 + h5;
        wire signed [PW2-1:0] s_fi = h1 + h4;
        wire signed [PW2-1:0] s_gh = h2 + h3;
        assign a2_ej_d[PW2*E+:PW2] = $unsigned(s_ej);
        assign a2_fi_d[PW2*E+:PW2] = $unsigned(s_fi);
        assign a2_gh_d[PW2*E+:PW2] = $unsigned(s_gh);
        assign a2_c_d[HW*E+:HW]    = b1_h[HW*(8*(gy+3)+gv)+:HW];
        // j1 = (e + j) - 5 (f + i) + 20 (g + h), exact in 20 bits signed
        wire signed [VW-1:0] ej = $signed({{(VW - PW2) {a2_ej[PW2*E+PW2-1]}}, a2_ej[PW2*E+:PW2]});
        wire signed [VW-1:0] fi = $signed({{(VW - PW2) {a2_fi[PW2*E+PW2-1]}}, a2_fi[PW2*E+:PW2]});
        wire signed [VW-1:0] gh = $signed({{(VW - PW2) {a2_gh[PW2*E+PW2-1]}}, a2_gh[PW2*E+:PW2]});
        wire signed [VW-1:0] j1v = ej - ((fi <<< 2) + fi) + ((gh <<< 4) + (gh <<< 2));
        wire        [VW-1:0] c32 = {a2_c[HW*E+:HW], 5'b00000};
        assign b2_v_d[VW*E+:VW] = a2_hy ? $unsigned(j1v) : c32;
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (b1_valid) begin
      a2_ej <= a2_ej_d;
      a2_fi <= a2_fi_d;
      a2_gh <= a2_gh_d;
      a2_c  <= a2_c_d;
    end
    if (a2_valid) begin
      b2_v <= b2_v_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // i3: (V + 512) >> 10 and Clip1 (V + 512 lies in -203,488 .. 434,012: bit 19 is the sign,
  // bit 18 set means 256 or more)
  // ---------------------------------------------------------------------------------------------
  localparam [VW-1:0] RND = 20'd512;
  wire [64*8-1:0] o_s_d;
  genvar gk;
  generate
    for (gk = 0; gk < 64; gk = gk + 1) begin : g_clip
      wire [VW-1:0] r = b2_v[VW*gk+:VW] + RND;
      assign o_s_d[8*gk+:8] = r[VW-1] ? 8'd0 : (r[VW-2] ? 8'd255 : r[17:10]);
    end
  endgenerate

  always @(posedge clk) begin
    if (b2_valid) begin
      out_plane <= o_s_d;
    end
  end

endmodule
