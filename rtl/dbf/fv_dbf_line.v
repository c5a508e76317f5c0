// fv_dbf_line: deblocking filter of one line of samples across one edge (clause 8.7.2.3 for
//   bS < 4, clause 8.7.2.4 for bS = 4), luma or chroma, 8-bit samples.
// Function: the line is p3 p2 p1 p0 | q0 q1 q2 q3 (chroma uses p1..q1 only). Stage 1 forms the
//   sample differences, the bS < 4 delta numerator, the p1/q1 average and every strong-filter
//   and bS-4 weak-filter sum (shifted to 8 bits); stage 2 compares them with alpha and beta,
//   forms tC and clips delta and the p1/q1 corrections; the output stage (combinational, loaded
//   by the caller's sample registers) adds and selects. Unfiltered lines pass unchanged.
// Latency: inputs sampled at edge t (from the caller's stage-0 registers), results valid in
//   the cycle after edge t + 2 (two internal register stages); one line per cycle.
// Handshakes: none (fixed pipeline; dbl_en advances it).
// Reset: none (datapath registers with an enable).
module fv_dbf_line (
  // Clock and pipeline enable
  input  wire       clk,            // clock
  input  wire       dbl_en,         // advance the two register stages
  // Line and parameters (stage-0 registers of the caller)
  input  wire [7:0] dbl_p3_s0,      // sample p3 (luma only)
  input  wire [7:0] dbl_p2_s0,      // sample p2 (luma only)
  input  wire [7:0] dbl_p1_s0,      // sample p1
  input  wire [7:0] dbl_p0_s0,      // sample p0
  input  wire [7:0] dbl_q0_s0,      // sample q0
  input  wire [7:0] dbl_q1_s0,      // sample q1
  input  wire [7:0] dbl_q2_s0,      // sample q2 (luma only)
  input  wire [7:0] dbl_q3_s0,      // sample q3 (luma only)
  input  wire [2:0] dbl_bs_s0,      // boundary strength 0..4
  input  wire       dbl_chroma_s0,  // 1: chroma line
  input  wire [7:0] dbl_alpha_s0,   // alpha (Table 8-16)
  input  wire [4:0] dbl_beta_s0,    // beta (Table 8-16)
  input  wire [4:0] dbl_tc0_s0,     // tC0 of the line's bS (Table 8-17), bS 1..3
  // Filtered samples (valid two cycles after the inputs)
  output wire [7:0] dbl_p2_s3,      // p2'
  output wire [7:0] dbl_p1_s3,      // p1'
  output wire [7:0] dbl_p0_s3,      // p0'
  output wire [7:0] dbl_q0_s3,      // q0'
  output wire [7:0] dbl_q1_s3,      // q1'
  output wire [7:0] dbl_q2_s3       // q2'
);

  // ---------------------------------------------------------------- stage 1 (combinational)
  wire [ 8:0] dbl_dpq;  // p0 - q0, two's complement
  wire [ 8:0] dbl_dp1;  // p1 - p0
  wire [ 8:0] dbl_dq1;  // q1 - q0
  wire [ 8:0] dbl_dp2;  // p2 - p0
  wire [ 8:0] dbl_dq2;  // q2 - q0
  wire [ 8:0] dbl_dqp;  // q0 - p0
  wire [ 8:0] dbl_dpm;  // p1 - q1
  wire [11:0] dbl_num;  // ((q0 - p0) << 2) + (p1 - q1) + 4
  wire [ 8:0] dbl_avg;  // p0 + q0 + 1
  wire [10:0] dbl_sp0;  // p2 + 2p1 + 2p0 + 2q0 + q1 + 4
  wire [10:0] dbl_sp1;  // p2 + p1 + p0 + q0 + 2
  wire [10:0] dbl_sp2;  // 2p3 + 3p2 + p1 + p0 + q0 + 4
  wire [10:0] dbl_sq0;  // p1 + 2p0 + 2q0 + 2q1 + q2 + 4
  wire [10:0] dbl_sq1;  // p0 + q0 + q1 + q2 + 2
  wire [10:0] dbl_sq2;  // 2q3 + 3q2 + q1 + q0 + p0 + 4
  wire [10:0] dbl_wp0;  // 2p1 + p0 + q1 + 2
  wire [10:0] dbl_wq0;  // 2q1 + q0 + p1 + 2

  function automatic [7:0] absdiff;
    input [8:0] d;
    begin
      absdiff = d[8] ? (~d[7:0] + 8'd1) : d[7:0];
    end
  endfunction

  assign dbl_dpq = {1'b0, dbl_p0_s0} - {1'b0, dbl_q0_s0};
  assign dbl_dp1 = {1'b0, dbl_p1_s0} - {1'b0, dbl_p0_s0};
  assign dbl_dq1 = {1'b0, dbl_q1_s0} - {1'b0, dbl_q0_s0};
  assign dbl_dp2 = {1'b0, dbl_p2_s0} - {1'b0, dbl_p0_s0};
  assign dbl_dq2 = {1'b0, dbl_q2_s0} - {1'b0, dbl_q0_s0};
  assign dbl_dqp = {1'b0, dbl_q0_s0} - {1'b0, dbl_p0_s0};
  assign dbl_dpm = {1'b0, dbl_p1_s0} - {1'b0, dbl_q1_s0};
  assign dbl_num = {dbl_dqp[8], dbl_dqp, 2'b00} + {{3{dbl_dpm[8]}}, dbl_dpm} + 12'd4;
  assign dbl_avg = {1'b0, dbl_p0_s0} + {1'b0, dbl_q0_s0} + 9'd1;
  assign dbl_sp0 = {3'b0, dbl_p2_s0} + {2'b0, dbl_p1_s0, 1'b0} + {2'b0, dbl_p0_s0, 1'b0} +
    {2'b0, dbl_q0_s0, 1'b0} + {3'b0, dbl_q1_s0} + 11'd4;
  assign dbl_sp1 = {3'b0, dbl_p2_s0} + {3'b0, dbl_p1_s0} + {3'b0, dbl_p0_s0} +
    {3'b0, dbl_q0_s0} + 11'd2;
  assign dbl_sp2 = {2'b0, dbl_p3_s0, 1'b0} + {2'b0, dbl_p2_s0, 1'b0} + {3'b0, dbl_p2_s0} +
    {3'b0, dbl_p1_s0} + {3'b0, dbl_p0_s0} + {3'b0, dbl_q0_s0} + 11'd4;
  assign dbl_sq0 = {3'b0, dbl_q2_s0} + {2'b0, dbl_q1_s0, 1'b0} + {2'b0, dbl_q0_s0, 1'b0} +
    {2'b0, dbl_p0_s0, 1'b0} + {3'b0, dbl_p1_s0} + 11'd4;
  assign dbl_sq1 = {3'b0, dbl_q2_s0} + {3'b0, dbl_q1_s0} + {3'b0, dbl_q0_s0} +
    {3'b0, dbl_p0_s0} + 11'd2;
  assign dbl_sq2 = {2'b0, dbl_q3_s0, 1'b0} + {2'b0, dbl_q2_s0, 1'b0} + {3'b0, dbl_q2_s0} +
    {3'b0, dbl_q1_s0} + {3'b0, dbl_q0_s0} + {3'b0, dbl_p0_s0} + 11'd4;
  assign dbl_wp0 = {2'b0, dbl_p1_s0, 1'b0} + {3'b0, dbl_p0_s0} + {3'b0, dbl_q1_s0} + 11'd2;
  assign dbl_wq0 = {2'b0, dbl_q1_s0, 1'b0} + {3'b0, dbl_q0_s0} + {3'b0, dbl_p1_s0} + 11'd2;

  // Stage-1 registers
  reg [ 7:0] dbl_apq_s1;  // |p0 - q0|
  reg [ 7:0] dbl_ap1_s1;  // |p1 - p0|
  reg [ 7:0] dbl_aq1_s1;  // |q1 - q0|
  reg [ 7:0] dbl_ap2_s1;  // |p2 - p0|
  reg [ 7:0] dbl_aq2_s1;  // |q2 - q0|
  reg [ 8:0] dbl_dn_s1;  // delta numerator >> 3, two's complement (-159..159)
  reg [ 7:0] dbl_avg_s1;  // (p0 + q0 + 1) >> 1
  reg [ 7:0] dbl_sp0_s1;  // strong p0'
  reg [ 7:0] dbl_sp1_s1;  // strong p1'
  reg [ 7:0] dbl_sp2_s1;  // strong p2'
  reg [ 7:0] dbl_sq0_s1;  // strong q0'
  reg [ 7:0] dbl_sq1_s1;  // strong q1'
  reg [ 7:0] dbl_sq2_s1;  // strong q2'
  reg [ 7:0] dbl_wp0_s1;  // bS-4 weak p0'
  reg [ 7:0] dbl_wq0_s1;  // bS-4 weak q0'
  reg [47:0] dbl_smp_s1;  // p2 p1 p0 q0 q1 q2 (p2 at the top)
  reg [ 2:0] dbl_bs_s1;
  reg        dbl_chroma_s1;
  reg [ 7:0] dbl_alpha_s1;
  reg [ 4:0] dbl_beta_s1;
  reg [ 4:0] dbl_tc0_s1;

  always @(posedge clk) begin
    if (dbl_en) begin
      dbl_apq_s1    <= absdiff(dbl_dpq);
      dbl_ap1_s1    <= absdiff(dbl_dp1);
      dbl_aq1_s1    <= absdiff(dbl_dq1);
      dbl_ap2_s1    <= absdiff(dbl_dp2);
      dbl_aq2_s1    <= absdiff(dbl_dq2);
      dbl_dn_s1     <= dbl_num[11:3];
      dbl_avg_s1    <= dbl_avg[8:1];
      dbl_sp0_s1    <= dbl_sp0[10:3];
      dbl_sp1_s1    <= dbl_sp1[9:2];
      dbl_sp2_s1    <= dbl_sp2[10:3];
      dbl_sq0_s1    <= dbl_sq0[10:3];
      dbl_sq1_s1    <= dbl_sq1[9:2];
      dbl_sq2_s1    <= dbl_sq2[10:3];
      dbl_wp0_s1    <= dbl_wp0[9:2];
      dbl_wq0_s1    <= dbl_wq0[9:2];
      dbl_smp_s1    <= {dbl_p2_s0, dbl_p1_s0, dbl_p0_s0, dbl_q0_s0, dbl_q1_s0, dbl_q2_s0};
      dbl_bs_s1     <= dbl_bs_s0;
      dbl_chroma_s1 <= dbl_chroma_s0;
      dbl_alpha_s1  <= dbl_alpha_s0;
      dbl_beta_s1   <= dbl_beta_s0;
      dbl_tc0_s1    <= dbl_tc0_s0;
    end
  end

  // ---------------------------------------------------------------- stage 2 (combinational)
  wire [7:0] dbl_p2_1 = dbl_smp_s1[47:40];
  wire [7:0] dbl_p1_1 = dbl_smp_s1[39:32];
  wire [7:0] dbl_q1_1 = dbl_smp_s1[15:8];
  wire [7:0] dbl_q2_1 = dbl_smp_s1[7:0];
  wire dbl_filt = (dbl_bs_s1 != 3'd0) && (dbl_apq_s1 < dbl_alpha_s1) &&
    (dbl_ap1_s1 < {3'b0, dbl_beta_s1}) && (dbl_aq1_s1 < {3'b0, dbl_beta_s1});
  wire dbl_ap = dbl_ap2_s1 < {3'b0, dbl_beta_s1};
  wire dbl_aq = dbl_aq2_s1 < {3'b0, dbl_beta_s1};
  wire dbl_strong = dbl_apq_s1 < ({2'b0, dbl_alpha_s1[7:2]} + 8'd2);
  wire [5:0] dbl_tc = dbl_chroma_s1 ? ({1'b0, dbl_tc0_s1} + 6'd1) :
    ({1'b0, dbl_tc0_s1} + {5'b0, dbl_ap} + {5'b0, dbl_aq});
  // p1 and q1 corrections: (p2 + ((p0 + q0 + 1) >> 1) - (p1 << 1)) >> 1, 10-bit signed
  wire [9:0] dbl_tp = {2'b0, dbl_p2_1} + {2'b0, dbl_avg_s1} - {1'b0, dbl_p1_1, 1'b0};
  wire [9:0] dbl_tq = {2'b0, dbl_q2_1} + {2'b0, dbl_avg_s1} - {1'b0, dbl_q1_1, 1'b0};

  // Clip3(-lim, lim, v) for a signed v and a non-negative lim below 32; result 7-bit signed
  function automatic [6:0] clip_sym;
    input [9:0] v;  // two's complement
    input [5:0] lim;  // 0..31
    reg [9:0] l;
    begin
      l = {4'b0, lim};
      if (!v[9] && (v > l)) clip_sym = l[6:0];
      else if (v[9] && ((~v + 10'd1) > l)) clip_sym = ~l[6:0] + 7'd1;
      else clip_sym = v[6:0];
    end
  endfunction

  reg [ 6:0] dbl_delta_s2;  // Clip3(-tC, tC, numerator >> 3)
  reg [ 6:0] dbl_cp1_s2;  // Clip3(-tC0, tC0, p1 correction)
  reg [ 6:0] dbl_cq1_s2;  // Clip3(-tC0, tC0, q1 correction)
  reg        dbl_filt_s2;
  reg        dbl_bs4_s2;
  reg        dbl_ap_s2;
  reg        dbl_aq_s2;
  reg        dbl_strong_s2;
  reg        dbl_chroma_s2;
  reg [47:0] dbl_smp_s2;
  reg [ 7:0] dbl_sp0_s2;
  reg [ 7:0] dbl_sp1_s2;
  reg [ 7:0] dbl_sp2_s2;
  reg [ 7:0] dbl_sq0_s2;
  reg [ 7:0] dbl_sq1_s2;
  reg [ 7:0] dbl_sq2_s2;
  reg [ 7:0] dbl_wp0_s2;
  reg [ 7:0] dbl_wq0_s2;

  always @(posedge clk) begin
    if (dbl_en) begin
      dbl_delta_s2  <= clip_sym({dbl_dn_s1[8], dbl_dn_s1}, dbl_tc);
      dbl_cp1_s2    <= clip_sym({dbl_tp[9], dbl_tp[9:1]}, {1'b0, dbl_tc0_s1});
      dbl_cq1_s2    <= clip_sym({dbl_tq[9], dbl_tq[9:1]}, {1'b0, dbl_tc0_s1});
      dbl_filt_s2   <= dbl_filt;
      dbl_bs4_s2    <= dbl_bs_s1[2];
      dbl_ap_s2     <= dbl_ap;
      dbl_aq_s2     <= dbl_aq;
      dbl_strong_s2 <= dbl_strong;
      dbl_chroma_s2 <= dbl_chroma_s1;
      dbl_smp_s2    <= dbl_smp_s1;
      dbl_sp0_s2    <= dbl_sp0_s1;
      dbl_sp1_s2    <= dbl_sp1_s1;
      dbl_sp2_s2    <= dbl_sp2_s1;
      dbl_sq0_s2    <= dbl_sq0_s1;
      dbl_sq1_s2    <= dbl_sq1_s1;
      dbl_sq2_s2    <= dbl_sq2_s1;
      dbl_wp0_s2    <= dbl_wp0_s1;
      dbl_wq0_s2    <= dbl_wq0_s1;
    end
  end

  // ---------------------------------------------------------------- stage 3 (combinational)
  wire [7:0] dbl_p2 = dbl_smp_s2[47:40];
  wire [7:0] dbl_p1 = dbl_smp_s2[39:32];
  wire [7:0] dbl_p0 = dbl_smp_s2[31:24];
  wire [7:0] dbl_q0 = dbl_smp_s2[23:16];
  wire [7:0] dbl_q1 = dbl_smp_s2[15:8];
  wire [7:0] dbl_q2 = dbl_smp_s2[7:0];
  wire [9:0] dbl_p0d = {2'b0, dbl_p0} + {{3{dbl_delta_s2[6]}}, dbl_delta_s2};
  wire [9:0] dbl_q0d = {2'b0, dbl_q0} - {{3{dbl_delta_s2[6]}}, dbl_delta_s2};
  wire [7:0] dbl_p0c = dbl_p0d[9] ? 8'd0 : (dbl_p0d[8] ? 8'd255 : dbl_p0d[7:0]);
  wire [7:0] dbl_q0c = dbl_q0d[9] ? 8'd0 : (dbl_q0d[8] ? 8'd255 : dbl_q0d[7:0]);
  wire [7:0] dbl_p1n = dbl_p1 + {dbl_cp1_s2[6], dbl_cp1_s2};
  wire [7:0] dbl_q1n = dbl_q1 + {dbl_cq1_s2[6], dbl_cq1_s2};
  wire       dbl_sp = dbl_ap_s2 && dbl_strong_s2 && !dbl_chroma_s2;  // strong filter on the p side
  wire       dbl_sq = dbl_aq_s2 && dbl_strong_s2 && !dbl_chroma_s2;  // strong filter on the q side

  reg  [7:0] dbl_p2_o;
  reg  [7:0] dbl_p1_o;
  reg  [7:0] dbl_p0_o;
  reg  [7:0] dbl_q0_o;
  reg  [7:0] dbl_q1_o;
  reg  [7:0] dbl_q2_o;

  always @(*) begin
    dbl_p2_o = dbl_p2;
    dbl_p1_o = dbl_p1;
    dbl_p0_o = dbl_p0;
    dbl_q0_o = dbl_q0;
    dbl_q1_o = dbl_q1;
    dbl_q2_o = dbl_q2;
    if (dbl_filt_s2 && !dbl_bs4_s2) begin
      dbl_p0_o = dbl_p0c;
      dbl_q0_o = dbl_q0c;
      if (dbl_ap_s2 && !dbl_chroma_s2) dbl_p1_o = dbl_p1n;
      if (dbl_aq_s2 && !dbl_chroma_s2) dbl_q1_o = dbl_q1n;
    end else if (dbl_filt_s2) begin
      dbl_p0_o = dbl_sp ? dbl_sp0_s2 : dbl_wp0_s2;
      dbl_q0_o = dbl_sq ? dbl_sq0_s2 : dbl_wq0_s2;
      if (dbl_sp) begin
        dbl_p1_o = dbl_sp1_s2;
        dbl_p2_o = dbl_sp2_s2;
      end
      if (dbl_sq) begin
        dbl_q1_o = dbl_sq1_s2;
        dbl_q2_o = dbl_sq2_s2;
      end
    end
  end

  // low bits dropped by the shifts, and the carry bits that the sums cannot reach
  wire dbl_unused = &{1'b0, dbl_num[2:0], dbl_avg[0], dbl_sp0[2:0], dbl_sp1[10], dbl_sp1[1:0],
                      dbl_sp2[2:0], dbl_sq0[2:0], dbl_sq1[10], dbl_sq1[1:0], dbl_sq2[2:0],
                      dbl_wp0[10], dbl_wp0[1:0], dbl_wq0[10], dbl_wq0[1:0], dbl_tp[0],
                      dbl_tq[0]};

  assign dbl_p2_s3 = dbl_p2_o;
  assign dbl_p1_s3 = dbl_p1_o;
  assign dbl_p0_s3 = dbl_p0_o;
  assign dbl_q0_s3 = dbl_q0_o;
  assign dbl_q1_s3 = dbl_q1_o;
  assign dbl_q2_s3 = dbl_q2_o;

endmodule
