// fv_fme_qsel: candidate costs and choice of one job (doc/fme.rst, candidate costs and choice;
//   doc/algorithms-me.rst, LPT-DCT, costs and final choice).
// Function: collects the five T coefficient sets of a block (T0 .. T4 on consecutive valid
//   cycles), q1 forms the seven quarter sets (FA + FB) >> 1 of the fixed source pairs, q2 the
//   absolute values and four-term sums, q3 the twelve LPT(block) sums, q4 the job's twelve
//   accumulators (loaded by the job's first block). For the job's last block, twelve MV-cost
//   pipelines (fv_rfn_mvc) take 4 MI + offset against the list's PMV in parallel with q2 .. q4;
//   q5 forms COST_F = SAT(LPT + MVC) and the keys {COST_F, distance, mv.y, mv.x} (signs
//   inverted), and a comparator tree (12 -> 6 -> 3 -> 2 -> 1) picks MF and CF.
// Latency: the result is valid 10 cycles after the T4 set of the job's last block (q1 .. q4,
//   one wait cycle for the MV costs, q5, four compare stages). A new block every 5 cycles at
//   most; no back-pressure.
// Handshakes: none. Reset: rst_n clears the valid bits; datapath registers have enables.
module fv_fme_qsel (
  // Clock and reset
  input  wire             clk,        // clock
  input  wire             rst_n,      // reset, active low, asynchronous
  // Coefficients from the LPT-DCT
  input  wire             in_valid,   // one T set of a block
  input  wire [16*15-1:0] in_coef,    // F[l][k] at [15 (4 l + k) +: 15]
  input  wire [      2:0] in_c,       // T index 0 .. 4
  input  wire             in_l,       // list of the job
  input  wire [      3:0] in_p,       // pidx of the job
  input  wire             in_first,   // first block of the job
  input  wire             in_last,    // last block of the job
  // Job table and MB parameters
  input  wire [18*28-1:0] jt_mv,      // 4 MI of job (l, p) at element 9 l + p
  input  wire [18*72-1:0] jt_ofs,     // its offsets T0 .. T4, Q0 .. Q6, 6 bits each
  input  wire [     55:0] pmv,        // PMV of list l at [28 l +: 28]
  input  wire [      5:0] qp,         // row QP
  // Result of the job
  output reg              out_valid,  // result of job (out_l, out_p)
  output reg              out_l,
  output reg  [      3:0] out_p,
  output reg  [      3:0] out_c,      // chosen candidate 0 .. 11
  output reg  [     27:0] out_mv,     // MF, quarter-pel
  output reg  [     19:0] out_cost,   // CF
  output reg  [     12:0] out_mvc     // MV cost of MF (at most 4,839)
);

  localparam integer FW = 15;  // coefficient
  localparam integer NS = 12;  // candidates
  localparam integer PSW = 16;  // four-term sum of magnitudes (at most 65,280)
  localparam integer LW = 18;  // LPT(block), at most 261,120
  localparam integer AW = 20;  // LPT of a partition, at most 1,044,480
  localparam integer KW = 64;  // key
  localparam integer EW = KW + 4 + 13;  // compare entry: key, candidate, MV cost
  localparam [AW-1:0] COST_MAX = {AW{1'b1}};

  // Q source pairs (T indices) of Q0 .. Q6
  function integer qsa;
    input integer q;
    begin
      case (q)
        0, 1, 6: qsa = 0;
        2:       qsa = 1;
        default: qsa = 3;
      endcase
    end
  endfunction

  function integer qsb;
    input integer q;
    begin
      case (q)
        0:       qsb = 1;
        1:       qsb = 3;
        2, 3:    qsb = 4;
        4, 6:    qsb = 2;
        default: qsb = 1;
      endcase
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // T sets of the block in work
  // ---------------------------------------------------------------------------------------------
  reg [4*16*FW-1:0] ts;  // T0 .. T3

  genvar gt;
  generate
    for (gt = 0; gt < 4; gt = gt + 1) begin : g_ts
      always @(posedge clk) begin
        if (in_valid && (in_c == gt)) begin
          ts[16*FW*gt+:16*FW] <= in_coef;
        end
      end
    end
  endgenerate

  wire [ 5*16*FW-1:0] t5 = {in_coef, ts};  // T0 .. T4 in the T4 cycle
  wire                q0_go = in_valid && (in_c == 3'd4);

  // ---------------------------------------------------------------------------------------------
  // q1: the twelve coefficient sets (T0 .. T4, Q0 .. Q6); MVs of the job
  // ---------------------------------------------------------------------------------------------
  reg  [NS*16*FW-1:0] q1_set;
  reg                 q1_valid;
  reg                 q1_l;
  reg  [         3:0] q1_p;
  reg                 q1_first;
  reg                 q1_last;
  reg  [   NS*28-1:0] q1_mv;
  reg  [        27:0] q1_pmv;
  reg  [         5:0] q1_qp;
  wire [NS*16*FW-1:0] q1_set_d;

  genvar gs;
  genvar gk;
  generate
    for (gs = 0; gs < 5; gs = gs + 1) begin : g_tset
      assign q1_set_d[16*FW*gs+:16*FW] = t5[16*FW*gs+:16*FW];
    end
    for (gs = 0; gs < 7; gs = gs + 1) begin : g_qset
      localparam integer SA = qsa(gs);
      localparam integer SB = qsb(gs);
      for (gk = 0; gk < 16; gk = gk + 1) begin : g_coef
        wire signed [FW:0] a = $signed({t5[16*FW*SA+FW*gk+FW-1], t5[16*FW*SA+FW*gk+:FW]});
        wire signed [FW:0] b = $signed({t5[16*FW*SB+FW*gk+FW-1], t5[16*FW*SB+FW*gk+:FW]});
        wire signed [FW:0] s = a + b;
        assign q1_set_d[16*FW*(5+gs)+FW*gk+:FW] = s[FW:1];  // floor of the mean
        wire s_unused = s[0];
      end
    end
  endgenerate

  // job (l, p) of the block: its base MV and offsets
  wire    [ 4:0] q0_e = in_l ? ({1'b0, in_p} + 5'd9) : {1'b0, in_p};
  reg     [27:0] q0_mv;
  reg     [71:0] q0_ofs;
  integer        kj;
  always @(*) begin
    q0_mv  = 28'd0;
    q0_ofs = 72'd0;
    for (kj = 0; kj < 18; kj = kj + 1) begin
      if (q0_e == kj[4:0]) begin
        q0_mv  = jt_mv[28*kj+:28];
        q0_ofs = jt_ofs[72*kj+:72];
      end
    end
  end

  wire [NS*28-1:0] q1_mv_d;
  generate
    for (gs = 0; gs < NS; gs = gs + 1) begin : g_mv
      wire [13:0] ox = {{11{q0_ofs[6*gs+2]}}, q0_ofs[6*gs+:3]};
      wire [13:0] oy = {{11{q0_ofs[6*gs+5]}}, q0_ofs[6*gs+3+:3]};
      assign q1_mv_d[28*gs+:28] = {q0_mv[27:14] + oy, q0_mv[13:0] + ox};
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q1_valid <= 1'b0;
    end else begin
      q1_valid <= q0_go;
    end
  end

  always @(posedge clk) begin
    if (q0_go) begin
      q1_set   <= q1_set_d;
      q1_l     <= in_l;
      q1_p     <= in_p;
      q1_first <= in_first;
      q1_last  <= in_last;
    end
    if (q0_go && in_last) begin
      q1_mv  <= q1_mv_d;
      q1_pmv <= in_l ? pmv[55:28] : pmv[27:0];
      q1_qp  <= qp;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // q2: magnitudes and four-term sums; q3: LPT(block); q4: accumulators of the job
  // ---------------------------------------------------------------------------------------------
  reg  [NS*4*PSW-1:0] q2_ps;
  reg  [   NS*LW-1:0] q3_lpt;
  reg  [   NS*AW-1:0] q4_acc;
  reg                 q2_valid;
  reg                 q3_valid;
  reg                 q2_first;
  reg                 q3_first;
  reg                 q2_last;
  reg                 q3_last;
  reg                 q4_done;  // the job's accumulators are final
  reg                 q5_wait;  // one cycle for the MV costs
  reg                 q2_l;
  reg                 q3_l;
  reg                 q4_l;
  reg                 q5_l;
  reg  [         3:0] q2_p;
  reg  [         3:0] q3_p;
  reg  [         3:0] q4_p;
  reg  [         3:0] q5_p;
  wire [NS*4*PSW-1:0] q2_ps_d;
  wire [   NS*LW-1:0] q3_lpt_d;
  wire [   NS*AW-1:0] q4_acc_d;

  genvar gi;
  generate
    for (gs = 0; gs < NS; gs = gs + 1) begin : g_sum
      for (gi = 0; gi < 4; gi = gi + 1) begin : g_ps
        wire [4*(FW-1)-1:0] mag;
        for (gk = 0; gk < 4; gk = gk + 1) begin : g_mag
          wire [FW-1:0] f = q1_set[16*FW*gs+FW*(4*gi+gk)+:FW];
          wire [FW-1:0] m = f[FW-1] ? (~f + 1'b1) : f;
          assign mag[(FW-1)*gk+:FW-1] = m[FW-2:0];  // |F| <= 16,320
          wire m_unused = m[FW-1];
        end
        assign q2_ps_d[PSW*(4*gs+gi)+:PSW] = {2'b00, mag[0+:FW-1]} + {2'b00, mag[FW-1+:FW-1]} +
          {2'b00, mag[2*(FW-1)+:FW-1]} + {2'b00, mag[3*(FW-1)+:FW-1]};
      end
      assign q3_lpt_d[LW*gs+:LW] = {2'b00, q2_ps[PSW*4*gs+:PSW]} +
        {2'b00, q2_ps[PSW*(4*gs+1)+:PSW]} + {2'b00, q2_ps[PSW*(4*gs+2)+:PSW]} +
        {2'b00, q2_ps[PSW*(4*gs+3)+:PSW]};
      assign q4_acc_d[AW*gs+:AW] = q3_first ? {2'b00, q3_lpt[LW*gs+:LW]} :
        (q4_acc[AW*gs+:AW] + {2'b00, q3_lpt[LW*gs+:LW]});
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q2_valid <= 1'b0;
      q3_valid <= 1'b0;
      q4_done  <= 1'b0;
      q5_wait  <= 1'b0;
    end else begin
      q2_valid <= q1_valid;
      q3_valid <= q2_valid;
      q4_done  <= q3_valid && q3_last;
      q5_wait  <= q4_done;
    end
  end

  always @(posedge clk) begin
    if (q1_valid) begin
      q2_ps    <= q2_ps_d;
      q2_first <= q1_first;
      q2_last  <= q1_last;
      q2_l     <= q1_l;
      q2_p     <= q1_p;
    end
    if (q2_valid) begin
      q3_lpt   <= q3_lpt_d;
      q3_first <= q2_first;
      q3_last  <= q2_last;
      q3_l     <= q2_l;
      q3_p     <= q2_p;
    end
    if (q3_valid) begin
      q4_acc <= q4_acc_d;
    end
    if (q3_valid && q3_last) begin
      q4_l <= q3_l;
      q4_p <= q3_p;
    end
    if (q4_done) begin
      q5_l <= q4_l;
      q5_p <= q4_p;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // MV costs of the twelve candidates (4 cycles after q1, aligned with q5_wait)
  // ---------------------------------------------------------------------------------------------
  wire [   NS-1:0] mc_valid;
  wire [NS*28-1:0] mc_mv;
  wire [NS*17-1:0] mc_mvc;
  wire [NS*16-1:0] mc_dist;

  generate
    for (gs = 0; gs < NS; gs = gs + 1) begin : g_mvc
      wire mc_info;
      fv_rfn_mvc #(
        .INFO_W(1)
      ) u_mvc (
        .clk    (clk),
        .rst_n  (rst_n),
        .vld_s1 (q1_valid && q1_last),
        .mv_s1  (q1_mv[28*gs+:28]),
        .pmv_s1 (q1_pmv),
        .qp_s1  (q1_qp),
        .info_s1(1'b0),
        .vld_s5 (mc_valid[gs]),
        .mv_s5  (mc_mv[28*gs+:28]),
        .mvc_s5 (mc_mvc[17*gs+:17]),
        .dist_s5(mc_dist[16*gs+:16]),
        .info_s5(mc_info)
      );
      wire mc_unused = ^{mc_info, mc_valid[gs], mc_mvc[17*gs+13+:4]};
    end
  endgenerate

  // ---------------------------------------------------------------------------------------------
  // q5: costs and keys; four compare stages
  // ---------------------------------------------------------------------------------------------
  reg  [NS*EW-1:0] q5_ent;
  reg              q5_valid;
  wire [NS*EW-1:0] q5_ent_d;

  generate
    for (gs = 0; gs < NS; gs = gs + 1) begin : g_key
      wire [  AW:0] sum = {1'b0, q4_acc[AW*gs+:AW]} + {8'd0, mc_mvc[17*gs+:13]};
      wire [AW-1:0] cost = sum[AW] ? COST_MAX : sum[AW-1:0];
      wire [  27:0] mv = mc_mv[28*gs+:28];
      wire [   3:0] cidx = gs;
      assign q5_ent_d[EW*gs+:EW] = {
        cost, mc_dist[16*gs+:16], ~mv[27], mv[26:14], ~mv[13], mv[12:0], cidx, mc_mvc[17*gs+:13]
      };
    end
  endgenerate

  // lower key of two entries (keys of different MVs differ)
  function [EW-1:0] emin;
    input [EW-1:0] a;
    input [EW-1:0] b;
    begin
      emin = (a[EW-1-:KW] <= b[EW-1-:KW]) ? a : b;
    end
  endfunction

  reg  [6*EW-1:0] c1_ent;
  reg  [3*EW-1:0] c2_ent;
  reg  [2*EW-1:0] c3_ent;
  reg             c1_valid;
  reg             c2_valid;
  reg             c3_valid;
  reg             c1_l;
  reg             c2_l;
  reg             c3_l;
  reg  [     3:0] c1_p;
  reg  [     3:0] c2_p;
  reg  [     3:0] c3_p;
  wire [6*EW-1:0] c1_ent_d;
  wire [3*EW-1:0] c2_ent_d;

  generate
    for (gi = 0; gi < 6; gi = gi + 1) begin : g_c1
      assign c1_ent_d[EW*gi+:EW] = emin(q5_ent[EW*2*gi+:EW], q5_ent[EW*(2*gi+1)+:EW]);
    end
    for (gi = 0; gi < 3; gi = gi + 1) begin : g_c2
      assign c2_ent_d[EW*gi+:EW] = emin(c1_ent[EW*2*gi+:EW], c1_ent[EW*(2*gi+1)+:EW]);
    end
  endgenerate

  wire [EW-1:0] c3_min_d = emin(c2_ent[0+:EW], c2_ent[EW+:EW]);
  wire [EW-1:0] c4_min_d = emin(c3_ent[0+:EW], c3_ent[EW+:EW]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q5_valid  <= 1'b0;
      c1_valid  <= 1'b0;
      c2_valid  <= 1'b0;
      c3_valid  <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      q5_valid  <= q5_wait;
      c1_valid  <= q5_valid;
      c2_valid  <= c1_valid;
      c3_valid  <= c2_valid;
      out_valid <= c3_valid;
    end
  end

  reg       q5_lq;
  reg [3:0] q5_pq;
  always @(posedge clk) begin
    if (q5_wait) begin
      q5_ent <= q5_ent_d;
      q5_lq  <= q5_l;
      q5_pq  <= q5_p;
    end
    if (q5_valid) begin
      c1_ent <= c1_ent_d;
      c1_l   <= q5_lq;
      c1_p   <= q5_pq;
    end
    if (c1_valid) begin
      c2_ent <= c2_ent_d;
      c2_l   <= c1_l;
      c2_p   <= c1_p;
    end
    if (c2_valid) begin
      c3_ent <= {c2_ent[2*EW+:EW], c3_min_d};
      c3_l   <= c2_l;
      c3_p   <= c2_p;
    end
    if (c3_valid) begin
      out_l    <= c3_l;
      out_p    <= c3_p;
      out_cost <= c4_min_d[EW-1-:20];
      out_mv   <= {~c4_min_d[17+27], c4_min_d[17+14+:13], ~c4_min_d[17+13], c4_min_d[17+:13]};
      out_c    <= c4_min_d[13+:4];
      out_mvc  <= c4_min_d[0+:13];
    end
  end

  wire dist_unused = ^c4_min_d[45+:16];

endmodule
