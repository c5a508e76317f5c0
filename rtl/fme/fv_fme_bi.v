// fv_fme_bi: bi-prediction cost and direction of a B partition (doc/fme.rst, bi-prediction;
//   doc/algorithms-me.rst, bi-prediction).
// Function: keeps the fractional result (MF, CF, MV cost) of every job; per 8x8 block of a
//   partition collects the four source planes (k = 0, 1 of the list-0 result, 2, 3 of the
//   list-1 result; equal sources for a T candidate) and forms predBI = (((P0 + P1 + 1) >> 1) +
//   ((P2 + P3 + 1) >> 1) + 1) >> 1 for the LPT-DCT; from the block's coefficients b1 forms the
//   magnitudes and four-term sums, b2 LPT(block), b3 the partition's accumulator; after the
//   last block b4 COST_BI = SAT(LPT + MVC(MF L0) + MVC(MF L1)) and b5 the direction (lowest
//   of CF L0, CF L1, COST_BI; ties L0, L1, Bi) and the FV_FMR fields.
// Latency: predBI one cycle after plane 3; the result 5 cycles after the coefficients of the
//   partition's last block. No back-pressure; one block per 2 cycles at most.
// Handshakes: none. Reset: rst_n clears the valid bits; datapath registers have enables.
module fv_fme_bi (
  // Clock and reset
  input  wire             clk,        // clock
  input  wire             rst_n,      // reset, active low, asynchronous
  // Job results (from fv_fme_qsel)
  input  wire             rt_valid,   // result of job (rt_l, rt_p)
  input  wire             rt_l,
  input  wire [      3:0] rt_p,
  input  wire [     27:0] rt_mv,      // MF
  input  wire [     19:0] rt_cost,    // CF
  input  wire [     12:0] rt_mvc,     // MV cost of MF
  // Source planes from the interpolation
  input  wire             pl_valid,   // plane pl_k of block pl_q of partition pl_p
  input  wire [    511:0] pl_plane,   // sample (x, y) at [8 (8 y + x) +: 8]
  input  wire [      1:0] pl_k,
  input  wire [      3:0] pl_p,
  input  wire [      1:0] pl_q,
  input  wire             pl_first,   // first block of the partition
  input  wire             pl_last,    // last block of the partition
  // predBI to the LPT-DCT
  output reg              pr_valid,
  output reg  [    511:0] pr_plane,
  output reg  [      3:0] pr_p,
  output reg  [      1:0] pr_q,
  output reg              pr_first,
  output reg              pr_last,
  // Coefficients of predBI from the LPT-DCT
  input  wire             cf_valid,
  input  wire [16*15-1:0] cf_coef,    // F[l][k] at [15 (4 l + k) +: 15]
  input  wire [      3:0] cf_p,
  input  wire             cf_first,
  input  wire             cf_last,
  // FV_FMR fields of the partition
  output reg              out_valid,
  output reg  [      3:0] out_p,
  output reg  [      1:0] out_pd,     // FV_PD_L0, FV_PD_L1, FV_PD_BI
  output reg  [     27:0] out_mv0,    // list-0 MV (zero when unused)
  output reg  [     27:0] out_mv1,    // list-1 MV (zero when unused)
  output reg  [     19:0] out_cost
);

  localparam integer FW = 15;
  localparam integer PSW = 16;
  localparam integer LW = 18;
  localparam integer AW = 20;
  localparam integer RW = 28 + 20 + 13;  // result table entry {MF, CF, MVC}
  localparam [AW-1:0] COST_MAX = {AW{1'b1}};
  localparam [1:0] PD_L0 = 2'd0;
  localparam [1:0] PD_L1 = 2'd1;
  localparam [1:0] PD_BI = 2'd2;

  // ---------------------------------------------------------------------------------------------
  // Result table, element 9 l + p
  // ---------------------------------------------------------------------------------------------
  reg [18*RW-1:0] rt;
  genvar ge;
  generate
    for (ge = 0; ge < 18; ge = ge + 1) begin : g_rt
      localparam integer ELI = ge / 9;
      localparam integer EPI = ge % 9;
      localparam [0:0] EL = ELI[0:0];
      localparam [3:0] EP = EPI[3:0];
      always @(posedge clk) begin
        if (rt_valid && (rt_l == EL) && (rt_p == EP)) begin
          rt[RW*ge+:RW] <= {rt_mv, rt_cost, rt_mvc};
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------------------------
  // predBI
  // ---------------------------------------------------------------------------------------------
  reg  [3*512-1:0] bp;  // planes 0 .. 2 of the block
  wire [    511:0] pr_plane_d;
  genvar gk;
  generate
    for (gk = 0; gk < 3; gk = gk + 1) begin : g_bp
      always @(posedge clk) begin
        if (pl_valid && (pl_k == gk)) begin
          bp[512*gk+:512] <= pl_plane;
        end
      end
    end
    for (gk = 0; gk < 64; gk = gk + 1) begin : g_pred
      wire [8:0] s0 = {1'b0, bp[8*gk+:8]} + {1'b0, bp[512+8*gk+:8]} + 9'd1;
      wire [8:0] s1 = {1'b0, bp[1024+8*gk+:8]} + {1'b0, pl_plane[8*gk+:8]} + 9'd1;
      wire [8:0] s2 = {1'b0, s0[8:1]} + {1'b0, s1[8:1]} + 9'd1;
      assign pr_plane_d[8*gk+:8] = s2[8:1];
      wire s_unused = ^{s0[0], s1[0], s2[0]};
    end
  endgenerate

  wire pl_go = pl_valid && (pl_k == 2'd3);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pr_valid <= 1'b0;
    end else begin
      pr_valid <= pl_go;
    end
  end

  always @(posedge clk) begin
    if (pl_go) begin
      pr_plane <= pr_plane_d;
      pr_p     <= pl_p;
      pr_q     <= pl_q;
      pr_first <= pl_first;
      pr_last  <= pl_last;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // b1 .. b3: LPT(block) and the partition's accumulator
  // ---------------------------------------------------------------------------------------------
  reg  [4*PSW-1:0] b1_ps;
  reg  [   LW-1:0] b2_lpt;
  reg  [   AW-1:0] b3_acc;
  reg              b1_valid;
  reg              b2_valid;
  reg              b3_done;
  reg              b4_valid;
  reg              b1_first;
  reg              b2_first;
  reg              b1_last;
  reg              b2_last;
  reg  [      3:0] b1_p;
  reg  [      3:0] b2_p;
  reg  [      3:0] b3_p;
  reg  [      3:0] b4_p;
  wire [4*PSW-1:0] b1_ps_d;

  genvar gi;
  generate
    for (gi = 0; gi < 4; gi = gi + 1) begin : g_ps
      wire [4*(FW-1)-1:0] mag;
      for (gk = 0; gk < 4; gk = gk + 1) begin : g_mag
        wire [FW-1:0] f = cf_coef[FW*(4*gi+gk)+:FW];
        wire [FW-1:0] m = f[FW-1] ? (~f + 1'b1) : f;
        assign mag[(FW-1)*gk+:FW-1] = m[FW-2:0];
        wire m_unused = m[FW-1];
      end
      assign b1_ps_d[PSW*gi+:PSW] = {2'b00, mag[0+:FW-1]} + {2'b00, mag[FW-1+:FW-1]} +
        {2'b00, mag[2*(FW-1)+:FW-1]} + {2'b00, mag[3*(FW-1)+:FW-1]};
    end
  endgenerate

  wire [LW-1:0] b2_lpt_d = {2'b00, b1_ps[0+:PSW]} + {2'b00, b1_ps[PSW+:PSW]} +
    {2'b00, b1_ps[2*PSW+:PSW]} + {2'b00, b1_ps[3*PSW+:PSW]};
  wire [AW-1:0] b3_acc_d = b2_first ? {2'b00, b2_lpt} : (b3_acc + {2'b00, b2_lpt});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b1_valid <= 1'b0;
      b2_valid <= 1'b0;
      b3_done  <= 1'b0;
      b4_valid <= 1'b0;
    end else begin
      b1_valid <= cf_valid;
      b2_valid <= b1_valid;
      b3_done  <= b2_valid && b2_last;
      b4_valid <= b3_done;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // b4: COST_BI; b5: direction
  // ---------------------------------------------------------------------------------------------
  reg     [RW-1:0] e0;  // list-0 result of partition b3_p
  reg     [RW-1:0] e1;
  integer          kp;
  always @(*) begin
    e0 = {RW{1'b0}};
    e1 = {RW{1'b0}};
    for (kp = 0; kp < 9; kp = kp + 1) begin
      if (b3_p == kp[3:0]) begin
        e0 = rt[RW*kp+:RW];
        e1 = rt[RW*(kp+9)+:RW];
      end
    end
  end

  wire [AW+1:0] b4_sum_d = {2'b00, b3_acc} + {9'd0, e0[12:0]} + {9'd0, e1[12:0]};
  reg  [AW-1:0] b4_cbi;
  reg  [  27:0] b4_mv0;
  reg  [  27:0] b4_mv1;
  reg  [  19:0] b4_c0;
  reg  [  19:0] b4_c1;

  always @(posedge clk) begin
    if (cf_valid) begin
      b1_first <= cf_first;
      b1_last  <= cf_last;
      b1_p     <= cf_p;
      b1_ps    <= b1_ps_d;
    end
    if (b1_valid) begin
      b2_first <= b1_first;
      b2_last  <= b1_last;
      b2_p     <= b1_p;
      b2_lpt   <= b2_lpt_d;
    end
    if (b2_valid) begin
      b3_acc <= b3_acc_d;
      b3_p   <= b2_p;
    end
    if (b3_done) begin
      b4_cbi <= (b4_sum_d[AW+1:AW] != 2'b00) ? COST_MAX : b4_sum_d[AW-1:0];
      b4_mv0 <= e0[RW-1-:28];
      b4_mv1 <= e1[RW-1-:28];
      b4_c0  <= e0[13+:20];
      b4_c1  <= e1[13+:20];
      b4_p   <= b3_p;
    end
  end

  wire use_l0 = (b4_c0 <= b4_c1) && (b4_c0 <= b4_cbi);
  wire use_l1 = !use_l0 && (b4_c1 <= b4_cbi);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= b4_valid;
    end
  end

  always @(posedge clk) begin
    if (b4_valid) begin
      out_p    <= b4_p;
      out_pd   <= use_l0 ? PD_L0 : (use_l1 ? PD_L1 : PD_BI);
      out_mv0  <= use_l1 ? 28'd0 : b4_mv0;
      out_mv1  <= use_l0 ? 28'd0 : b4_mv1;
      out_cost <= use_l0 ? b4_c0 : (use_l1 ? b4_c1 : b4_cbi);
    end
  end

endmodule
