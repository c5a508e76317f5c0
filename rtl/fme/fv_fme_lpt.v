// fv_fme_lpt: LPT-DCT of one 8x8 residual block (doc/fme.rst, LPT-DCT pipeline;
//   doc/algorithms-me.rst, LPT-DCT).
// Function: r = Cur - plane (9 bits signed); rows T1[y][k] = (sum_x Ck[x] r[y][x] + 4) >> 3 and
//   columns F[l][k] = (sum_y Cl[y] T1[y][k] + 4) >> 3 for k, l = 0 .. 3, with C0 .. C3 the first
//   four basis rows of the standard's 8x8 integer transform scaled by 8. Each pass uses the
//   even/odd symmetry of the basis (C0, C2 mirror, C1, C3 mirror with the opposite sign): a
//   butterfly stage (sums, differences of mirrored elements), a stage of constant products
//   and a stage of four-term sums with the rounding shift.
// Latency: 7 cycles (l1 residual, l2 .. l4 rows, l5 .. l7 columns), one block per cycle;
//   out_valid follows in_valid, the tag travels along.
// Handshakes: none (no back-pressure). Reset: rst_n clears the valid bits; datapath registers
//   load with their stage's valid.
module fv_fme_lpt #(
  parameter integer TAG_W = 8  // caller's information carried with the block
) (
  // Clock and reset
  input  wire             clk,        // clock
  input  wire             rst_n,      // reset, active low, asynchronous
  // Block in
  input  wire             in_valid,   // block offered
  input  wire [8*8*8-1:0] in_cur,     // current pixel (x, y) at [8 (8 y + x) +: 8]
  input  wire [8*8*8-1:0] in_plane,   // prediction sample (x, y), same layout
  input  wire [TAG_W-1:0] in_tag,     // carried to the output
  // Coefficients out
  output reg              out_valid,  // coefficients valid
  output reg  [16*15-1:0] out_coef,   // F[l][k] at [15 (4 l + k) +: 15], signed
  output reg  [TAG_W-1:0] out_tag
);

  localparam integer RW = 9;  // residual
  localparam integer SW = 20;  // butterflies, products and sums (exact in 20 bits signed)
  localparam integer TW = 13;  // T1
  localparam integer FW = 15;  // F

  generate
    if (TAG_W < 1) begin : g_bad_tag
      initial $fatal(1, "fv_fme_lpt: TAG_W must be at least 1");
    end
  endgenerate

  // Basis element Ck[x] for x = 0 .. 3
  function integer basis;
    input integer k;
    input integer x;
    begin
      case (4 * k + x)
        0, 1, 2, 3: basis = 8;
        4:          basis = 12;
        5:          basis = 10;
        6:          basis = 6;
        7:          basis = 3;
        8:          basis = 8;
        9:          basis = 4;
        10:         basis = -4;
        11:         basis = -8;
        12:         basis = 10;
        13:         basis = -3;
        14:         basis = -12;
        default:    basis = -6;
      endcase
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Valid bits and tag
  // ---------------------------------------------------------------------------------------------
  reg [      6:1] lp_valid;  // stage l1 .. l6 valid (l7 is out_valid)
  reg [TAG_W-1:0] lp_tag                                              [1:6];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lp_valid  <= 6'd0;
      out_valid <= 1'b0;
    end else begin
      lp_valid  <= {lp_valid[5:1], in_valid};
      out_valid <= lp_valid[6];
    end
  end

  integer kv;
  always @(posedge clk) begin
    if (in_valid) begin
      lp_tag[1] <= in_tag;
    end
    for (kv = 2; kv <= 6; kv = kv + 1) begin
      if (lp_valid[kv-1]) begin
        lp_tag[kv] <= lp_tag[kv-1];
      end
    end
    if (lp_valid[6]) begin
      out_tag <= lp_tag[6];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // l1: residual
  // ---------------------------------------------------------------------------------------------
  wire [64*RW-1:0] l1_r_d;
  reg  [64*RW-1:0] l1_r;
  genvar g1;
  generate
    for (g1 = 0; g1 < 64; g1 = g1 + 1) begin : g_res
      assign l1_r_d[RW*g1+:RW] = {1'b0, in_cur[8*g1+:8]} - {1'b0, in_plane[8*g1+:8]};
    end
  endgenerate

  // ---------------------------------------------------------------------------------------------
  // Rows. l2: e[y][x] = r[y][x] + r[y][7 - x], o[y][x] = r[y][x] - r[y][7 - x], x = 0 .. 3;
  // l3: products Ck[x] (e or o)[y][x]; l4: T1[y][k] = (sum of the four + 4) >> 3
  // ---------------------------------------------------------------------------------------------
  wire [ 32*SW-1:0] l2_e_d;
  wire [ 32*SW-1:0] l2_o_d;
  reg  [ 32*SW-1:0] l2_e;
  reg  [ 32*SW-1:0] l2_o;
  wire [128*SW-1:0] l3_p_d;  // product (y, k, x) at element 16 y + 4 k + x
  reg  [128*SW-1:0] l3_p;
  wire [ 32*TW-1:0] l4_t_d;  // T1[y][k] at element 4 y + k
  reg  [ 32*TW-1:0] l4_t;

  genvar gy;
  genvar gk;
  genvar gx;
  generate
    for (gy = 0; gy < 8; gy = gy + 1) begin : g_row
      for (gx = 0; gx < 4; gx = gx + 1) begin : g_bfly
        wire signed [SW-1:0] a = $signed(
          {{(SW - RW) {l1_r[RW*(8*gy+gx)+RW-1]}}, l1_r[RW*(8*gy+gx)+:RW]}
        );
        wire signed [SW-1:0] b = $signed(
          {{(SW - RW) {l1_r[RW*(8*gy+7-gx)+RW-1]}}, l1_r[RW*(8*gy+7-gx)+:RW]}
        );
        wire signed [SW-1:0] s = a + b;
        wire signed [SW-1:0] d = a - b;
        assign l2_e_d[SW*(4*gy+gx)+:SW] = $unsigned(s);
        assign l2_o_d[SW*(4*gy+gx)+:SW] = $unsigned(d);
      end
      for (gk = 0; gk < 4; gk = gk + 1) begin : g_coef
        for (gx = 0; gx < 4; gx = gx + 1) begin : g_prod
          localparam integer CI = basis(gk, gx);
          localparam signed [SW-1:0] C = $signed(CI[SW-1:0]);
          wire signed [SW-1:0] v = (gk == 0 || gk == 2) ? $signed(
            l2_e[SW*(4*gy+gx)+:SW]
          ) : $signed(
            l2_o[SW*(4*gy+gx)+:SW]
          );
          wire signed [SW-1:0] p = v * C;
          assign l3_p_d[SW*(16*gy+4*gk+gx)+:SW] = $unsigned(p);
        end
        wire signed [SW-1:0] p0 = $signed(l3_p[SW*(16*gy+4*gk)+:SW]);
        wire signed [SW-1:0] p1 = $signed(l3_p[SW*(16*gy+4*gk+1)+:SW]);
        wire signed [SW-1:0] p2 = $signed(l3_p[SW*(16*gy+4*gk+2)+:SW]);
        wire signed [SW-1:0] p3 = $signed(l3_p[SW*(16*gy+4*gk+3)+:SW]);
        wire signed [SW-1:0] sum = p0 + p1 + p2 + p3 + 20'sd4;
        assign l4_t_d[TW*(4*gy+gk)+:TW] = sum[TW+2:3];
        // the sum's range fits T1 after the shift; the sign bits above and the fraction drop
        wire sum_unused = ^{sum[SW-1:TW+3], sum[2:0]};
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------------------------
  // Columns. l5: butterflies over y; l6: products Cl[y] (e or o)[y][k]; l7: F[l][k]
  // ---------------------------------------------------------------------------------------------
  wire [16*SW-1:0] l5_e_d;  // element 4 y + k, y = 0 .. 3
  wire [16*SW-1:0] l5_o_d;
  reg  [16*SW-1:0] l5_e;
  reg  [16*SW-1:0] l5_o;
  wire [64*SW-1:0] l6_p_d;  // product (l, k, y) at element 16 l + 4 k + y
  reg  [64*SW-1:0] l6_p;
  wire [16*FW-1:0] l7_f_d;

  genvar gl;
  generate
    for (gy = 0; gy < 4; gy = gy + 1) begin : g_cbf_y
      for (gk = 0; gk < 4; gk = gk + 1) begin : g_cbf_k
        wire signed [SW-1:0] a = $signed(
          {{(SW - TW) {l4_t[TW*(4*gy+gk)+TW-1]}}, l4_t[TW*(4*gy+gk)+:TW]}
        );
        wire signed [SW-1:0] b = $signed(
          {{(SW - TW) {l4_t[TW*(4*(7-gy)+gk)+TW-1]}}, l4_t[TW*(4*(7-gy)+gk)+:TW]}
        );
        wire signed [SW-1:0] s = a + b;
        wire signed [SW-1:0] d = a - b;
        assign l5_e_d[SW*(4*gy+gk)+:SW] = $unsigned(s);
        assign l5_o_d[SW*(4*gy+gk)+:SW] = $unsigned(d);
      end
    end
    for (gl = 0; gl < 4; gl = gl + 1) begin : g_col
      for (gk = 0; gk < 4; gk = gk + 1) begin : g_coef
        for (gy = 0; gy < 4; gy = gy + 1) begin : g_prod
          localparam integer CI = basis(gl, gy);
          localparam signed [SW-1:0] C = $signed(CI[SW-1:0]);
          wire signed [SW-1:0] v = (gl == 0 || gl == 2) ? $signed(
            l5_e[SW*(4*gy+gk)+:SW]
          ) : $signed(
            l5_o[SW*(4*gy+gk)+:SW]
          );
          wire signed [SW-1:0] p = v * C;
          assign l6_p_d[SW*(16*gl+4*gk+gy)+:SW] = $unsigned(p);
        end
        wire signed [SW-1:0] p0 = $signed(l6_p[SW*(16*gl+4*gk)+:SW]);
        wire signed [SW-1:0] p1 = $signed(l6_p[SW*(16*gl+4*gk+1)+:SW]);
        wire signed [SW-1:0] p2 = $signed(l6_p[SW*(16*gl+4*gk+2)+:SW]);
        wire signed [SW-1:0] p3 = $signed(l6_p[SW*(16*gl+4*gk+3)+:SW]);
        wire signed [SW-1:0] sum = p0 + p1 + p2 + p3 + 20'sd4;
        assign l7_f_d[FW*(4*gl+gk)+:FW] = sum[FW+2:3];
        wire sum_unused = ^{sum[SW-1:FW+3], sum[2:0]};
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------------------------
  // Stage registers
  // ---------------------------------------------------------------------------------------------
  always @(posedge clk) begin
    if (in_valid) begin
      l1_r <= l1_r_d;
    end
    if (lp_valid[1]) begin
      l2_e <= l2_e_d;
      l2_o <= l2_o_d;
    end
    if (lp_valid[2]) begin
      l3_p <= l3_p_d;
    end
    if (lp_valid[3]) begin
      l4_t <= l4_t_d;
    end
    if (lp_valid[4]) begin
      l5_e <= l5_e_d;
      l5_o <= l5_o_d;
    end
    if (lp_valid[5]) begin
      l6_p <= l6_p_d;
    end
    if (lp_valid[6]) begin
      out_coef <= l7_f_d;
    end
  end

endmodule
