// fv_tq_bits: length bound of one residual_block_cavlc (doc/algorithms-coding.rst, The I_PCM
//   bound, BLK), one block per cycle.
// Function: from the block's levels in coding order computes TotalCoeff, TrailingOnes and
//   BLK = CT + TrailingOnes + exact level_prefix/level_suffix lengths (suffixLength adaptation
//   of clause 9.2.2) + exact total_zeros length + exact run_before lengths. CT is the exact
//   coeff_token length for chroma DC (nC = -1) and otherwise the longest of the four nC columns
//   of Table 9-5 for (TotalCoeff, TrailingOnes). Levels must lie within +-2063 (the clamp).
// Kinds: 0 = 16 coefficients; 1 = 15 coefficients (Intra16x16 AC, chroma AC: scan indices
//   1..15 presented at positions 0..14, position 15 zero); 2 = chroma DC (positions 0..3).
// Stages: 1 magnitudes; 1b counts, trailing-one flags, zeros (trees, no chain over the
//   positions); 2 TrailingOnes, levelCode; 3 suffixLength chain over positions 15..8,
//   run_before and total_zeros lengths, coeff_token; 4 chain over 7..0; 5 level lengths;
//   6 sum (adder trees).
// Latency: 7 cycles, fully pipelined, no back-pressure.
// Handshakes: tq_in_valid / tq_out_valid; tq_in_sb travels with the block.
// Reset: rst_n clears the valid pipeline; data registers load with valid only.
module fv_tq_bits #(
  parameter integer LW   = 16,  // level width, signed
  parameter integer SB_W = 1    // sideband width
) (
  // Clock and reset
  input  wire             clk,           // clock
  input  wire             rst_n,         // reset, active low, asynchronous
  // Input block
  input  wire             tq_in_valid,   // block present
  input  wire [16*LW-1:0] tq_in_level,   // levels in coding order, position k at [k*LW +: LW]
  input  wire [      1:0] tq_in_kind,    // 0: 16 coefficients, 1: 15, 2: chroma DC
  input  wire [ SB_W-1:0] tq_in_sb,      // sideband
  // Output
  output wire             tq_out_valid,  // result present
  output wire [      9:0] tq_out_bits,   // BLK, bits
  output wire [      4:0] tq_out_tc,     // TotalCoeff
  output wire [ SB_W-1:0] tq_out_sb      // sideband
);

  localparam [1:0] KIND_15 = 2'd1;
  localparam [1:0] KIND_CDC = 2'd2;

  generate
    if ((LW < 13) || (SB_W < 1)) begin : g_bad_param
      $error("fv_tq_bits: LW must be at least 13 and SB_W at least 1");
    end
  endgenerate

  // Longest coeff_token over the four nC columns of Table 9-5
  function automatic [4:0] ct_max;
    input [4:0] tc;
    input [1:0] t1;
    reg [19:0] row;  // lengths for T1 = 3, 2, 1, 0 (five bits each)
    begin
      case (tc)
        5'd0:    row = {5'd0, 5'd0, 5'd0, 5'd6};
        5'd1:    row = {5'd0, 5'd0, 5'd6, 5'd6};
        5'd2:    row = {5'd0, 5'd6, 5'd6, 5'd8};
        5'd3:    row = {5'd6, 5'd7, 5'd8, 5'd9};
        5'd4:    row = {5'd6, 5'd8, 5'd9, 5'd10};
        5'd5:    row = {5'd7, 5'd9, 5'd10, 5'd11};
        5'd6:    row = {5'd8, 5'd10, 5'd11, 5'd13};
        5'd7:    row = {5'd9, 5'd11, 5'd13, 5'd13};
        5'd8:    row = {5'd10, 5'd13, 5'd13, 5'd13};
        5'd9:    row = {5'd11, 5'd13, 5'd14, 5'd14};
        5'd10:   row = {5'd13, 5'd14, 5'd14, 5'd14};
        5'd11:   row = {5'd14, 5'd14, 5'd15, 5'd15};
        5'd12:   row = {5'd14, 5'd15, 5'd15, 5'd15};
        5'd13:   row = {5'd15, 5'd15, 5'd15, 5'd16};
        5'd14:   row = {5'd15, 5'd16, 5'd16, 5'd16};
        default: row = {5'd16, 5'd16, 5'd16, 5'd16};
      endcase
      ct_max = row[{1'b0, t1, 2'b00} + {3'b000, t1} +: 5];
    end
  endfunction

  // Exact coeff_token length for chroma DC, nC = -1
  function automatic [4:0] ct_cdc;
    input [4:0] tc;
    input [1:0] t1;
    reg [19:0] row;
    begin
      case (tc)
        5'd0:    row = {5'd0, 5'd0, 5'd0, 5'd2};
        5'd1:    row = {5'd0, 5'd0, 5'd1, 5'd6};
        5'd2:    row = {5'd0, 5'd3, 5'd6, 5'd6};
        5'd3:    row = {5'd6, 5'd7, 5'd7, 5'd6};
        default: row = {5'd7, 5'd8, 5'd8, 5'd6};
      endcase
      ct_cdc = row[{1'b0, t1, 2'b00} + {3'b000, t1} +: 5];
    end
  endfunction

  // total_zeros length, Tables 9-7 and 9-8 (tzVlcIndex = TotalCoeff 1..15)
  function automatic [3:0] tz_len;
    input [4:0] tc;
    input [3:0] tz;
    reg [63:0] row;  // nibble k: length for total_zeros = k
    begin
      case (tc)
        5'd1:    row = 64'h9998877665544331;
        5'd2:    row = 64'h0666655444433333;
        5'd3:    row = 64'h0065655433443334;
        5'd4:    row = 64'h0005554343334435;
        5'd5:    row = 64'h0000545433333444;
        5'd6:    row = 64'h0000063433333356;
        5'd7:    row = 64'h0000006343233356;
        5'd8:    row = 64'h0000000633223546;
        5'd9:    row = 64'h0000000052322466;
        5'd10:   row = 64'h0000000004222355;
        5'd11:   row = 64'h0000000000313344;
        5'd12:   row = 64'h0000000000031244;
        5'd13:   row = 64'h0000000000002133;
        5'd14:   row = 64'h0000000000000122;
        5'd15:   row = 64'h0000000000000011;
        default: row = 64'h0;
      endcase
      tz_len = row[{tz, 2'b00} +: 4];
    end
  endfunction

  // total_zeros length for chroma DC, Table 9-9a
  function automatic [3:0] tz_cdc;
    input [4:0] tc;
    input [1:0] tz;
    reg [15:0] row;
    begin
      case (tc)
        5'd1:    row = 16'h3321;
        5'd2:    row = 16'h0221;
        5'd3:    row = 16'h0011;
        default: row = 16'h0;
      endcase
      tz_cdc = row[{tz, 2'b00} +: 4];
    end
  endfunction

  // run_before length, Table 9-10 (zerosLeft 1..6, 7 for more than 6)
  function automatic [3:0] rb_len;
    input [2:0] zl;
    input [3:0] run;
    reg [63:0] row;
    begin
      case (zl)
        3'd1:    row = 64'h0000000000000011;
        3'd2:    row = 64'h0000000000000221;
        3'd3:    row = 64'h0000000000002222;
        3'd4:    row = 64'h0000000000033222;
        3'd5:    row = 64'h0000000000333322;
        3'd6:    row = 64'h0000000003333332;
        default: row = 64'h0ba9876543333333;
      endcase
      rb_len = row[{run, 2'b00} +: 4];
    end
  endfunction

  // suffixLength after coding a level (clause 9.2.2.1)
  function automatic [2:0] sl_next;
    input [2:0] sl;
    input act;  // position holds a level that is not a trailing one
    input [4:0] gt;  // gt[k]: magnitude > 3 << k
    reg [2:0] s1;
    begin
      s1 = (sl == 3'd0) ? 3'd1 : sl;
      if (!act) begin
        sl_next = sl;
      end else if ((s1 < 3'd6) && gt[s1-3'd1]) begin
        sl_next = s1 + 3'd1;
      end else begin
        sl_next = s1;
      end
    end
  endfunction

  // level_prefix + level_suffix length of levelCode lc coded with suffixLength sl
  function automatic [4:0] lvl_len;
    input [12:0] lc;
    input [2:0] sl;
    reg [12:0] pfx;
    begin
      pfx = lc >> sl;
      if (sl == 3'd0) begin
        lvl_len = (lc < 13'd14) ? (lc[4:0] + 5'd1) : (lc < 13'd30) ? 5'd19 : 5'd28;
      end else begin
        lvl_len = (pfx < 13'd15) ? (pfx[4:0] + 5'd1 + {2'd0, sl}) : 5'd28;
      end
    end
  endfunction


  // Population count of 16 bits as an adder tree
  function automatic [4:0] pop16;
    input [15:0] x;
    reg     [15:0] p2;  // eight 2-bit sums
    reg     [11:0] p4;  // four 3-bit sums
    reg     [ 7:0] p8;  // two 4-bit sums
    integer        i;
    begin
      for (i = 0; i < 8; i = i + 1) begin
        p2[2*i +: 2] = {1'b0, x[2*i]} + {1'b0, x[2*i+1]};
      end
      for (i = 0; i < 4; i = i + 1) begin
        p4[3*i +: 3] = {1'b0, p2[4*i +: 2]} + {1'b0, p2[4*i+2 +: 2]};
      end
      for (i = 0; i < 2; i = i + 1) begin
        p8[4*i +: 4] = {1'b0, p4[6*i +: 3]} + {1'b0, p4[6*i+3 +: 3]};
      end
      pop16 = {1'b0, p8[3:0]} + {1'b0, p8[7:4]};
    end
  endfunction

  // Highest set bit as one-hot: x & ~(suffix OR of the bits above), log depth
  function automatic [15:0] hi_onehot;
    input [15:0] x;
    reg [15:0] q;
    begin
      q         = x;
      q         = q | (q >> 1);
      q         = q | (q >> 2);
      q         = q | (q >> 4);
      q         = q | (q >> 8);
      hi_onehot = x & ~(q >> 1);
    end
  endfunction

  // Binary position of a one-hot vector (0 for an empty vector)
  function automatic [3:0] onehot_pos;
    input [15:0] h;
    begin
      onehot_pos[0] = |(h & 16'hAAAA);
      onehot_pos[1] = |(h & 16'hCCCC);
      onehot_pos[2] = |(h & 16'hF0F0);
      onehot_pos[3] = |(h & 16'hFF00);
    end
  endfunction

  // Sum of sixteen 5-bit values as an adder tree
  function automatic [8:0] sum16x5;
    input [79:0] x;
    reg     [47:0] s2;  // eight 6-bit sums
    reg     [27:0] s4;  // four 7-bit sums
    reg     [15:0] s8;  // two 8-bit sums
    integer        i;
    begin
      for (i = 0; i < 8; i = i + 1) begin
        s2[6*i +: 6] = {1'b0, x[10*i +: 5]} + {1'b0, x[10*i+5 +: 5]};
      end
      for (i = 0; i < 4; i = i + 1) begin
        s4[7*i +: 7] = {1'b0, s2[12*i +: 6]} + {1'b0, s2[12*i+6 +: 6]};
      end
      for (i = 0; i < 2; i = i + 1) begin
        s8[8*i +: 8] = {1'b0, s4[14*i +: 7]} + {1'b0, s4[14*i+7 +: 7]};
      end
      sum16x5 = {1'b0, s8[7:0]} + {1'b0, s8[15:8]};
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // Stage 1: magnitudes and signs
  reg                tq_valid_s1;
  reg     [    15:0] tq_nz_s1;
  reg     [    15:0] tq_neg_s1;
  reg     [   191:0] tq_mag_s1;  // 12 bits per position
  reg     [     1:0] tq_kind_s1;
  reg     [SB_W-1:0] tq_sb_s1;
  reg     [   191:0] tq_mag_nxt1;
  reg     [    15:0] tq_nz_nxt1;
  reg     [    15:0] tq_neg_nxt1;
  integer            k1;
  always @* begin
    for (k1 = 0; k1 < 16; k1 = k1 + 1) begin : g_s1
      reg [LW-1:0] lv;
      reg [LW-1:0] mg;
      lv                       = tq_in_level[k1*LW +: LW];
      mg                       = lv[LW-1] ? (~lv + 1'b1) : lv;
      tq_mag_nxt1[k1*12 +: 12] = (mg[LW-1:12] != 0) ? 12'hfff : mg[11:0];
      tq_nz_nxt1[k1]           = (lv != {LW{1'b0}});
      tq_neg_nxt1[k1]          = lv[LW-1];
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stage 1b: position-parallel counts (popcount trees, OR trees and priority encoders, so that
  // no chain runs across the 16 positions): TotalCoeff, trailing-one flags, zeros below each
  // position, the zero run directly below it, total_zeros
  reg                tq_valid_s1b;
  reg     [    15:0] tq_nz_s1b;
  reg     [    15:0] tq_t1f_s1b;  // trailing one at the position
  reg     [    15:0] tq_neg_s1b;
  reg     [   191:0] tq_mag_s1b;
  reg     [     4:0] tq_tc_s1b;
  reg     [     3:0] tq_tz_s1b;
  reg     [    15:0] tq_rbc_s1b;
  reg     [    47:0] tq_zl_s1b;
  reg     [    63:0] tq_run_s1b;
  reg     [     1:0] tq_kind_s1b;
  reg     [SB_W-1:0] tq_sb_s1b;
  reg     [    15:0] s1b_one;
  reg     [    15:0] s1b_t1f;
  reg     [    15:0] s1b_rbc;
  reg     [    47:0] s1b_zl;
  reg     [    63:0] s1b_run;
  reg     [     3:0] s1b_tz;
  reg     [     4:0] s1b_tc;
  integer            k1b;
  always @* begin : p_s1b
    reg [15:0] above;  // positions above k1b
    reg [15:0] below;  // positions below k1b
    reg [ 4:0] nab;  // nonzero levels above
    reg [ 4:0] nbe;  // nonzero levels below
    reg [ 4:0] zbe;  // zero positions below
    reg [ 3:0] hpos;  // highest nonzero position below
    reg [ 3:0] hi;  // highest nonzero position
    reg [ 3:0] run;
    for (k1b = 0; k1b < 16; k1b = k1b + 1) begin
      s1b_one[k1b] = (tq_mag_s1[k1b*12 +: 12] == 12'd1);
    end
    s1b_tc = pop16(tq_nz_s1);
    hi     = onehot_pos(hi_onehot(tq_nz_s1));
    for (k1b = 0; k1b < 16; k1b = k1b + 1) begin
      above = ~((16'd2 << k1b) - 16'd1);
      below = (16'd1 << k1b) - 16'd1;
      nab = pop16(tq_nz_s1 & above);
      nbe = pop16(tq_nz_s1 & below);
      zbe = k1b[4:0] - nbe;
      hpos = onehot_pos(hi_onehot(tq_nz_s1 & below));
      // the run lies in 0..14, so four-bit arithmetic is exact
      run = (nbe == 5'd0) ? k1b[3:0] : (k1b[3:0] - hpos - 4'd1);
      // trailing one: magnitude 1, fewer than three nonzero levels above, none of them above 1
      s1b_t1f[k1b] = tq_nz_s1[k1b] && s1b_one[k1b] && (nab < 5'd3) &&
                     ((tq_nz_s1 & ~s1b_one & above) == 16'd0);
      s1b_zl[k1b*3 +: 3] = (zbe > 5'd7) ? 3'd7 : zbe[2:0];
      s1b_run[k1b*4 +: 4] = run;
      s1b_rbc[k1b] = tq_nz_s1[k1b] && (nbe != 5'd0) && (zbe != 5'd0);
    end
    // total_zeros = hi + 1 - TotalCoeff lies in 0..15, so four-bit arithmetic is exact
    s1b_tz = (s1b_tc == 5'd0) ? 4'd0 : (hi - s1b_tc[3:0] + 4'd1);
  end

  // ---------------------------------------------------------------------------------------
  // Stage 2: TrailingOnes, levelCode (first non-trailing level reduced by 2 when
  // TrailingOnes < 3), suffixLength thresholds
  reg                tq_valid_s2;
  reg     [     4:0] tq_tc_s2;
  reg     [     1:0] tq_t1_s2;
  reg     [    15:0] tq_nt_s2;  // level that is not a trailing one
  reg     [   207:0] tq_lc_s2;  // 13 bits per position
  reg     [    79:0] tq_gt_s2;  // 5 threshold bits per position
  reg     [     2:0] tq_sl0_s2;  // initial suffixLength
  reg     [     3:0] tq_tz_s2;  // total_zeros
  reg     [    15:0] tq_rbc_s2;  // run_before coded at the position
  reg     [    47:0] tq_zl_s2;  // min(zerosLeft, 7), 3 bits per position
  reg     [    63:0] tq_run_s2;  // run_before, 4 bits per position
  reg     [     1:0] tq_kind_s2;
  reg     [SB_W-1:0] tq_sb_s2;
  reg     [     1:0] s2_t1;
  reg     [    15:0] s2_nt;
  reg     [   207:0] s2_lc;
  reg     [    79:0] s2_gt;
  wire    [     4:0] s2_t1p = pop16(tq_t1f_s1b);  // at most 3
  wire               s2_t1p_unused = &{1'b0, s2_t1p[4:2]};
  integer            k2;
  integer            j2;
  always @* begin : p_s2
    reg [15:0] above;
    reg [11:0] mg;
    reg [12:0] lc;
    reg        first;
    s2_t1 = s2_t1p[1:0];
    s2_nt = tq_nz_s1b & ~tq_t1f_s1b;
    for (k2 = 0; k2 < 16; k2 = k2 + 1) begin
      above = ~((16'd2 << k2) - 16'd1);
      mg    = tq_mag_s1b[k2*12 +: 12];
      first = s2_nt[k2] && ((s2_nt & above) == 16'd0);
      lc    = {mg - 12'd1, tq_neg_s1b[k2]};
      if (first && (s2_t1 != 2'd3)) lc = lc - 13'd2;
      s2_lc[k2*13 +: 13] = s2_nt[k2] ? lc : 13'd0;
      for (j2 = 0; j2 < 5; j2 = j2 + 1) begin
        s2_gt[k2*5+j2] = (mg > (12'd3 << j2));
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stage 3: suffixLength chain over positions 15..8; run_before, total_zeros, coeff_token
  reg                tq_valid_s3;
  reg     [    23:0] tq_sl_s3;  // suffixLength in force at positions 8..15 (3 bits each)
  reg     [     2:0] tq_slc_s3;  // suffixLength after position 8
  reg     [   207:0] tq_lch_s3;  // levelCode at all positions (for stage 5)
  reg     [    15:0] tq_nt_s3;
  reg     [    39:0] tq_gt_s3;  // thresholds at positions 0..7
  reg     [    63:0] tq_rbl_s3;  // run_before length per position
  reg     [     3:0] tq_tzl_s3;  // total_zeros length
  reg     [     4:0] tq_ctl_s3;  // coeff_token length bound
  reg     [     1:0] tq_t1_s3;
  reg     [     4:0] tq_tc_s3;
  reg     [SB_W-1:0] tq_sb_s3;
  reg     [    23:0] s3_sl;
  reg     [     2:0] s3_slc;
  reg     [    63:0] s3_rbl;
  reg     [     3:0] s3_tzl;
  reg     [     4:0] s3_ctl;
  reg     [     4:0] s3_maxn;
  integer            k3;
  always @* begin : p_s3
    reg [2:0] sl;
    sl = tq_sl0_s2;
    for (k3 = 15; k3 >= 8; k3 = k3 - 1) begin
      s3_sl[(k3-8)*3 +: 3] = sl;
      sl                   = sl_next(sl, tq_nt_s2[k3], tq_gt_s2[k3*5 +: 5]);
    end
    s3_slc = sl;
    for (k3 = 0; k3 < 16; k3 = k3 + 1) begin
      s3_rbl[k3*4 +: 4] = tq_rbc_s2[k3] ? rb_len(tq_zl_s2[k3*3 +: 3], tq_run_s2[k3*4 +: 4]) : 4'd0;
    end
    s3_maxn = (tq_kind_s2 == KIND_CDC) ? 5'd4 : (tq_kind_s2 == KIND_15) ? 5'd15 : 5'd16;
    if ((tq_tc_s2 == 5'd0) || (tq_tc_s2 == s3_maxn)) begin
      s3_tzl = 4'd0;
    end else if (tq_kind_s2 == KIND_CDC) begin
      s3_tzl = tz_cdc(tq_tc_s2, tq_tz_s2[1:0]);
    end else begin
      s3_tzl = tz_len(tq_tc_s2, tq_tz_s2);
    end
    s3_ctl = (tq_kind_s2 == KIND_CDC) ? ct_cdc(tq_tc_s2, tq_t1_s2) : ct_max(tq_tc_s2, tq_t1_s2);
  end

  // ---------------------------------------------------------------------------------------
  // Stage 4: suffixLength chain over positions 7..0; run_before sum
  reg                tq_valid_s4;
  reg     [    47:0] tq_sl_s4;  // suffixLength in force at every position
  reg     [   207:0] tq_lc_s4;
  reg     [    15:0] tq_nt_s4;
  reg     [     7:0] tq_rbs_s4;  // sum of run_before lengths
  reg     [     3:0] tq_tzl_s4;
  reg     [     4:0] tq_ctl_s4;
  reg     [     1:0] tq_t1_s4;
  reg     [     4:0] tq_tc_s4;
  reg     [SB_W-1:0] tq_sb_s4;
  reg     [    23:0] s4_sl;
  reg     [     7:0] s4_rbs;
  reg     [    79:0] s4_rbl5;
  reg     [     8:0] s4_rbs9;  // at most 15 x 11, the top bit stays 0
  wire               s4_rbs_unused = &{1'b0, s4_rbs9[8]};
  integer            k4;
  always @* begin : p_s4
    reg [2:0] sl;
    sl = tq_slc_s3;
    for (k4 = 7; k4 >= 0; k4 = k4 - 1) begin
      s4_sl[k4*3 +: 3] = sl;
      sl               = sl_next(sl, tq_nt_s3[k4], tq_gt_s3[k4*5 +: 5]);
    end
    for (k4 = 0; k4 < 16; k4 = k4 + 1) begin
      s4_rbl5[k4*5 +: 5] = {1'b0, tq_rbl_s3[k4*4 +: 4]};
    end
    s4_rbs9 = sum16x5(s4_rbl5);
    s4_rbs  = s4_rbs9[7:0];
  end

  // ---------------------------------------------------------------------------------------
  // Stage 5: level lengths
  reg                tq_valid_s5;
  reg     [    79:0] tq_len_s5;  // 5 bits per position
  reg     [     7:0] tq_rbs_s5;
  reg     [     3:0] tq_tzl_s5;
  reg     [     4:0] tq_ctl_s5;
  reg     [     1:0] tq_t1_s5;
  reg     [     4:0] tq_tc_s5;
  reg     [SB_W-1:0] tq_sb_s5;
  reg     [    79:0] s5_len;
  integer            k5;
  always @* begin
    for (k5 = 0; k5 < 16; k5 = k5 + 1) begin
      s5_len[k5*5 +: 5] = tq_nt_s4[k5] ? lvl_len(tq_lc_s4[k5*13 +: 13], tq_sl_s4[k5*3 +: 3]) : 5'd0;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stage 6: total
  reg            tq_valid_s6;
  reg [     9:0] tq_bits_s6;
  reg [     4:0] tq_tc_s6;
  reg [SB_W-1:0] tq_sb_s6;
  reg [     9:0] s6_sum;
  always @* begin
    s6_sum = ({5'd0, tq_ctl_s5} + {8'd0, tq_t1_s5}) + ({6'd0, tq_tzl_s5} + {2'd0, tq_rbs_s5}) +
             {1'b0, sum16x5(tq_len_s5)};
  end

  // ---------------------------------------------------------------------------------------
  // Valid pipeline (control, reset)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tq_valid_s1  <= 1'b0;
      tq_valid_s1b <= 1'b0;
      tq_valid_s2  <= 1'b0;
      tq_valid_s3  <= 1'b0;
      tq_valid_s4  <= 1'b0;
      tq_valid_s5  <= 1'b0;
      tq_valid_s6  <= 1'b0;
    end else begin
      tq_valid_s1  <= tq_in_valid;
      tq_valid_s1b <= tq_valid_s1;
      tq_valid_s2  <= tq_valid_s1b;
      tq_valid_s3  <= tq_valid_s2;
      tq_valid_s4  <= tq_valid_s3;
      tq_valid_s5  <= tq_valid_s4;
      tq_valid_s6  <= tq_valid_s5;
    end
  end

  // Data registers, stages 1 and 2
  always @(posedge clk) begin
    if (tq_in_valid) begin
      tq_nz_s1   <= tq_nz_nxt1;
      tq_neg_s1  <= tq_neg_nxt1;
      tq_mag_s1  <= tq_mag_nxt1;
      tq_kind_s1 <= tq_in_kind;
      tq_sb_s1   <= tq_in_sb;
    end
    if (tq_valid_s1) begin
      tq_nz_s1b   <= tq_nz_s1;
      tq_t1f_s1b  <= s1b_t1f;
      tq_neg_s1b  <= tq_neg_s1;
      tq_mag_s1b  <= tq_mag_s1;
      tq_tc_s1b   <= s1b_tc;
      tq_tz_s1b   <= s1b_tz;
      tq_rbc_s1b  <= s1b_rbc;
      tq_zl_s1b   <= s1b_zl;
      tq_run_s1b  <= s1b_run;
      tq_kind_s1b <= tq_kind_s1;
      tq_sb_s1b   <= tq_sb_s1;
    end
    if (tq_valid_s1b) begin
      tq_tc_s2   <= tq_tc_s1b;
      tq_t1_s2   <= s2_t1;
      tq_nt_s2   <= s2_nt;
      tq_lc_s2   <= s2_lc;
      tq_gt_s2   <= s2_gt;
      tq_sl0_s2  <= ((tq_tc_s1b > 5'd10) && (s2_t1 != 2'd3)) ? 3'd1 : 3'd0;
      tq_tz_s2   <= tq_tz_s1b;
      tq_rbc_s2  <= tq_rbc_s1b;
      tq_zl_s2   <= tq_zl_s1b;
      tq_run_s2  <= tq_run_s1b;
      tq_kind_s2 <= tq_kind_s1b;
      tq_sb_s2   <= tq_sb_s1b;
    end
  end

  // Data registers, stages 3 and 4
  always @(posedge clk) begin
    if (tq_valid_s2) begin
      tq_sl_s3  <= s3_sl;
      tq_slc_s3 <= s3_slc;
      tq_lch_s3 <= tq_lc_s2;
      tq_nt_s3  <= tq_nt_s2;
      tq_gt_s3  <= tq_gt_s2[39:0];
      tq_rbl_s3 <= s3_rbl;
      tq_tzl_s3 <= s3_tzl;
      tq_ctl_s3 <= s3_ctl;
      tq_t1_s3  <= tq_t1_s2;
      tq_tc_s3  <= tq_tc_s2;
      tq_sb_s3  <= tq_sb_s2;
    end
    if (tq_valid_s3) begin
      tq_sl_s4  <= {tq_sl_s3, s4_sl};
      tq_lc_s4  <= tq_lch_s3;
      tq_nt_s4  <= tq_nt_s3;
      tq_rbs_s4 <= s4_rbs;
      tq_tzl_s4 <= tq_tzl_s3;
      tq_ctl_s4 <= tq_ctl_s3;
      tq_t1_s4  <= tq_t1_s3;
      tq_tc_s4  <= tq_tc_s3;
      tq_sb_s4  <= tq_sb_s3;
    end
  end

  // Data registers, stages 5 and 6
  always @(posedge clk) begin
    if (tq_valid_s4) begin
      tq_len_s5 <= s5_len;
      tq_rbs_s5 <= tq_rbs_s4;
      tq_tzl_s5 <= tq_tzl_s4;
      tq_ctl_s5 <= tq_ctl_s4;
      tq_t1_s5  <= tq_t1_s4;
      tq_tc_s5  <= tq_tc_s4;
      tq_sb_s5  <= tq_sb_s4;
    end
    if (tq_valid_s5) begin
      tq_bits_s6 <= s6_sum;
      tq_tc_s6   <= tq_tc_s5;
      tq_sb_s6   <= tq_sb_s5;
    end
  end

  assign tq_out_valid = tq_valid_s6;
  assign tq_out_bits  = tq_bits_s6;
  assign tq_out_tc    = tq_tc_s6;
  assign tq_out_sb    = tq_sb_s6;

endmodule
