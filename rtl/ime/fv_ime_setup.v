// fv_ime_setup: scan constants of one list's window from its search center (doc/ime.rst, scan
//   geometry): absolute center, array rows and pairs, the window's bounding box in partition
//   columns and pairs, and the stair counters at step -8 with the pairs of the first stair.
// Function: with (GXc, GYc) = (4 mbx + g.x, 4 mby + g.y) the absolute grid center, array row 0
//   is grid row GYc - SY (P range: the array serves P and both B lists), par its parity and m0
//   its pair row; the box columns -SXw .. SXw + 3 give klo and kb; the box rows -SYw .. SYw + 3
//   give jb_lo .. jb_hi; K0 = 2 GYc - GXc - b_first + 4 gives w = -5 - K0 at step -8, its stair
//   e0 = floor(w / 4) + m0 - klo, phase w4 = w mod 16, the pairs of the stair read first and the
//   descriptors of its two reads (fv_ime_rdesc), with the lease columns that bound them.
// Pipeline: five stages (absolute center; rows, box and K0; stair counters and lease columns;
//   first stair; its read descriptors). Latency 5 cycles from in_valid to out_valid; one
//   operation in flight at a time; the operands are held until out_valid.
// Handshakes: none. Reset: rst_n clears the valids; datapath registers load with enables.
module fv_ime_setup #(
  parameter integer MBX_W = 8,   // MB column width
  parameter integer MBY_W = 8,   // MB row width
  parameter integer GW    = 10,  // signed grid component width
  parameter integer AW    = 14,  // signed absolute grid coordinate width
  parameter integer EW    = 9,   // signed stair index width
  parameter integer PW    = 5,   // pair index width
  parameter integer SY    = 16,  // P vertical range, grid units (array rows)
  parameter integer SX    = 32,  // P horizontal range, grid units
  parameter integer SXB   = 16,  // B ranges, grid units
  parameter integer SYB   = 8,
  parameter integer LNPE  = 4,   // log2 of the candidates per cycle (elements per read)
  parameter integer P_K   = 11,  // lease reach in tile columns, P and B frames (doc/belt.rst)
  parameter integer B_K   = 8
) (
  // Clock and reset
  input  wire             clk,        // clock
  input  wire             rst_n,      // reset, active low, asynchronous
  // Operands (held until out_valid)
  input  wire             in_valid,   // operands valid
  input  wire             in_bfr,     // B frame: rectangle window
  input  wire [MBX_W-1:0] in_mbx,     // MB column
  input  wire [MBY_W-1:0] in_mby,     // MB row
  input  wire [   GW-1:0] in_gx,      // search center, grid units, signed
  input  wire [   GW-1:0] in_gy,
  // Results (held until the next operation)
  output wire             out_valid,  // pulse
  output wire             out_par,    // parity of array row 0
  output wire [   AW-1:0] out_m0,     // pair row of array row 0, absolute, signed
  output wire [   AW-1:0] out_klo,    // first partition column of the box, absolute, signed
  output wire [     PW:0] out_kb,     // partition columns of the box
  output wire [   PW-1:0] out_jblo,   // first pair of the box rows
  output wire [   PW-1:0] out_jbhi,   // last pair of the box rows
  output wire [   EW-1:0] out_e0,     // stair at step -8, relative to klo
  output wire [      3:0] out_w4,     // w mod 16 at step -8: phase [1:0], slot [3:2]
  output wire [   PW-1:0] out_upj,    // first stair read: upper pairs (first, count)
  output wire [   PW-1:0] out_upn,
  output wire [   PW-1:0] out_loj,    // lower pairs (first, count)
  output wire [   PW-1:0] out_lon,
  output wire [   AW-1:0] out_llo,    // lease: lowest element-0 column, relative to klo
  output wire [   AW-1:0] out_lhi,    // lease: highest element-0 column, relative to klo
  output wire [   AW-1:0] out_ylo,    // box rows: first and last pair row, absolute
  output wire [   AW-1:0] out_yhi,
  output wire [   AW-1:0] out_uspx,   // descriptor of the upper read of the first stair
  output wire [ LNPE-1:0] out_urot,
  output wire [   AW-1:0] out_uyb,
  output wire [   SY+2:0] out_umsk,
  output wire [   AW-1:0] out_lspx,   // descriptor of the lower read of the first stair
  output wire [ LNPE-1:0] out_lrot,
  output wire [   AW-1:0] out_lyb,
  output wire [   SY+2:0] out_lmsk
);

  localparam integer NPE = 1 << LNPE;
  localparam integer NP = SY + 3;  // row pairs

  localparam integer BF_P = -SX;  // first line b of each window
  localparam integer BF_B = -(SXB + 2 * SYB);
  localparam integer A_SX_INT = SX;  // typed constants
  localparam signed [AW-1:0] A_SX = $signed(A_SX_INT[AW-1:0]);
  localparam integer A_SY_INT = SY;
  localparam signed [AW-1:0] A_SY = $signed(A_SY_INT[AW-1:0]);
  localparam integer A_SXB_INT = SXB;
  localparam signed [AW-1:0] A_SXB = $signed(A_SXB_INT[AW-1:0]);
  localparam integer A_SYB_INT = SYB;
  localparam signed [AW-1:0] A_SYB = $signed(A_SYB_INT[AW-1:0]);
  localparam integer A_K0P_INT = 4 - BF_P;  // 4 - b_first
  localparam signed [AW-1:0] A_K0P = $signed(A_K0P_INT[AW-1:0]);
  localparam integer A_K0B_INT = 4 - BF_B;
  localparam signed [AW-1:0] A_K0B = $signed(A_K0B_INT[AW-1:0]);
  localparam signed [AW-1:0] A_ONE = 1;
  localparam signed [AW-1:0] A_THREE = 3;
  localparam signed [AW-1:0] A_M5 = -5;

  // Stage 1: absolute center.
  reg                  su_v1_q;
  reg signed  [AW-1:0] su_gxc_q;
  reg signed  [AW-1:0] su_gyc_q;
  reg                  su_b1_q;
  wire signed [AW-1:0] su_gx = $signed({{(AW - GW) {in_gx[GW-1]}}, in_gx});
  wire signed [AW-1:0] su_gy = $signed({{(AW - GW) {in_gy[GW-1]}}, in_gy});
  wire signed [AW-1:0] su_mbx4 = $signed({{(AW - MBX_W - 2) {1'b0}}, in_mbx, 2'b00});
  wire signed [AW-1:0] su_mby4 = $signed({{(AW - MBY_W - 2) {1'b0}}, in_mby, 2'b00});

  always @(posedge clk) begin
    if (in_valid) begin
      su_gxc_q <= su_mbx4 + su_gx;
      su_gyc_q <= su_mby4 + su_gy;
      su_b1_q  <= in_bfr;
    end
  end

  // Stage 2: array rows, box and K0.
  wire signed [AW-1:0] su_sxw = su_b1_q ? A_SXB : A_SX;
  wire signed [AW-1:0] su_syw = su_b1_q ? A_SYB : A_SY;
  wire signed [AW-1:0] su_k0c = su_b1_q ? A_K0B : A_K0P;
  wire signed [AW-1:0] su_r0 = su_gyc_q - A_SY;
  wire signed [AW-1:0] su_rp = $signed({{(AW - 1) {1'b0}}, su_r0[0]});
  wire signed [AW-1:0] su_jlo = su_rp + A_SY - su_syw;
  wire signed [AW-1:0] su_jhi = su_rp + A_SY + su_syw + A_THREE;

  reg                  su_v2_q;
  reg                  su_par_q;
  reg signed  [AW-1:0] su_m0_q;
  reg signed  [AW-1:0] su_klo_q;
  reg signed  [AW-1:0] su_khi_q;
  reg         [PW-1:0] su_jblo_q;
  reg         [PW-1:0] su_jbhi_q;
  reg signed  [AW-1:0] su_k0_q;

  always @(posedge clk) begin
    if (su_v1_q) begin
      su_par_q  <= su_r0[0];
      su_m0_q   <= su_r0 >>> 1;
      su_klo_q  <= (su_gxc_q - su_sxw) >>> 2;
      su_khi_q  <= (su_gxc_q + su_sxw + A_THREE) >>> 2;
      su_jblo_q <= su_jlo[PW:1];
      su_jbhi_q <= su_jhi[PW:1];
      su_k0_q   <= (su_gyc_q <<< 1) - su_gxc_q + su_k0c;
    end
  end

  // Stage 3: stair counters at step -8.
  wire signed [AW-1:0] su_w0 = A_M5 - su_k0_q;
  wire signed [AW-1:0] su_d0 = su_w0 >>> 2;
  wire signed [AW-1:0] su_e0 = su_d0 + su_m0_q - su_klo_q;
  wire signed [AW-1:0] su_kb = su_khi_q - su_klo_q + A_ONE;

  // Lease columns mbx - K .. mbx + K: element 0 of a read lies in mbx - K .. mbx + K - NPE + 1,
  // or at mbx - K when the lease is narrower than a read (FT < NPE: sensor-node B frames).
  localparam integer A_PK_INT = P_K;
  localparam signed [AW-1:0] A_PK = $signed(A_PK_INT[AW-1:0]);
  localparam integer A_BK_INT = B_K;
  localparam signed [AW-1:0] A_BK = $signed(A_BK_INT[AW-1:0]);
  localparam integer A_PKH_INT = (2 * P_K + 1 >= NPE) ? P_K - NPE + 1 : -P_K;
  localparam signed [AW-1:0] A_PKH = $signed(A_PKH_INT[AW-1:0]);
  localparam integer A_BKH_INT = (2 * B_K + 1 >= NPE) ? B_K - NPE + 1 : -B_K;
  localparam signed [AW-1:0] A_BKH = $signed(A_BKH_INT[AW-1:0]);
  wire signed [AW-1:0] su_mbx = $signed({{(AW - MBX_W) {1'b0}}, in_mbx});
  wire signed [AW-1:0] su_k = su_b1_q ? A_BK : A_PK;
  wire signed [AW-1:0] su_kh = su_b1_q ? A_BKH : A_PKH;
  wire signed [AW-1:0] su_lml = su_mbx - su_klo_q;  // lease center relative to klo
  wire signed [AW-1:0] su_jbl = $signed({{(AW - PW) {1'b0}}, su_jblo_q});
  wire signed [AW-1:0] su_jbh = $signed({{(AW - PW) {1'b0}}, su_jbhi_q});

  reg                  su_v3_q;
  reg         [EW-1:0] su_e0_q;
  reg         [   3:0] su_w4_q;
  reg         [  PW:0] su_kb_q;
  reg signed  [AW-1:0] su_llo_q;
  reg signed  [AW-1:0] su_lhi_q;
  reg signed  [AW-1:0] su_ylo_q;
  reg signed  [AW-1:0] su_yhi_q;

  always @(posedge clk) begin
    if (su_v2_q) begin
      su_e0_q  <= su_e0[EW-1:0];
      su_w4_q  <= su_w0[3:0];
      su_kb_q  <= su_kb[PW:0];
      su_llo_q <= su_lml - su_k;
      su_lhi_q <= su_lml + su_kh;
      su_ylo_q <= su_m0_q + su_jbl;
      su_yhi_q <= su_m0_q + su_jbh;
    end
  end

  // Stage 4: pairs of the first stair read: the stair of step -8 when its phase requests it
  // (0 upper, 1 lower), else the next stair.
  wire [EW-1:0] su_ef = su_e0_q + {{(EW - 1) {1'b0}}, su_w4_q[1]};
  wire [PW-1:0] su_upj;
  wire [PW-1:0] su_upn;
  wire [PW-1:0] su_loj;
  wire [PW-1:0] su_lon;

  fv_ime_stair #(
    .EW(EW),
    .PW(PW)
  ) u_stair (
    .e    (su_ef),
    .kb   (su_kb_q),
    .jb_lo(su_jblo_q),
    .jb_hi(su_jbhi_q),
    .up_j (su_upj),
    .up_n (su_upn),
    .lo_j (su_loj),
    .lo_n (su_lon)
  );

  reg          su_v4_q;
  reg [PW-1:0] su_upj_q;
  reg [PW-1:0] su_upn_q;
  reg [PW-1:0] su_loj_q;
  reg [PW-1:0] su_lon_q;

  always @(posedge clk) begin
    if (su_v3_q) begin
      su_upj_q <= su_upj;
      su_upn_q <= su_upn;
      su_loj_q <= su_loj;
      su_lon_q <= su_lon;
    end
  end

  // Stage 5: descriptors of the two reads of the first stair.
  reg             su_v5_q;
  reg  [  EW-1:0] su_ef_q;
  wire [  AW-1:0] su_uspx;
  wire [LNPE-1:0] su_urot;
  wire [  AW-1:0] su_uyb;
  wire [  NP-1:0] su_umsk;
  wire [  AW-1:0] su_lspx;
  wire [LNPE-1:0] su_lrot;
  wire [  AW-1:0] su_lyb;
  wire [  NP-1:0] su_lmsk;

  always @(posedge clk) begin
    if (su_v3_q) su_ef_q <= su_ef;
  end

  // Unsigned views of the signed registers for the descriptor ports
  wire [AW-1:0] su_klo_u = $unsigned(su_klo_q);
  wire [AW-1:0] su_m0_u = $unsigned(su_m0_q);
  wire [AW-1:0] su_llo_u = $unsigned(su_llo_q);
  wire [AW-1:0] su_lhi_u = $unsigned(su_lhi_q);

  fv_ime_rdesc #(
    .AW  (AW),
    .EW  (EW),
    .PW  (PW),
    .LNPE(LNPE),
    .NP  (NP)
  ) u_rd_up (
    .e    (su_ef_q),
    .j    (su_upj_q),
    .n    (su_upn_q),
    .klo  (su_klo_u),
    .m0   (su_m0_u),
    .llo  (su_llo_u),
    .lhi  (su_lhi_u),
    .spx  (su_uspx),
    .rot  (su_urot),
    .ybase(su_uyb),
    .mask (su_umsk)
  );

  fv_ime_rdesc #(
    .AW  (AW),
    .EW  (EW),
    .PW  (PW),
    .LNPE(LNPE),
    .NP  (NP)
  ) u_rd_lo (
    .e    (su_ef_q),
    .j    (su_loj_q),
    .n    (su_lon_q),
    .klo  (su_klo_u),
    .m0   (su_m0_u),
    .llo  (su_llo_u),
    .lhi  (su_lhi_u),
    .spx  (su_lspx),
    .rot  (su_lrot),
    .ybase(su_lyb),
    .mask (su_lmsk)
  );

  reg [  AW-1:0] su_uspx_q;
  reg [LNPE-1:0] su_urot_q;
  reg [  AW-1:0] su_uyb_q;
  reg [  NP-1:0] su_umsk_q;
  reg [  AW-1:0] su_lspx_q;
  reg [LNPE-1:0] su_lrot_q;
  reg [  AW-1:0] su_lyb_q;
  reg [  NP-1:0] su_lmsk_q;

  always @(posedge clk) begin
    if (su_v4_q) begin
      su_uspx_q <= su_uspx;
      su_urot_q <= su_urot;
      su_uyb_q  <= su_uyb;
      su_umsk_q <= su_umsk;
      su_lspx_q <= su_lspx;
      su_lrot_q <= su_lrot;
      su_lyb_q  <= su_lyb;
      su_lmsk_q <= su_lmsk;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      su_v1_q <= 1'b0;
      su_v2_q <= 1'b0;
      su_v3_q <= 1'b0;
      su_v4_q <= 1'b0;
      su_v5_q <= 1'b0;
    end else begin
      su_v1_q <= in_valid;
      su_v2_q <= su_v1_q;
      su_v3_q <= su_v2_q;
      su_v4_q <= su_v3_q;
      su_v5_q <= su_v4_q;
    end
  end

  assign out_valid = su_v5_q;
  assign out_llo   = su_llo_u;
  assign out_lhi   = su_lhi_u;
  assign out_ylo   = $unsigned(su_ylo_q);
  assign out_yhi   = $unsigned(su_yhi_q);
  assign out_uspx  = su_uspx_q;
  assign out_urot  = su_urot_q;
  assign out_uyb   = su_uyb_q;
  assign out_umsk  = su_umsk_q;
  assign out_lspx  = su_lspx_q;
  assign out_lrot  = su_lrot_q;
  assign out_lyb   = su_lyb_q;
  assign out_lmsk  = su_lmsk_q;
  assign out_par   = su_par_q;
  assign out_m0    = su_m0_u;
  assign out_klo   = su_klo_u;
  assign out_kb    = su_kb_q;
  assign out_jblo  = su_jblo_q;
  assign out_jbhi  = su_jbhi_q;
  assign out_e0    = su_e0_q;
  assign out_w4    = su_w4_q;
  assign out_upj   = su_upj_q;
  assign out_upn   = su_upn_q;
  assign out_loj   = su_loj_q;
  assign out_lon   = su_lon_q;

  wire su_unused = &{1'b0, su_jlo, su_jhi, su_d0, su_e0, su_kb, su_w0};

endmodule
