// fv_nbr_mvp: one motion-vector predictor of clause 8.4.1.3 (doc/nbr.rst, query service).
// Function: from the neighbor blocks A, B, C and D of a partition (availability, refIdx, MV)
//   and the target refIdx: D replaces an unavailable C; an unavailable neighbor has refIdx -1
//   and MV 0, an available one with refIdx -1 MV 0; the partition's directional rule (16x8,
//   8x16) applies first; then B and C take A's values when both are unavailable and A is
//   available; one matching refIdx selects that MV, else the component-wise median. A target
//   refIdx of FV_REFIDX_NONE gives MV 0.
// Latency: stage A (selection, matches, median comparisons) is registered at the edge with
//   mvp_en; mvp_out is combinational from that register (stage B).
// Handshakes: none (mvp_en is the pipeline stage's valid). Reset: none (datapath only).
module fv_nbr_mvp (
  // Clock
  input  wire        clk,        // core clock
  // Stage A inputs
  input  wire        mvp_en,     // load the stage register
  input  wire [ 1:0] mvp_dir,    // directional rule: 0 none, 1 A, 2 B, 3 C
  input  wire [ 1:0] mvp_tgt,    // target refIdx (FV_REFIDX_NONE: result 0)
  input  wire        mvp_a_av,   // neighbor A available
  input  wire [ 1:0] mvp_a_ref,  // neighbor A refIdx
  input  wire [27:0] mvp_a_mv,   // neighbor A MV (x low)
  input  wire        mvp_b_av,   // neighbor B available
  input  wire [ 1:0] mvp_b_ref,  // neighbor B refIdx
  input  wire [27:0] mvp_b_mv,   // neighbor B MV
  input  wire        mvp_c_av,   // neighbor C available
  input  wire [ 1:0] mvp_c_ref,  // neighbor C refIdx
  input  wire [27:0] mvp_c_mv,   // neighbor C MV
  input  wire        mvp_d_av,   // neighbor D available
  input  wire [ 1:0] mvp_d_ref,  // neighbor D refIdx
  input  wire [27:0] mvp_d_mv,   // neighbor D MV
  // Stage B output
  output wire [27:0] mvp_out     // predictor (x low), valid the cycle after mvp_en
);

  `include "fv_defs.vh"

  // Elaboration-time check: the port widths assume 14-bit MV components and 2-bit refIdx
  generate
    if ((FV_MV_W != 14) || (FV_REFIDX_W != 2)) begin : g_bad_widths
      $error("fv_nbr_mvp: ports assume FV_MV_W = 14 and FV_REFIDX_W = 2");
    end
  endgenerate

  // Directional rule codes (0: none)
  localparam [1:0] DIR_A = 2'd1;
  localparam [1:0] DIR_B = 2'd2;
  localparam [1:0] DIR_C = 2'd3;

  // Result selection codes (stage register)
  localparam integer SEL_W = 3;
  localparam [SEL_W-1:0] SEL_ZERO = 3'd0;
  localparam [SEL_W-1:0] SEL_A = 3'd1;
  localparam [SEL_W-1:0] SEL_B = 3'd2;
  localparam [SEL_W-1:0] SEL_C = 3'd3;
  localparam [SEL_W-1:0] SEL_MED = 3'd4;

  // ---------------------------------------------------------------- stage A
  // C after the substitution of D (clause 8.4.1.3.2)
  wire             c_av_sub = mvp_c_av || mvp_d_av;
  wire [      1:0] c_ref_sub = mvp_c_av ? mvp_c_ref : mvp_d_ref;
  wire [     27:0] c_mv_sub = mvp_c_av ? mvp_c_mv : mvp_d_mv;

  // Effective refIdx and MV: unavailable gives -1; refIdx -1 gives MV 0
  wire [      1:0] a_ref = mvp_a_av ? mvp_a_ref : FV_REFIDX_NONE;
  wire [      1:0] b_ref = mvp_b_av ? mvp_b_ref : FV_REFIDX_NONE;
  wire [      1:0] c_ref = c_av_sub ? c_ref_sub : FV_REFIDX_NONE;
  wire [     27:0] a_mv = (a_ref == FV_REFIDX_NONE) ? 28'd0 : mvp_a_mv;
  wire [     27:0] b_mv = (b_ref == FV_REFIDX_NONE) ? 28'd0 : mvp_b_mv;
  wire [     27:0] c_mv = (c_ref == FV_REFIDX_NONE) ? 28'd0 : c_mv_sub;

  // Directional rule, on the neighbors before the replacement by A
  wire             dir_a_hit = (mvp_dir == DIR_A) && (a_ref == mvp_tgt);
  wire             dir_b_hit = (mvp_dir == DIR_B) && (b_ref == mvp_tgt);
  wire             dir_c_hit = (mvp_dir == DIR_C) && (c_ref == mvp_tgt);

  // B and C replaced by A when both are unavailable and A is available (clause 8.4.1.3.1)
  wire             rep_a = !mvp_b_av && !c_av_sub && mvp_a_av;
  wire [      1:0] bm_ref = rep_a ? a_ref : b_ref;
  wire [      1:0] cm_ref = rep_a ? a_ref : c_ref;
  wire [     27:0] bm_mv = rep_a ? a_mv : b_mv;
  wire [     27:0] cm_mv = rep_a ? a_mv : c_mv;

  // refIdx matches for the median rule
  wire             m_a = (a_ref == mvp_tgt);
  wire             m_b = (bm_ref == mvp_tgt);
  wire             m_c = (cm_ref == mvp_tgt);
  wire [      1:0] m_cnt = {1'b0, m_a} + {1'b0, m_b} + {1'b0, m_c};

  // Stage A result selection
  reg  [SEL_W-1:0] sel_a;
  always @(*) begin
    if (mvp_tgt == FV_REFIDX_NONE) begin
      sel_a = SEL_ZERO;
    end else if (dir_a_hit) begin
      sel_a = SEL_A;
    end else if (dir_b_hit) begin
      sel_a = SEL_B;
    end else if (dir_c_hit) begin
      sel_a = SEL_C;
    end else if (m_cnt == 2'd1) begin
      sel_a = m_a ? SEL_A : (m_b ? SEL_B : SEL_C);
    end else begin
      sel_a = SEL_MED;
    end
  end

  // SEL_B and SEL_C take the replaced B and C. A directional hit on B or C sees the original
  // ones, which differ only when B and C are both unavailable; refIdx -1 then never equals a
  // target that is not FV_REFIDX_NONE, so such a hit cannot occur.

  // Median comparisons per component (signed): a > b, a > c, b > c
  wire signed [     13:0] ax = $signed(a_mv[13:0]);
  wire signed [     13:0] ay = $signed(a_mv[27:14]);
  wire signed [     13:0] bx = $signed(bm_mv[13:0]);
  wire signed [     13:0] by = $signed(bm_mv[27:14]);
  wire signed [     13:0] cx = $signed(cm_mv[13:0]);
  wire signed [     13:0] cy = $signed(cm_mv[27:14]);
  wire        [      2:0] cmp_x = {bx > cx, ax > cx, ax > bx};
  wire        [      2:0] cmp_y = {by > cy, ay > cy, ay > by};

  // Stage register (datapath, loaded with mvp_en)
  reg         [SEL_W-1:0] mvp_sel_s1;  // result selection
  reg         [     27:0] mvp_a_s1;  // A's MV
  reg         [     27:0] mvp_b_s1;  // B's MV (after replacement)
  reg         [     27:0] mvp_c_s1;  // C's MV (after substitution and replacement)
  reg         [      2:0] mvp_cmpx_s1;  // x comparisons
  reg         [      2:0] mvp_cmpy_s1;  // y comparisons

  always @(posedge clk) begin
    if (mvp_en) begin
      mvp_sel_s1  <= sel_a;
      mvp_a_s1    <= a_mv;
      mvp_b_s1    <= bm_mv;
      mvp_c_s1    <= cm_mv;
      mvp_cmpx_s1 <= cmp_x;
      mvp_cmpy_s1 <= cmp_y;
    end
  end

  // ---------------------------------------------------------------- stage B
  // Median of three from the comparisons {b > c, a > c, a > b}: a lies between b and c when
  // (a > b) differs from (a > c); otherwise the median is the larger of b and c when a is the
  // largest and the smaller when a is the smallest. Equal values give the same result.
  function [13:0] med3;
    input [13:0] va;
    input [13:0] vb;
    input [13:0] vc;
    input [2:0] cmp;
    begin
      if (cmp[0] != cmp[1]) begin
        med3 = va;
      end else if (cmp[0]) begin
        med3 = cmp[2] ? vb : vc;
      end else begin
        med3 = cmp[2] ? vc : vb;
      end
    end
  endfunction

  wire [13:0] med_x = med3(mvp_a_s1[13:0], mvp_b_s1[13:0], mvp_c_s1[13:0], mvp_cmpx_s1);
  wire [13:0] med_y = med3(mvp_a_s1[27:14], mvp_b_s1[27:14], mvp_c_s1[27:14], mvp_cmpy_s1);

  reg  [27:0] out_b;
  always @(*) begin
    case (mvp_sel_s1)
      SEL_A:   out_b = mvp_a_s1;
      SEL_B:   out_b = mvp_b_s1;
      SEL_C:   out_b = mvp_c_s1;
      SEL_MED: out_b = {med_y, med_x};
      default: out_b = 28'd0;
    endcase
  end

  assign mvp_out = out_b;

endmodule
