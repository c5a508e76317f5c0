// fv_sch_d16: belt offset of the next group from the motion reports (doc/belt.rst, belt
// position; doc/interfaces.rst, group-start event look-ahead).
// Function: one accumulator per frame tag. The MB sequencer arms it when a group of a P or B
//   frame starts (first position pos0, limit lim = pos0 + N - FV_BELT_AVG_EXCL); every motion
//   report of the tag with pos0 <= POS < lim adds, per list X, mvy of the top-left 4x4 block
//   to s_X and 1 to n_X when the MB is inter in its final form and predFlagLX = 1. The report
//   with POS = lim - 1 (or the arm itself when lim <= pos0) completes the group; a shared
//   four-stage pipeline then forms q = |{k in 1..6 : |s| >= 32 n (2k - 1)}| per list and
//   d16 = sign(s) q, written with d16_ok into the channel's registers (the context RAM fields
//   D16_L0 and D16_L1 of doc/formats.rst).
// Latency: last counted report to d16_ok 6 cycles (one more per tag completing at once).
// Handshakes: events only (seq_arm_*, nbr_sch_mot_*, every report is taken).
module fv_sch_d16 #(
  parameter integer NUM_CH           = 8,       // channels (descriptor rings)
  parameter integer MAX_WIDTH        = 4096,    // coded width limit, luma pixels
  parameter integer MAX_HEIGHT       = 2304,    // coded height limit, luma pixels
  parameter integer P_SR_X           = 128,     // P search range, +/- full-pel
  parameter integer P_SR_Y           = 64,
  parameter integer B_SR_X           = 64,      // B search range per reference
  parameter integer B_SR_Y           = 32,
  parameter integer IME_CAND         = 16,      // coarse candidates per cycle
  parameter integer RFC_BANKS        = 16,      // belt banks (4x4 partitions)
  parameter integer BELT_BYTES       = 131072,  // luma belt store, bytes
  parameter integer P_BELT_ROWS      = 256,     // P belt, rows x pixels
  parameter integer P_BELT_COLS      = 512,
  parameter integer B_BELT_ROWS      = 160,     // B belts (L0, L1), each rows x pixels
  parameter integer B_BELT_COLS      = 400,
  parameter integer GROUP_ROWS       = 4,       // MB rows per group
  parameter integer GROUP_SKEW       = 2,       // wavefront skew, MB columns
  parameter integer ROWS_IN_TURN     = 0,       // 1: the rows of a group are coded in turn
  parameter integer AXI_DATA_W       = 128,     // AXI data bus width, bits
  parameter integer AXI_ADDR_W       = 40,      // AXI address width, bits
  parameter integer AXI_ID_W         = 4,       // AXI ID width, bits
  parameter integer MAX_RD_OUT       = 32,      // AXI reads outstanding
  parameter integer MAX_WR_OUT       = 16,      // AXI writes outstanding
  parameter integer FRAMES_IN_FLIGHT = 4        // frames in the pipeline at once
) (
  clk,
  rst_n,
  seq_arm_valid,
  seq_arm_tag,
  seq_arm_ch,
  seq_arm_pos0,
  seq_arm_lim,
  seq_arm_zero,
  nbr_sch_mot_valid,
  nbr_sch_mot_data,
  d16_l0,
  d16_l1,
  d16_ok
);

  // Configuration constants under their CFG_* names for the include files
  /* verilator lint_off UNUSEDPARAM */  // waiver: the include scheme maps every CFG_* name
  localparam integer CFG_NUM_CH = NUM_CH;
  localparam integer CFG_MAX_WIDTH = MAX_WIDTH;
  localparam integer CFG_MAX_HEIGHT = MAX_HEIGHT;
  localparam integer CFG_P_SR_X = P_SR_X;
  localparam integer CFG_P_SR_Y = P_SR_Y;
  localparam integer CFG_B_SR_X = B_SR_X;
  localparam integer CFG_B_SR_Y = B_SR_Y;
  localparam integer CFG_IME_CAND = IME_CAND;
  localparam integer CFG_RFC_BANKS = RFC_BANKS;
  localparam integer CFG_BELT_BYTES = BELT_BYTES;
  localparam integer CFG_P_BELT_ROWS = P_BELT_ROWS;
  localparam integer CFG_P_BELT_COLS = P_BELT_COLS;
  localparam integer CFG_B_BELT_ROWS = B_BELT_ROWS;
  localparam integer CFG_B_BELT_COLS = B_BELT_COLS;
  localparam integer CFG_GROUP_ROWS = GROUP_ROWS;
  localparam integer CFG_GROUP_SKEW = GROUP_SKEW;
  localparam integer CFG_ROWS_IN_TURN = ROWS_IN_TURN;
  localparam integer CFG_AXI_DATA_W = AXI_DATA_W;
  localparam integer CFG_AXI_ADDR_W = AXI_ADDR_W;
  localparam integer CFG_AXI_ID_W = AXI_ID_W;
  localparam integer CFG_MAX_RD_OUT = MAX_RD_OUT;
  localparam integer CFG_MAX_WR_OUT = MAX_WR_OUT;
  localparam integer CFG_FRAMES_IN_FLIGHT = FRAMES_IN_FLIGHT;
  /* verilator lint_on UNUSEDPARAM */
  `include "fv_cfg_derived.vh"
  `include "fv_defs.vh"
  `include "fv_if.vh"

  localparam integer PW1 = FV_POS_W + 1;  // position with a sign
  localparam integer SW = 26;  // signed sum of quarter-pel mvy (|s| < 2^23)
  localparam integer NW = 11;  // MB count (n <= 1,024)
  localparam integer TW = 21;  // thresholds 32 n (2k - 1) < 2^19

  // Clock and reset
  input wire clk;  // core clock
  input wire rst_n;  // core reset, active low
  // Arm (MB sequencer)
  input wire seq_arm_valid;  // pulse: a group starts
  input wire [FV_TAG_W-1:0] seq_arm_tag;
  input wire [FV_CH_W-1:0] seq_arm_ch;
  input wire [FV_POS_W-1:0] seq_arm_pos0;
  input wire [PW1-1:0] seq_arm_lim;
  input wire seq_arm_zero;  // no MB counts
  // Motion reports (nbr)
  input wire nbr_sch_mot_valid;
  input wire [FV_MOT_W-1:0] nbr_sch_mot_data;
  // Belt offsets per channel
  output wire [NUM_CH*4-1:0] d16_l0;
  output wire [NUM_CH*4-1:0] d16_l1;
  output wire [NUM_CH-1:0] d16_ok;

  integer                         i1;  // loop index of one always block
  integer                         i2;  // loop index of one always block
  integer                         i3;  // loop index of one always block
  integer                         i4;  // loop index of one always block
  integer                         k4;  // loop index of one always block
  integer                         i7;  // loop index of one always block

  // ---- Per-tag accumulators ----------------------------------------------------------------
  reg     [         FV_TAG_N-1:0] ac_arm_q;  // accumulating
  reg     [         FV_TAG_N-1:0] ac_done_q;  // complete, waiting for the pipeline
  reg     [ FV_TAG_N*FV_CH_W-1:0] ac_ch_q;  // channel
  reg     [FV_TAG_N*FV_POS_W-1:0] ac_p0_q;  // first position of the group
  reg     [     FV_TAG_N*PW1-1:0] ac_lim_q;  // first position not counted
  reg     [      FV_TAG_N*SW-1:0] ac_s0_q;  // sum of mvy, L0
  reg     [      FV_TAG_N*SW-1:0] ac_s1_q;  // sum of mvy, L1
  reg     [      FV_TAG_N*NW-1:0] ac_n0_q;  // counted MBs, L0
  reg     [      FV_TAG_N*NW-1:0] ac_n1_q;  // counted MBs, L1
  // Array views of the flattened vectors (element e of V_v is V[e * W +: W]): a variable
  // index selects an element without index arithmetic.
  wire    [               SW-1:0] ac_s0_q_v                                        [0:FV_TAG_N-1];
  wire    [               SW-1:0] ac_s1_q_v                                        [0:FV_TAG_N-1];
  wire    [          FV_CH_W-1:0] ac_ch_q_v                                        [0:FV_TAG_N-1];
  wire    [               NW-1:0] ac_n1_q_v                                        [0:FV_TAG_N-1];
  wire    [               NW-1:0] ac_n0_q_v                                        [0:FV_TAG_N-1];
  genvar gv;
  generate
    for (gv = 0; gv < FV_TAG_N; gv = gv + 1) begin : g_view0
      assign ac_s0_q_v[gv] = ac_s0_q[gv*SW +: SW];
      assign ac_s1_q_v[gv] = ac_s1_q[gv*SW +: SW];
      assign ac_ch_q_v[gv] = ac_ch_q[gv*FV_CH_W +: FV_CH_W];
      assign ac_n1_q_v[gv] = ac_n1_q[gv*NW +: NW];
      assign ac_n0_q_v[gv] = ac_n0_q[gv*NW +: NW];
    end
  endgenerate

  wire [FV_TAG_W-1:0] m_tag = nbr_sch_mot_data[FV_MOT_TAG_LSB +: FV_MOT_TAG_W];
  wire [FV_POS_W-1:0] m_pos = nbr_sch_mot_data[FV_MOT_POS_LSB +: FV_MOT_POS_W];
  wire                m_inter = nbr_sch_mot_data[FV_MOT_INTER_LSB];
  wire [         1:0] m_pf = nbr_sch_mot_data[FV_MOT_PF_LSB +: FV_MOT_PF_W];
  wire [ FV_MV_W-1:0] m_mvy0 = nbr_sch_mot_data[FV_MOT_MVY_LSB +: FV_MOT_MVY_W];
  wire [ FV_MV_W-1:0] m_mvy1 = nbr_sch_mot_data[FV_MOT_MVY_LSB + FV_MOT_MVY_W +: FV_MOT_MVY_W];
  wire [      SW-1:0] m_ext0 = {{(SW - FV_MV_W) {m_mvy0[FV_MV_W-1]}}, m_mvy0};
  wire [      SW-1:0] m_ext1 = {{(SW - FV_MV_W) {m_mvy1[FV_MV_W-1]}}, m_mvy1};

  // Pipeline pick: lowest completed tag while the pipeline input is free
  reg                 pk_vld;
  reg  [FV_TAG_W-1:0] pk_tag;
  always @(*) begin
    pk_vld = 1'b0;
    pk_tag = {FV_TAG_W{1'b0}};
    for (i1 = FV_TAG_N - 1; i1 >= 0; i1 = i1 - 1) begin
      if (ac_done_q[i1]) begin
        pk_vld = 1'b1;
        pk_tag = i1[FV_TAG_W-1:0];
      end
    end
  end

  // Next state of ac_arm_q, ac_done_q
  reg [FV_TAG_N-1:0] ac_arm_q_nx;
  reg [FV_TAG_N-1:0] ac_done_q_nx;
  always @(*) begin
    ac_arm_q_nx  = ac_arm_q;
    ac_done_q_nx = ac_done_q;
    for (i2 = 0; i2 < FV_TAG_N; i2 = i2 + 1) begin
      if (pk_vld && (pk_tag == i2[FV_TAG_W-1:0])) begin
        ac_done_q_nx[i2] = 1'b0;
      end
      if (seq_arm_valid && (seq_arm_tag == i2[FV_TAG_W-1:0])) begin
        ac_arm_q_nx[i2]  = !seq_arm_zero;
        ac_done_q_nx[i2] = seq_arm_zero;
      end else if (nbr_sch_mot_valid && ac_arm_q[i2] && (m_tag == i2[FV_TAG_W-1:0]) &&
                   ({1'b0, m_pos} + 1'b1 == ac_lim_q[i2*PW1 +: PW1])) begin
        ac_arm_q_nx[i2]  = 1'b0;
        ac_done_q_nx[i2] = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ac_arm_q  <= {FV_TAG_N{1'b0}};
      ac_done_q <= {FV_TAG_N{1'b0}};
    end else begin
      ac_arm_q  <= ac_arm_q_nx;
      ac_done_q <= ac_done_q_nx;
    end
  end

  // Sums and counts: datapath registers, cleared by the arm
  always @(posedge clk) begin
    for (i3 = 0; i3 < FV_TAG_N; i3 = i3 + 1) begin
      if (seq_arm_valid && (seq_arm_tag == i3[FV_TAG_W-1:0])) begin
        ac_ch_q[i3*FV_CH_W +: FV_CH_W]   <= seq_arm_ch;
        ac_p0_q[i3*FV_POS_W +: FV_POS_W] <= seq_arm_pos0;
        ac_lim_q[i3*PW1 +: PW1]          <= seq_arm_lim;
        ac_s0_q[i3*SW +: SW]             <= {SW{1'b0}};
        ac_s1_q[i3*SW +: SW]             <= {SW{1'b0}};
        ac_n0_q[i3*NW +: NW]             <= {NW{1'b0}};
        ac_n1_q[i3*NW +: NW]             <= {NW{1'b0}};
      end else if (nbr_sch_mot_valid && ac_arm_q[i3] && (m_tag == i3[FV_TAG_W-1:0]) &&
                   (m_pos >= ac_p0_q[i3*FV_POS_W +: FV_POS_W]) &&
                   ({1'b0, m_pos} < ac_lim_q[i3*PW1 +: PW1]) && m_inter) begin
        if (m_pf[0]) begin
          ac_s0_q[i3*SW +: SW] <= ac_s0_q[i3*SW +: SW] + m_ext0;
          ac_n0_q[i3*NW +: NW] <= ac_n0_q[i3*NW +: NW] + 1'b1;
        end
        if (m_pf[1]) begin
          ac_s1_q[i3*SW +: SW] <= ac_s1_q[i3*SW +: SW] + m_ext1;
          ac_n1_q[i3*NW +: NW] <= ac_n1_q[i3*NW +: NW] + 1'b1;
        end
      end
    end
  end

  // ---- Rounding pipeline -------------------------------------------------------------------
  // Stage 1: |s|, sign, n and 3n per list; stage 2: the thresholds 32 n m for m = 1, 3, 5, 7,
  // 9, 11 (one add each); stage 3: the six comparisons; stage 4: q and d16 = sign(s) q.
  reg                p1_v_q;
  reg [ FV_CH_W-1:0] p1_ch_q;
  reg [         1:0] p1_neg_q;
  reg [    2*SW-1:0] p1_abs_q;
  reg [    2*NW-1:0] p1_n_q;
  reg [2*(NW+2)-1:0] p1_n3_q;
  reg                p2_v_q;
  reg [ FV_CH_W-1:0] p2_ch_q;
  reg [         1:0] p2_neg_q;
  reg [    2*SW-1:0] p2_abs_q;
  reg [   12*TW-1:0] p2_th_q;  // threshold 6 l + j
  reg [         1:0] p2_nz_q;  // n > 0 (n = 0 gives d16 = 0)
  reg                p3_v_q;
  reg [ FV_CH_W-1:0] p3_ch_q;
  reg [         1:0] p3_neg_q;
  reg [        11:0] p3_ge_q;  // |s| >= threshold 6 l + j
  reg                p4_v_q;
  reg [ FV_CH_W-1:0] p4_ch_q;
  reg [         7:0] p4_d16_q;  // L1 [7:4], L0 [3:0]
  reg [      SW-1:0] p_s                                     [0:1];
  reg [   12*TW-1:0] p_th;
  reg [        11:0] p_ge;
  reg [         2:0] p_q;
  reg [         7:0] p_d;
  reg [      TW-1:0] n32;
  reg [      TW-1:0] n96;

  always @(*) begin
    p_s[0] = ac_s0_q_v[pk_tag];
    p_s[1] = ac_s1_q_v[pk_tag];
    for (k4 = 0; k4 < 2; k4 = k4 + 1) begin
      n32                       = {5'd0, p1_n_q[k4*NW +: NW], 5'd0};
      n96                       = {3'd0, p1_n3_q[k4*(NW+2) +: NW+2], 5'd0};
      p_th[(6*k4 + 0)*TW +: TW] = n32;
      p_th[(6*k4 + 1)*TW +: TW] = n96;
      p_th[(6*k4 + 2)*TW +: TW] = {3'd0, p1_n_q[k4*NW +: NW], 7'd0} + n32;
      p_th[(6*k4 + 3)*TW +: TW] = {2'd0, p1_n_q[k4*NW +: NW], 8'd0} - n32;
      p_th[(6*k4 + 4)*TW +: TW] = {2'd0, p1_n_q[k4*NW +: NW], 8'd0} + n32;
      p_th[(6*k4 + 5)*TW +: TW] = {2'd0, p1_n_q[k4*NW +: NW], 8'd0} + n96;
    end
    for (k4 = 0; k4 < 2; k4 = k4 + 1) begin
      for (i4 = 0; i4 < 6; i4 = i4 + 1) begin
        p_ge[6*k4 + i4] = p2_nz_q[k4] && ({{(SW - TW) {1'b0}}, p2_th_q[(6*k4 + i4)*TW +: TW]} <=
                                       p2_abs_q[k4*SW +: SW]);
      end
    end
    p_d = 8'd0;
    for (k4 = 0; k4 < 2; k4 = k4 + 1) begin
      p_q = 3'd0;
      for (i4 = 0; i4 < 6; i4 = i4 + 1) begin
        if (p3_ge_q[6*k4 + i4]) begin
          p_q = i4[2:0] + 3'd1;
        end
      end
      p_d[4*k4 +: 4] = p3_neg_q[k4] ? (4'd0 - {1'b0, p_q}) : {1'b0, p_q};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_v_q <= 1'b0;
      p2_v_q <= 1'b0;
      p3_v_q <= 1'b0;
      p4_v_q <= 1'b0;
    end else begin
      p1_v_q <= pk_vld;
      p2_v_q <= p1_v_q;
      p3_v_q <= p2_v_q;
      p4_v_q <= p3_v_q;
    end
  end

  always @(posedge clk) begin
    p1_ch_q <= ac_ch_q_v[pk_tag];
    p1_neg_q <= {p_s[1][SW-1], p_s[0][SW-1]};
    p1_abs_q <= {
      (p_s[1][SW-1] ? (~p_s[1] + 1'b1) : p_s[1]), (p_s[0][SW-1] ? (~p_s[0] + 1'b1) : p_s[0])
    };
    p1_n_q <= {ac_n1_q_v[pk_tag], ac_n0_q_v[pk_tag]};
    p1_n3_q <= {
      ({1'b0, ac_n1_q_v[pk_tag], 1'b0} + {2'b00, ac_n1_q_v[pk_tag]}),
      ({1'b0, ac_n0_q_v[pk_tag], 1'b0} + {2'b00, ac_n0_q_v[pk_tag]})
    };
    p2_ch_q <= p1_ch_q;
    p2_neg_q <= p1_neg_q;
    p2_abs_q <= p1_abs_q;
    p2_th_q <= p_th;
    p2_nz_q <= {(p1_n_q[NW +: NW] != {NW{1'b0}}), (p1_n_q[0 +: NW] != {NW{1'b0}})};
    p3_ch_q <= p2_ch_q;
    p3_neg_q <= p2_neg_q;
    p3_ge_q <= p_ge;
    p4_ch_q <= p3_ch_q;
    p4_d16_q <= p_d;
  end

  // ---- Per-channel results -----------------------------------------------------------------
  reg [NUM_CH*4-1:0] d0_q;
  reg [NUM_CH*4-1:0] d1_q;
  reg [  NUM_CH-1:0] ok_q;
  // Next state of d0_q, d1_q, ok_q
  reg [NUM_CH*4-1:0] d0_q_nx;
  reg [NUM_CH*4-1:0] d1_q_nx;
  reg [  NUM_CH-1:0] ok_q_nx;
  always @(*) begin
    d0_q_nx = d0_q;
    d1_q_nx = d1_q;
    ok_q_nx = ok_q;
    for (i7 = 0; i7 < NUM_CH; i7 = i7 + 1) begin
      if (seq_arm_valid && (seq_arm_ch == i7[FV_CH_W-1:0])) begin
        ok_q_nx[i7] = 1'b0;
      end else if (p4_v_q && (p4_ch_q == i7[FV_CH_W-1:0])) begin
        ok_q_nx[i7]        = 1'b1;
        d0_q_nx[i7*4 +: 4] = p4_d16_q[3:0];
        d1_q_nx[i7*4 +: 4] = p4_d16_q[7:4];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d0_q <= {(NUM_CH * 4) {1'b0}};
      d1_q <= {(NUM_CH * 4) {1'b0}};
      ok_q <= {NUM_CH{1'b0}};
    end else begin
      d0_q <= d0_q_nx;
      d1_q <= d1_q_nx;
      ok_q <= ok_q_nx;
    end
  end

  assign d16_l0 = d0_q;
  assign d16_l1 = d1_q;
  assign d16_ok = ok_q;

  wire d16_unused = ^{nbr_sch_mot_data[FV_MOT_MBY_LSB +: FV_MOT_MBY_W]};

endmodule
