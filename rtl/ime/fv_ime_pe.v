// fv_ime_pe: coarse-search processing element: cost and ordering key of one candidate per cycle.
// Function: takes the 4x4 reference block of its candidate from the shift array's after-step view
//   (candidate (u, v) reads pixel (u + c, v + r) at row v + r, tap 6 - 2r + c; the PE selects
//   among the at most three rows v it serves, v = PIDX mod NPE), forms SAD6 of the 16 absolute
//   differences with the current MB's subsampled block, the MV cost LR(QP, R) against the list's
//   16x16 predictor and the key {cost, |mvd.x| + |mvd.y|, mv.y, mv.x} of doc/algorithms-me.rst
//   (coarse search, MV cost, MV order and tie-breaks); mv = 16 (g + (u, v)) is compared through
//   its grid value, which orders the same way. The rate uses R = 2 (1 + ex + ey), with
//   e = 0 for a zero component and msb(|d|) + 1 otherwise, so LR = (LAMBDA (1 + ex + ey) + 4) >> 3.
// Pipeline (registers after each stage, one 32-bit add or less per stage):
//   s1 pixel select and |cur - ref|, candidate MV and list registered; s2 4-pixel partial sums,
//   mvd; s3 SAD6, |mvd|; s4 exponents, 1 + ex + ey, distance; s5 LAMBDA product and rounding
//   shift; s6 cost with saturation, key.
// Latency: PE_LAT = 6 cycles from the evaluation cycle to key_out. Throughput: one candidate per
//   cycle. An inactive slot produces the all-ones key.
// Handshakes: none (ev_act marks the evaluation cycle). Reset: rst_n clears the stage valids;
//   datapath registers load when their stage is valid.
module fv_ime_pe #(
  parameter integer NPE  = 16,  // candidates per cycle
  parameter integer SY   = 16,  // P vertical range, grid units (array rows 0 .. 2 SY + 3)
  parameter integer PIDX = 0,   // index of this PE
  parameter integer GW   = 10,  // grid MV component width, signed
  parameter integer KW   = 57   // key width: 1 + 20 + 16 + 2 GW
) (
  // Clock and reset
  input  wire                     clk,      // clock
  input  wire                     rst_n,    // reset, active low, asynchronous
  // Candidate of the evaluation cycle (scan controller registers)
  input  wire                     ev_act,   // this PE evaluates a candidate
  input  wire [              1:0] ev_idx,   // which of the PE's rows v = base + NPE idx - SY
  input  wire [           GW-1:0] ev_gu,    // candidate grid MV x, g.x + u, signed
  input  wire [           GW-1:0] ev_gv,    // candidate grid MV y, g.y + v, signed
  input  wire                     ev_list,  // list of the candidate
  // Per-MB operands
  input  wire [             55:0] pmv,      // 16x16 predictors, list l at [28 l +: 28], qpel
  input  wire [             10:0] lambda,   // LAMBDA[QP]
  input  wire [             95:0] cur,      // current MB, subsampled, pixel (c, r) at 4r + c
  // Shift array after-step view: row i tap k at bits [6 (10 i + k) +: 6]
  input  wire [(2*SY+4)*10*6-1:0] view,
  // Result
  output wire [           KW-1:0] key_out   // ordering key, all ones when inactive
);

  localparam integer NR = 2 * SY + 4;  // array rows
  localparam integer BASE = (PIDX + SY) % NPE;  // array row of the lowest v served
  localparam integer NOPT = (2 * SY - BASE) / NPE + 1;  // rows v served (at most three)
  localparam integer CW = 20;  // cost width (FV_COST_W)
  localparam integer DW = 16;  // distance width
  localparam [CW-1:0] COST_MAX = {CW{1'b1}};

  // Elaboration-time checks
  generate
    if (NOPT < 1 || NOPT > 4 || KW != 1 + CW + DW + 2 * GW || GW + 4 != 14) begin : g_bad_par
      $error("fv_ime_pe: inconsistent parameters");
      fv_ime_illegal_parameter u_stop ();
    end
  endgenerate

  // ---------------------------------------------------------------------------------------------
  // Stage 1: reference block selection, absolute differences, MV difference.
  // ---------------------------------------------------------------------------------------------
  wire [NOPT*96-1:0] pe_opt_s0;  // 4x4 block of each row choice
  genvar o, r, c;
  generate
    for (o = 0; o < NOPT; o = o + 1) begin : g_opt
      for (r = 0; r < 4; r = r + 1) begin : g_row
        for (c = 0; c < 4; c = c + 1) begin : g_col
          assign pe_opt_s0[o*96+(4*r+c)*6+:6] = view[((BASE+NPE*o+r)*10+6-2*r+c)*6+:6];
        end
      end
    end
  endgenerate

  reg     [95:0] pe_ref_s0;  // selected reference block
  integer        oi;
  always @(*) begin
    pe_ref_s0 = pe_opt_s0[0+:96];
    for (oi = 1; oi < NOPT; oi = oi + 1) begin
      if (ev_idx == oi[1:0]) pe_ref_s0 = pe_opt_s0[oi*96+:96];
    end
  end

  wire [95:0] pe_ad_s0;  // |cur - ref| per pixel
  genvar q;
  generate
    for (q = 0; q < 16; q = q + 1) begin : g_ad
      wire [6:0] dif = {1'b0, cur[q*6+:6]} - {1'b0, pe_ref_s0[q*6+:6]};
      assign pe_ad_s0[q*6+:6] = dif[6] ? (~dif[5:0] + 6'd1) : dif[5:0];
    end
  endgenerate

  // ---------------------------------------------------------------------------------------------
  // Stage 2: partial sums of four differences; mvd = 16 (g + (u, v)) - pmv (15 bits signed).
  // ---------------------------------------------------------------------------------------------
  reg           pe_v_s1;
  reg  [  95:0] pe_ad_s1;
  reg  [GW-1:0] pe_gu_s1;
  reg  [GW-1:0] pe_gv_s1;
  reg           pe_l_s1;

  wire [  31:0] pe_ps_s1;  // four 8-bit partial sums (pixel rows)
  generate
    for (q = 0; q < 4; q = q + 1) begin : g_ps
      wire [6:0] sa = {1'b0, pe_ad_s1[(4*q)*6+:6]} + {1'b0, pe_ad_s1[(4*q+1)*6+:6]};
      wire [6:0] sb = {1'b0, pe_ad_s1[(4*q+2)*6+:6]} + {1'b0, pe_ad_s1[(4*q+3)*6+:6]};
      assign pe_ps_s1[q*8+:8] = {1'b0, sa} + {1'b0, sb};
    end
  endgenerate
  wire [27:0] pe_pmv_s1 = pe_l_s1 ? pmv[28+:28] : pmv[0+:28];
  wire [14:0] pe_mvdx_s1 = {pe_gu_s1[GW-1], pe_gu_s1, 4'b0000} - {pe_pmv_s1[13], pe_pmv_s1[13:0]};
  wire [14:0] pe_mvdy_s1 = {pe_gv_s1[GW-1], pe_gv_s1, 4'b0000} - {pe_pmv_s1[27], pe_pmv_s1[27:14]};

  // ---------------------------------------------------------------------------------------------
  // Stage 3: SAD6 (10 bits), |mvd| per component.
  // ---------------------------------------------------------------------------------------------
  reg pe_v_s2;
  reg [31:0] pe_ps_s2;
  reg [14:0] pe_mvdx_s2;
  reg [14:0] pe_mvdy_s2;
  reg [GW-1:0] pe_gu_s2;
  reg [GW-1:0] pe_gv_s2;

  wire [8:0] pe_sa_s2 = {1'b0, pe_ps_s2[7:0]} + {1'b0, pe_ps_s2[15:8]};
  wire [8:0] pe_sb_s2 = {1'b0, pe_ps_s2[23:16]} + {1'b0, pe_ps_s2[31:24]};
  wire [9:0] pe_sad_s2 = {1'b0, pe_sa_s2} + {1'b0, pe_sb_s2};
  wire [14:0] pe_ax_s2 = pe_mvdx_s2[14] ? (~pe_mvdx_s2 + 15'd1) : pe_mvdx_s2;
  wire [14:0] pe_ay_s2 = pe_mvdy_s2[14] ? (~pe_mvdy_s2 + 15'd1) : pe_mvdy_s2;

  // ---------------------------------------------------------------------------------------------
  // Stage 4: exponent of each |mvd| component (0 for zero, else msb + 1; a priority encoder),
  // R / 2 = 1 + ex + ey, distance |mvd.x| + |mvd.y|.
  // ---------------------------------------------------------------------------------------------
  reg pe_v_s3;
  reg [9:0] pe_sad_s3;
  reg [14:0] pe_ax_s3;
  reg [14:0] pe_ay_s3;
  reg [GW-1:0] pe_gu_s3;
  reg [GW-1:0] pe_gv_s3;

  reg [3:0] pe_ex_s3;
  reg [3:0] pe_ey_s3;
  integer bi;
  always @(*) begin
    pe_ex_s3 = 4'd0;
    pe_ey_s3 = 4'd0;
    for (bi = 0; bi < 15; bi = bi + 1) begin
      if (pe_ax_s3[bi]) pe_ex_s3 = bi[3:0] + 4'd1;
      if (pe_ay_s3[bi]) pe_ey_s3 = bi[3:0] + 4'd1;
    end
  end
  wire [   4:0] pe_rh_s3 = 5'd1 + {1'b0, pe_ex_s3} + {1'b0, pe_ey_s3};
  wire [DW-1:0] pe_dist_s3 = {1'b0, pe_ax_s3} + {1'b0, pe_ay_s3};

  // ---------------------------------------------------------------------------------------------
  // Stage 5: MVC = (LAMBDA (1 + ex + ey) + 4) >> 3, that is (LAMBDA R + 8) >> 4 (11 x 5 bits).
  // ---------------------------------------------------------------------------------------------
  reg           pe_v_s4;
  reg  [   9:0] pe_sad_s4;
  reg  [   4:0] pe_rh_s4;
  reg  [DW-1:0] pe_dist_s4;
  reg  [GW-1:0] pe_gu_s4;
  reg  [GW-1:0] pe_gv_s4;

  wire [  15:0] pe_prod_s4 = {5'd0, lambda} * {11'd0, pe_rh_s4};
  wire [  16:0] pe_rnd_s4 = {1'b0, pe_prod_s4} + 17'd4;

  // ---------------------------------------------------------------------------------------------
  // Stage 6: cost = SAT((SAD6 << 6) + MVC) and the key; mv components with the sign bit inverted
  // compare as unsigned in signed order.
  // ---------------------------------------------------------------------------------------------
  reg           pe_v_s5;
  reg  [   9:0] pe_sad_s5;
  reg  [  13:0] pe_mvc_s5;
  reg  [DW-1:0] pe_dist_s5;
  reg  [GW-1:0] pe_gu_s5;
  reg  [GW-1:0] pe_gv_s5;

  wire [  CW:0] pe_sum_s5 = {5'd0, pe_sad_s5, 6'd0} + {7'd0, pe_mvc_s5};
  wire [CW-1:0] pe_cost_s5 = pe_sum_s5[CW] ? COST_MAX : pe_sum_s5[CW-1:0];

  reg           pe_v_s6;
  reg  [KW-1:0] pe_key_s6;

  // Stage valids (control)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pe_v_s1 <= 1'b0;
      pe_v_s2 <= 1'b0;
      pe_v_s3 <= 1'b0;
      pe_v_s4 <= 1'b0;
      pe_v_s5 <= 1'b0;
      pe_v_s6 <= 1'b0;
    end else begin
      pe_v_s1 <= ev_act;
      pe_v_s2 <= pe_v_s1;
      pe_v_s3 <= pe_v_s2;
      pe_v_s4 <= pe_v_s3;
      pe_v_s5 <= pe_v_s4;
      pe_v_s6 <= pe_v_s5;
    end
  end

  // Datapath registers
  always @(posedge clk) begin
    if (ev_act) begin
      pe_ad_s1 <= pe_ad_s0;
      pe_gu_s1 <= ev_gu;
      pe_gv_s1 <= ev_gv;
      pe_l_s1  <= ev_list;
    end
    if (pe_v_s1) begin
      pe_ps_s2   <= pe_ps_s1;
      pe_mvdx_s2 <= pe_mvdx_s1;
      pe_mvdy_s2 <= pe_mvdy_s1;
      pe_gu_s2   <= pe_gu_s1;
      pe_gv_s2   <= pe_gv_s1;
    end
    if (pe_v_s2) begin
      pe_sad_s3 <= pe_sad_s2;
      pe_ax_s3  <= pe_ax_s2;
      pe_ay_s3  <= pe_ay_s2;
      pe_gu_s3  <= pe_gu_s2;
      pe_gv_s3  <= pe_gv_s2;
    end
    if (pe_v_s3) begin
      pe_sad_s4  <= pe_sad_s3;
      pe_rh_s4   <= pe_rh_s3;
      pe_dist_s4 <= pe_dist_s3;
      pe_gu_s4   <= pe_gu_s3;
      pe_gv_s4   <= pe_gv_s3;
    end
    if (pe_v_s4) begin
      pe_sad_s5  <= pe_sad_s4;
      pe_mvc_s5  <= pe_rnd_s4[16:3];
      pe_dist_s5 <= pe_dist_s4;
      pe_gu_s5   <= pe_gu_s4;
      pe_gv_s5   <= pe_gv_s4;
    end
    if (pe_v_s5) begin
      pe_key_s6 <= {
        1'b0,
        pe_cost_s5,
        pe_dist_s5,
        ~pe_gv_s5[GW-1],
        pe_gv_s5[GW-2:0],
        ~pe_gu_s5[GW-1],
        pe_gu_s5[GW-2:0]
      };
    end
  end

  assign key_out = pe_v_s6 ? pe_key_s6 : {KW{1'b1}};

  // Rows and taps of the array that this PE never reads.
  wire pe_unused = &{1'b0, view, pe_rnd_s4[2:0], NR[0]};

endmodule
