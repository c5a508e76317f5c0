// fv_fme_dir: direction of the fractional pattern for one partition and list (doc/fme.rst,
//   direction; doc/algorithms-me.rst, corner costs and direction, the 12 candidates).
// Function: from the eight kept neighbor costs (FV_NC_* order) forms the corner sums
//   CS = C(ex, ey) + C(ex, 0) + C(0, ey) and flags CU (a cost equal to FV_COST_MAX is
//   unavailable), the corner keys {CU, CS, index}, D1 (lowest key), D2 (lower key of the two
//   corners adjacent to D1), the main axis, s and t, and the twelve quarter-pel offsets:
//   T0 .. T4 = (0, 0) (0, 2t) (2s, -2t) (2s, 0) (2s, 2t) and Q0 .. Q6 = (0, t) (s, 0) (s, 2t)
//   (2s, t) (2s, -t) (s, t) (s, -t), coordinates exchanged for main axis y. The Q source pairs
//   are the fixed T index pairs (0, 1) (0, 3) (1, 4) (3, 4) (3, 2) (3, 1) (0, 2).
// Latency: 3 cycles (d1 corner sums, d2 keys and D1, d3 D2 and offsets); one job per cycle;
//   out_valid follows in_valid, the tag travels along.
// Handshakes: none (no back-pressure). Reset: rst_n clears the valid bits; datapath registers
//   load with their stage's valid.
module fv_fme_dir #(
  parameter integer TAG_W = 8  // caller's information carried with the job
) (
  // Clock and reset
  input  wire             clk,         // clock
  input  wire             rst_n,       // reset, active low, asynchronous
  // Job in
  input  wire             in_valid,    // job offered
  input  wire [ 8*20-1:0] in_nc,       // neighbor cost n (FV_NC_* order) at [20 n +: 20]
  input  wire [TAG_W-1:0] in_tag,      // carried to the output
  // Direction out
  output reg              out_valid,   // direction valid
  output reg  [      1:0] out_d1,      // D1 corner index (0 (-1,-1), 1 (+1,-1), 2 (-1,+1), 3)
  output reg  [      1:0] out_d2,      // D2 corner index
  output reg              out_axis_y,  // main axis y (0: x)
  output reg  [ 12*6-1:0] out_ofs,     // offset c (T0 .. T4, Q0 .. Q6): x at [6 c +: 3], y at
                                       // [6 c + 3 +: 3], signed quarter pels
  output reg  [TAG_W-1:0] out_tag
);

  localparam integer CW = 20;  // cost
  localparam integer SW = 22;  // corner sum
  localparam integer KW = SW + 3;  // corner key {CU, CS, index}
  localparam [CW-1:0] COST_MAX = {CW{1'b1}};  // FV_COST_MAX: unavailable neighbor
  // FV_NC_* positions
  localparam integer NC_MM = 0;
  localparam integer NC_ZM = 1;
  localparam integer NC_PM = 2;
  localparam integer NC_MZ = 3;
  localparam integer NC_PZ = 4;
  localparam integer NC_MP = 5;
  localparam integer NC_ZP = 6;
  localparam integer NC_PP = 7;

  generate
    if (TAG_W < 1) begin : g_bad_tag
      initial $fatal(1, "fv_fme_dir: TAG_W must be at least 1");
    end
  endgenerate

  // ---------------------------------------------------------------------------------------------
  // d1: corner sums and unavailable flags; corner i: ex = +1 when i bit 0, ey = +1 when i bit 1
  // ---------------------------------------------------------------------------------------------
  wire [   CW-1:0] nc_mm = in_nc[CW*NC_MM+:CW];
  wire [   CW-1:0] nc_zm = in_nc[CW*NC_ZM+:CW];
  wire [   CW-1:0] nc_pm = in_nc[CW*NC_PM+:CW];
  wire [   CW-1:0] nc_mz = in_nc[CW*NC_MZ+:CW];
  wire [   CW-1:0] nc_pz = in_nc[CW*NC_PZ+:CW];
  wire [   CW-1:0] nc_mp = in_nc[CW*NC_MP+:CW];
  wire [   CW-1:0] nc_zp = in_nc[CW*NC_ZP+:CW];
  wire [   CW-1:0] nc_pp = in_nc[CW*NC_PP+:CW];
  // corner, its x neighbor C(ex, 0), its y neighbor C(0, ey)
  wire [ 4*CW-1:0] cn_c = {nc_pp, nc_mp, nc_pm, nc_mm};
  wire [ 4*CW-1:0] cn_x = {nc_pz, nc_mz, nc_pz, nc_mz};
  wire [ 4*CW-1:0] cn_y = {nc_zp, nc_zp, nc_zm, nc_zm};

  wire [ 4*SW-1:0] d1_cs_d;
  wire [      3:0] d1_cu_d;
  reg  [ 4*SW-1:0] d1_cs;
  reg  [      3:0] d1_cu;
  reg              d1_valid;
  reg  [TAG_W-1:0] d1_tag;

  genvar gi;
  generate
    for (gi = 0; gi < 4; gi = gi + 1) begin : g_corner
      wire [CW-1:0] c = cn_c[CW*gi+:CW];
      wire [CW-1:0] x = cn_x[CW*gi+:CW];
      wire [CW-1:0] y = cn_y[CW*gi+:CW];
      assign d1_cs_d[SW*gi+:SW] = {2'b00, c} + {2'b00, x} + {2'b00, y};
      assign d1_cu_d[gi]        = (c == COST_MAX) || (x == COST_MAX) || (y == COST_MAX);
    end
  endgenerate

  // ---------------------------------------------------------------------------------------------
  // d2: keys, D1 = the corner whose key is below the other three
  // ---------------------------------------------------------------------------------------------
  wire [4*KW-1:0] d2_key_d;
  wire [     3:0] d2_low;  // corner i has the lowest key
  generate
    for (gi = 0; gi < 4; gi = gi + 1) begin : g_key
      wire [1:0] idx = gi;
      assign d2_key_d[KW*gi+:KW] = {d1_cu[gi], d1_cs[SW*gi+:SW], idx};
    end
    for (gi = 0; gi < 4; gi = gi + 1) begin : g_low
      wire [3:0] below;
      genvar gj;
      for (gj = 0; gj < 4; gj = gj + 1) begin : g_cmp
        if (gj == gi) begin : g_self
          assign below[gj] = 1'b1;
        end else begin : g_other
          assign below[gj] = d2_key_d[KW*gi+:KW] < d2_key_d[KW*gj+:KW];
        end
      end
      assign d2_low[gi] = &below;
    end
  endgenerate
  // one-hot to index (the keys differ in their index field, so exactly one bit is set)
  wire [      1:0] d2_d1_d = {d2_low[3] | d2_low[2], d2_low[3] | d2_low[1]};
  wire             d2_unused = d2_low[0];  // corner 0 is the remaining case of the encoding

  reg  [ 4*KW-1:0] d2_key;
  reg  [      1:0] d2_d1;
  reg              d2_valid;
  reg  [TAG_W-1:0] d2_tag;

  // ---------------------------------------------------------------------------------------------
  // d3: D2 (adjacent corners D1 ^ 1, differing in the x sign, and D1 ^ 2, in the y sign), axis,
  // s, t and the offsets
  // ---------------------------------------------------------------------------------------------
  wire [      1:0] d3_ax = d2_d1 ^ 2'b01;  // shares D1's y sign
  wire [      1:0] d3_ay = d2_d1 ^ 2'b10;  // shares D1's x sign
  reg  [   KW-1:0] d3_kx;
  reg  [   KW-1:0] d3_ky;
  always @(*) begin
    case (d2_d1)
      2'd0: begin
        d3_kx = d2_key[KW*1+:KW];
        d3_ky = d2_key[KW*2+:KW];
      end
      2'd1: begin
        d3_kx = d2_key[KW*0+:KW];
        d3_ky = d2_key[KW*3+:KW];
      end
      2'd2: begin
        d3_kx = d2_key[KW*3+:KW];
        d3_ky = d2_key[KW*0+:KW];
      end
      default: begin
        d3_kx = d2_key[KW*2+:KW];
        d3_ky = d2_key[KW*1+:KW];
      end
    endcase
  end
  wire [1:0] d3_d2 = (d3_kx < d3_ky) ? d3_ax : d3_ay;
  // D2 sharing D1's x sign (D2 = D1 ^ 2) gives main axis x
  wire       d3_axis_y = (d3_d2 == d3_ax);
  wire       d1_xneg = !d2_d1[0];  // D1.x = -1
  wire       d1_yneg = !d2_d1[1];  // D1.y = -1
  wire       d3_sneg = d3_axis_y ? d1_yneg : d1_xneg;  // s = -1
  wire       d3_tneg = d3_axis_y ? d1_xneg : d1_yneg;  // t = -1
  localparam [2:0] OF_0 = 3'd0;
  localparam [2:0] OF_P1 = 3'd1;
  localparam [2:0] OF_P2 = 3'd2;
  localparam [2:0] OF_M1 = 3'b111;
  localparam [2:0] OF_M2 = 3'b110;
  wire [     2:0] s1 = d3_sneg ? OF_M1 : OF_P1;
  wire [     2:0] s2 = d3_sneg ? OF_M2 : OF_P2;
  wire [     2:0] t1 = d3_tneg ? OF_M1 : OF_P1;
  wire [     2:0] t2 = d3_tneg ? OF_M2 : OF_P2;
  wire [     2:0] mt1 = d3_tneg ? OF_P1 : OF_M1;  // -t
  wire [     2:0] mt2 = d3_tneg ? OF_P2 : OF_M2;  // -2t
  // (main-axis offset, cross offset) of T0 .. T4, Q0 .. Q6
  wire [12*3-1:0] of_a = {s1, s1, s2, s2, s1, s1, OF_0, s2, s2, s2, OF_0, OF_0};
  wire [12*3-1:0] of_b = {mt1, t1, mt1, t1, t2, OF_0, t1, t2, OF_0, mt2, t2, OF_0};
  wire [12*6-1:0] d3_ofs_d;
  genvar gc;
  generate
    for (gc = 0; gc < 12; gc = gc + 1) begin : g_ofs
      wire [2:0] a = of_a[3*gc+:3];
      wire [2:0] b = of_b[3*gc+:3];
      assign d3_ofs_d[6*gc+:6] = d3_axis_y ? {a, b} : {b, a};
    end
  endgenerate

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d1_valid  <= 1'b0;
      d2_valid  <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      d1_valid  <= in_valid;
      d2_valid  <= d1_valid;
      out_valid <= d2_valid;
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      d1_cs  <= d1_cs_d;
      d1_cu  <= d1_cu_d;
      d1_tag <= in_tag;
    end
    if (d1_valid) begin
      d2_key <= d2_key_d;
      d2_d1  <= d2_d1_d;
      d2_tag <= d1_tag;
    end
    if (d2_valid) begin
      out_d1     <= d2_d1;
      out_d2     <= d3_d2;
      out_axis_y <= d3_axis_y;
      out_ofs    <= d3_ofs_d;
      out_tag    <= d2_tag;
    end
  end

endmodule
