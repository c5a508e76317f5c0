// fv_rfn_mvc: MV cost and tie-break distance of one refinement position (doc/algorithms-me.rst,
//   motion-vector cost, MV order and tie-breaks; doc/fme.rst, SAD tree pipeline).
// Function: s2 mvd = mv - pmv per component (15 bits), s3 |mvd| and LAMBDA[QP], s4 the two
//   se(v) lengths and the distance |mvd.x| + |mvd.y|, s5 MVC = (LAMBDA * R + 8) >> 4 with
//   R = len_se(mvd.x) + len_se(mvd.y). mv, pmv and the position information travel alongside.
// Latency: 4 cycles, inputs registered at edge t (the s1 registers of fv_rfn_arr) give the s5
//   outputs after edge t + 4, aligned with fv_rfn_tree; one position per cycle.
// Handshakes: none. Reset: rst_n clears the valid pipeline; other registers have enables.
module fv_rfn_mvc #(
  parameter integer INFO_W = 11  // position information carried along (fv_rfn_arr layout)
) (
  // Clock and reset
  input  wire              clk,      // clock
  input  wire              rst_n,    // reset, active low, asynchronous
  // Position (s1 registers of fv_rfn_arr)
  input  wire              vld_s1,   // a position
  input  wire [      27:0] mv_s1,    // quarter-pel MV of the position, x at [13:0]
  input  wire [      27:0] pmv_s1,   // 16x16 predictor of the position's list
  input  wire [       5:0] qp_s1,    // row QP of the MB
  input  wire [INFO_W-1:0] info_s1,  // position information
  // Cost terms, aligned with the SAD tree output
  output reg               vld_s5,   // outputs hold a position
  output reg  [      27:0] mv_s5,    // MV of the position
  output reg  [      16:0] mvc_s5,   // LR(QP, R(mv)), at most 4,839
  output reg  [      15:0] dist_s5,  // |mvd.x| + |mvd.y|
  output reg  [INFO_W-1:0] info_s5   // position information
);

  localparam integer MV_W = 14;  // MV component
  localparam integer MVD_W = 15;  // MV difference component
  localparam integer LEN_W = 5;  // se(v) length of one component, at most 31
  localparam integer LAM_W = 11;  // LAMBDA[QP]

  // Pipeline registers
  reg vld_s2;
  reg vld_s3;
  reg vld_s4;
  reg [27:0] mv_s2;
  reg [27:0] mv_s3;
  reg [27:0] mv_s4;
  reg [INFO_W-1:0] info_s2;
  reg [INFO_W-1:0] info_s3;
  reg [INFO_W-1:0] info_s4;
  reg [5:0] qp_s2;
  reg [MVD_W-1:0] mvdx_s2;  // signed differences
  reg [MVD_W-1:0] mvdy_s2;
  reg [MVD_W-1:0] absx_s3;  // magnitudes
  reg [MVD_W-1:0] absy_s3;
  reg [LAM_W-1:0] lam_s3;
  reg [LAM_W-1:0] lam_s4;
  reg [LEN_W-1:0] lenx_s4;
  reg [LEN_W-1:0] leny_s4;
  reg [15:0] dist_s4;

  // s2: differences (sign-extended operands)
  wire [MVD_W-1:0] mvdx_d = {mv_s1[MV_W-1], mv_s1[MV_W-1:0]} - {pmv_s1[MV_W-1], pmv_s1[MV_W-1:0]};
  wire [MVD_W-1:0] mvdy_d = {mv_s1[2*MV_W-1], mv_s1[2*MV_W-1:MV_W]} -
    {pmv_s1[2*MV_W-1], pmv_s1[2*MV_W-1:MV_W]};

  // s3: magnitudes (|-16384| = 16384 fits the unsigned 15 bits) and the lambda table
  wire [MVD_W-1:0] absx_d = mvdx_s2[MVD_W-1] ? (~mvdx_s2 + 1'b1) : mvdx_s2;
  wire [MVD_W-1:0] absy_d = mvdy_s2[MVD_W-1] ? (~mvdy_s2 + 1'b1) : mvdy_s2;
  wire [LAM_W-1:0] lam_d;

  fv_ime_lambda u_lambda (
    .qp    (qp_s2),
    .lambda(lam_d)
  );

  // s4: se(v) lengths: 1 for 0, else 2 msb(|d|) + 3
  function automatic [LEN_W-1:0] len_se;
    input [MVD_W-1:0] a;
    integer             k;
    reg     [LEN_W-1:0] msb;
    begin
      msb = {LEN_W{1'b0}};
      for (k = 1; k < MVD_W; k = k + 1) begin
        if (a[k]) msb = k[LEN_W-1:0];
      end
      len_se = (a == {MVD_W{1'b0}}) ? {{(LEN_W - 1) {1'b0}}, 1'b1} : ((msb << 1) + 5'd3);
    end
  endfunction

  wire [15:0] dist_d = {1'b0, absx_s3} + {1'b0, absy_s3};

  // s5: rate cost
  wire [ 5:0] rate_s4 = {1'b0, lenx_s4} + {1'b0, leny_s4};
  wire [17:0] prod_s4 = {7'd0, lam_s4} * {12'd0, rate_s4} + 18'd8;
  wire [16:0] mvc_d = {3'b000, prod_s4[17:4]};

  // Valid pipeline (control)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vld_s2 <= 1'b0;
      vld_s3 <= 1'b0;
      vld_s4 <= 1'b0;
      vld_s5 <= 1'b0;
    end else begin
      vld_s2 <= vld_s1;
      vld_s3 <= vld_s2;
      vld_s4 <= vld_s3;
      vld_s5 <= vld_s4;
    end
  end

  // Datapath registers
  always @(posedge clk) begin
    if (vld_s1) begin
      mvdx_s2 <= mvdx_d;
      mvdy_s2 <= mvdy_d;
      qp_s2   <= qp_s1;
      mv_s2   <= mv_s1;
      info_s2 <= info_s1;
    end
    if (vld_s2) begin
      absx_s3 <= absx_d;
      absy_s3 <= absy_d;
      lam_s3  <= lam_d;
      mv_s3   <= mv_s2;
      info_s3 <= info_s2;
    end
    if (vld_s3) begin
      lenx_s4 <= len_se(absx_s3);
      leny_s4 <= len_se(absy_s3);
      dist_s4 <= dist_d;
      lam_s4  <= lam_s3;
      mv_s4   <= mv_s3;
      info_s4 <= info_s3;
    end
    if (vld_s4) begin
      mvc_s5  <= mvc_d;
      dist_s5 <= dist_s4;
      mv_s5   <= mv_s4;
      info_s5 <= info_s4;
    end
  end

  // Deliberately unread: the fraction bits dropped by the rounding shift
  wire mvc_unused = &{1'b0, prod_s4[3:0]};

endmodule
