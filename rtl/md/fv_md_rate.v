// fv_md_rate: mvd, rate and cost of one inter candidate (doc/algorithms-coding.rst, Motion
//   vector predictors, P candidates, B candidates): mvd = mv - mvp per component for every
//   coded partition and used list; R = len_ue(mb_type) + per partition the sub_mb_type length
//   (8x8 types) and the len_se of its mvd components; J = SATD + LR(QP, R), saturating.
// Function: s1 the mvd components (15 bits) and the used-list mask; s2 len_se of each
//   component (len_se(v) = 1 for v = 0, else 2 floor(log2 |v|) + 3, a leading-one position);
//   s3 the bits per partition and R; s4 LR(QP, R) (fv_md_lr); s5 J. mb_type: P 0..3 by PT;
//   B 1 + PD (16x16), 4 + 2 pair + (8x16) with the pair index of Table 7-14 (16x8, 8x16), 22
//   (8x8). sub_mb_type: P_L0_8x8 (0) for every P quadrant; B: 0 for a direct quadrant (PD =
//   FV_PD_DIRECT, no mvd), else 1 + PD.
// Latency: 5 cycles from md_rt_in_valid to md_rt_out_valid; a candidate may enter every cycle.
// Handshakes: valid pulses, no back-pressure; the sideband travels with the candidate.
// Reset: rst_n clears the valids; data registers load with enables.
module fv_md_rate #(
  parameter integer SB_W = 1  // sideband width
) (
  // Clock and reset
  input  wire            clk,              // clock
  input  wire            rst_n,            // reset, active low, asynchronous
  // Candidate
  input  wire            md_rt_in_valid,   // candidate present
  input  wire [     1:0] md_rt_in_ft,      // frame type FV_FTYPE_P or FV_FTYPE_B
  input  wire [     1:0] md_rt_in_pt,      // partition type FV_PT_*
  input  wire [ 4*2-1:0] md_rt_in_pd,      // PD of partition k at [2k +: 2] (FV_PD_*)
  input  wire [8*28-1:0] md_rt_in_mv,      // MV of partition k, list l at element 2k + l
  input  wire [8*28-1:0] md_rt_in_mvp,     // MVP of partition k, list l (from nbr)
  input  wire [     5:0] md_rt_in_qp,      // QP_row
  input  wire [    19:0] md_rt_in_satd,    // distortion of the candidate
  input  wire [SB_W-1:0] md_rt_in_sb,      // sideband
  // Result
  output reg             md_rt_out_valid,  // result present, 5 cycles after the input
  output reg  [8*30-1:0] md_rt_out_mvd,    // mvd of element 2k + l (x low), zero if not coded
  output reg  [ 4*8-1:0] md_rt_out_pbits,  // bits of partition k: sub_mb_type and mvds
  output reg  [     9:0] md_rt_out_rate,   // R
  output reg  [    19:0] md_rt_out_cost,   // J = SATD + LR(QP, R)
  output reg  [SB_W-1:0] md_rt_out_sb      // sideband
);

  `include "fv_defs.vh"

  generate
    if (SB_W < 1) begin : g_bad_param
      $error("fv_md_rate: SB_W must be at least 1");
    end
  endgenerate

  // len_ue(k) = 2 floor(log2(k + 1)) + 1 for k <= 30 (the leading one of k + 1)
  function automatic [3:0] len_ue5;
    input [4:0] k;
    begin
      if (k >= 5'd15) len_ue5 = 4'd9;
      else if (k >= 5'd7) len_ue5 = 4'd7;
      else if (k >= 5'd3) len_ue5 = 4'd5;
      else if (k >= 5'd1) len_ue5 = 4'd3;
      else len_ue5 = 4'd1;
    end
  endfunction

  // len_se of a 15-bit component: 1 for 0, else 2 floor(log2 |v|) + 3
  function automatic [4:0] len_se15;
    input [14:0] v;
    reg     [14:0] a;
    reg     [ 3:0] lead;
    integer        kb;
    begin
      a    = v[14] ? (~v + 15'd1) : v;
      lead = 4'd0;
      for (kb = 0; kb < 15; kb = kb + 1) begin
        if (a[kb]) lead = kb[3:0];
      end
      len_se15 = (a == 15'd0) ? 5'd1 : {lead, 1'b0} + 5'd3;
    end
  endfunction

  // Partitions of the type and lists used by partition k
  function automatic [2:0] nparts;
    input [1:0] pt;
    begin
      case (pt)
        FV_PT_16X16: nparts = 3'd1;
        FV_PT_8X8:   nparts = 3'd4;
        default:     nparts = 3'd2;
      endcase
    end
  endfunction

  // Pair index of (PD0, PD1) in the 16x8 / 8x16 rows of Table 7-14
  function automatic [3:0] b_pair;
    input [1:0] p0;
    input [1:0] p1;
    begin
      case ({
        p0, p1
      })
        {FV_PD_L0, FV_PD_L0} : b_pair = 4'd0;
        {FV_PD_L1, FV_PD_L1} : b_pair = 4'd1;
        {FV_PD_L0, FV_PD_L1} : b_pair = 4'd2;
        {FV_PD_L1, FV_PD_L0} : b_pair = 4'd3;
        {FV_PD_L0, FV_PD_BI} : b_pair = 4'd4;
        {FV_PD_L1, FV_PD_BI} : b_pair = 4'd5;
        {FV_PD_BI, FV_PD_L0} : b_pair = 4'd6;
        {FV_PD_BI, FV_PD_L1} : b_pair = 4'd7;
        default:               b_pair = 4'd8;
      endcase
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // s1: mvd components, used mask, mb_type and sub_mb_type lengths
  // ---------------------------------------------------------------------------------------
  reg                 md_rt_v_s1;
  reg     [16*15-1:0] md_rt_d_s1;  // component c of element e at [15 (2e + c) +: 15]
  reg     [      7:0] md_rt_use_s1;  // element 2k + l coded
  reg     [      3:0] md_rt_mbt_s1;  // len_ue(mb_type)
  reg     [  4*4-1:0] md_rt_sub_s1;  // len_ue(sub_mb_type) of partition k (8x8 types), else 0
  reg     [      5:0] md_rt_qp_s1;
  reg     [     19:0] md_rt_satd_s1;
  reg     [ SB_W-1:0] md_rt_sb_s1;

  reg     [16*15-1:0] md_rt_d_nxt;
  reg     [      7:0] md_rt_use_nxt;
  reg     [  4*4-1:0] md_rt_sub_nxt;
  reg     [      4:0] md_rt_mbt_v;
  integer             ke;
  always @* begin
    md_rt_use_nxt = 8'd0;
    md_rt_sub_nxt = 16'd0;
    for (ke = 0; ke < 4; ke = ke + 1) begin : g_part
      reg [1:0] pd;
      pd = md_rt_in_pd[2*ke +: 2];
      if (ke[2:0] < nparts(md_rt_in_pt)) begin
        if (md_rt_in_ft == FV_FTYPE_B) begin
          md_rt_use_nxt[2*ke]   = (pd == FV_PD_L0) || (pd == FV_PD_BI);
          md_rt_use_nxt[2*ke+1] = (pd == FV_PD_L1) || (pd == FV_PD_BI);
          if (md_rt_in_pt == FV_PT_8X8) begin
            md_rt_sub_nxt[4*ke +: 4] = (pd == FV_PD_DIRECT) ? 4'd1 : len_ue5({3'd0, pd} + 5'd1);
          end
        end else begin
          md_rt_use_nxt[2*ke] = 1'b1;
          if (md_rt_in_pt == FV_PT_8X8) begin
            md_rt_sub_nxt[4*ke +: 4] = 4'd1;
          end
        end
      end
    end
    for (ke = 0; ke < 16; ke = ke + 1) begin
      md_rt_d_nxt[ke*15 +: 15] = md_rt_use_nxt[ke/2] ?
        ({md_rt_in_mv[(ke/2)*28+(ke%2)*14+13], md_rt_in_mv[(ke/2)*28+(ke%2)*14 +: 14]} -
         {md_rt_in_mvp[(ke/2)*28+(ke%2)*14+13], md_rt_in_mvp[(ke/2)*28+(ke%2)*14 +: 14]}) :
        15'd0;
    end
    // mb_type of the candidate
    if (md_rt_in_ft != FV_FTYPE_B) begin
      md_rt_mbt_v = {3'd0, md_rt_in_pt};
    end else if (md_rt_in_pt == FV_PT_16X16) begin
      md_rt_mbt_v = {3'd0, md_rt_in_pd[1:0]} + 5'd1;
    end else if (md_rt_in_pt == FV_PT_8X8) begin
      md_rt_mbt_v = 5'd22;
    end else begin
      md_rt_mbt_v = 5'd4 + {b_pair(md_rt_in_pd[1:0], md_rt_in_pd[3:2]), 1'b0} +
        {4'd0, (md_rt_in_pt == FV_PT_8X16)};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_rt_v_s1 <= 1'b0;
    end else begin
      md_rt_v_s1 <= md_rt_in_valid;
    end
  end

  always @(posedge clk) begin
    if (md_rt_in_valid) begin
      md_rt_d_s1    <= md_rt_d_nxt;
      md_rt_use_s1  <= md_rt_use_nxt;
      md_rt_mbt_s1  <= len_ue5(md_rt_mbt_v);
      md_rt_sub_s1  <= md_rt_sub_nxt;
      md_rt_qp_s1   <= md_rt_in_qp;
      md_rt_satd_s1 <= md_rt_in_satd;
      md_rt_sb_s1   <= md_rt_in_sb;
    end
  end

  // ---------------------------------------------------------------------------------------
  // s2: len_se of each component (0 for an element that is not coded)
  // ---------------------------------------------------------------------------------------
  reg                 md_rt_v_s2;
  reg     [ 16*5-1:0] md_rt_len_s2;
  reg     [16*15-1:0] md_rt_d_s2;
  reg     [      3:0] md_rt_mbt_s2;
  reg     [  4*4-1:0] md_rt_sub_s2;
  reg     [      5:0] md_rt_qp_s2;
  reg     [     19:0] md_rt_satd_s2;
  reg     [ SB_W-1:0] md_rt_sb_s2;

  reg     [ 16*5-1:0] md_rt_len_nxt;
  integer             kl;
  always @* begin
    for (kl = 0; kl < 16; kl = kl + 1) begin
      md_rt_len_nxt[kl*5 +: 5] = md_rt_use_s1[kl/2] ? len_se15(md_rt_d_s1[kl*15 +: 15]) : 5'd0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_rt_v_s2 <= 1'b0;
    end else begin
      md_rt_v_s2 <= md_rt_v_s1;
    end
  end

  always @(posedge clk) begin
    if (md_rt_v_s1) begin
      md_rt_len_s2  <= md_rt_len_nxt;
      md_rt_d_s2    <= md_rt_d_s1;
      md_rt_mbt_s2  <= md_rt_mbt_s1;
      md_rt_sub_s2  <= md_rt_sub_s1;
      md_rt_qp_s2   <= md_rt_qp_s1;
      md_rt_satd_s2 <= md_rt_satd_s1;
      md_rt_sb_s2   <= md_rt_sb_s1;
    end
  end

  // ---------------------------------------------------------------------------------------
  // s3: bits per partition and R; LR input
  // ---------------------------------------------------------------------------------------
  reg     [4*8-1:0] md_rt_pb_nxt;
  reg     [    9:0] md_rt_r_nxt;
  integer           kp;
  always @* begin
    md_rt_r_nxt = {6'd0, md_rt_mbt_s2};
    for (kp = 0; kp < 4; kp = kp + 1) begin
      md_rt_pb_nxt[kp*8 +: 8] = {4'd0, md_rt_sub_s2[4*kp +: 4]} +
        {3'd0, md_rt_len_s2[(4*kp+0)*5 +: 5]} + {3'd0, md_rt_len_s2[(4*kp+1)*5 +: 5]} +
        {3'd0, md_rt_len_s2[(4*kp+2)*5 +: 5]} + {3'd0, md_rt_len_s2[(4*kp+3)*5 +: 5]};
      md_rt_r_nxt = md_rt_r_nxt + {2'd0, md_rt_pb_nxt[kp*8 +: 8]};
    end
  end

  reg             md_rt_v_s3;
  reg [16*15-1:0] md_rt_d_s3;
  reg [  4*8-1:0] md_rt_pb_s3;
  reg [      9:0] md_rt_r_s3;
  reg [     19:0] md_rt_satd_s3;
  reg [ SB_W-1:0] md_rt_sb_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_rt_v_s3 <= 1'b0;
    end else begin
      md_rt_v_s3 <= md_rt_v_s2;
    end
  end

  always @(posedge clk) begin
    if (md_rt_v_s2) begin
      md_rt_d_s3    <= md_rt_d_s2;
      md_rt_pb_s3   <= md_rt_pb_nxt;
      md_rt_r_s3    <= md_rt_r_nxt;
      md_rt_satd_s3 <= md_rt_satd_s2;
      md_rt_sb_s3   <= md_rt_sb_s2;
    end
  end

  // ---------------------------------------------------------------------------------------
  // s4: LR(QP, R) (fv_md_lr registers it); the other fields wait one stage
  // ---------------------------------------------------------------------------------------
  wire        md_rt_lr_v;
  wire [19:0] md_rt_lr;
  reg  [ 5:0] md_rt_qp_s3;

  always @(posedge clk) begin
    if (md_rt_v_s2) begin
      md_rt_qp_s3 <= md_rt_qp_s2;
    end
  end

  fv_md_lr #(
    .R_W   (10),
    .COST_W(20)
  ) u_lr (
    .clk            (clk),
    .rst_n          (rst_n),
    .md_lr_in_valid (md_rt_v_s3),
    .md_lr_in_qp    (md_rt_qp_s3),
    .md_lr_in_bits  (md_rt_r_s3),
    .md_lr_out_valid(md_rt_lr_v),
    .md_lr_out_cost (md_rt_lr)
  );

  reg [16*15-1:0] md_rt_d_s4;
  reg [  4*8-1:0] md_rt_pb_s4;
  reg [      9:0] md_rt_r_s4;
  reg [     19:0] md_rt_satd_s4;
  reg [ SB_W-1:0] md_rt_sb_s4;

  always @(posedge clk) begin
    if (md_rt_v_s3) begin
      md_rt_d_s4    <= md_rt_d_s3;
      md_rt_pb_s4   <= md_rt_pb_s3;
      md_rt_r_s4    <= md_rt_r_s3;
      md_rt_satd_s4 <= md_rt_satd_s3;
      md_rt_sb_s4   <= md_rt_sb_s3;
    end
  end

  // ---------------------------------------------------------------------------------------
  // s5: J = SATD + LR, saturating
  // ---------------------------------------------------------------------------------------
  wire [20:0] md_rt_j = {1'b0, md_rt_satd_s4} + {1'b0, md_rt_lr};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_rt_out_valid <= 1'b0;
    end else begin
      md_rt_out_valid <= md_rt_lr_v;
    end
  end

  always @(posedge clk) begin
    if (md_rt_lr_v) begin
      md_rt_out_mvd   <= md_rt_d_s4;
      md_rt_out_pbits <= md_rt_pb_s4;
      md_rt_out_rate  <= md_rt_r_s4;
      md_rt_out_cost  <= md_rt_j[20] ? 20'hFFFFF : md_rt_j[19:0];
      md_rt_out_sb    <= md_rt_sb_s4;
    end
  end

endmodule
