// fv_mem_bucket: token bucket of one channel (used by fv_mem_regul; doc/mem.rst, regulators).
// Function: the bucket, in units of 1/256 byte, gains g every cycle up to its capacity C and
//   loses the bytes charged by the channel's requests (chg_bytes). From the register values:
//   g = rate - max(0, K - floor(3 rate / 64)) with K = ceil(256 BURST_B / (WIN - 1 + SKEW)),
//   C = min(depth, max(2 beats, floor(7 rate / 4) - BURST_B)) bytes. ok_rd (ok_wr) allows the
//   channel's reads (writes) while the bucket is not negative, no charge and no new setting is
//   on its way in, and phase is 1 (0); rate 0 disables the bucket (both high, no charge). A
//   refill (depth-register write) or a change of rate sets the bucket to C four edges later.
// Pipeline: settings in three stages (3 rate, 7 rate; rate + floor(3 rate / 64) and the rate's
//   capacity bound; g and C). chg_hit/chg_bytes (registered by the arbiters at the issue edge
//   t) form the increment inc = g - charge at edge t + 1; edge t + 2 adds it to the bucket;
//   the gates are low meanwhile, so every request sees every earlier charge.
// Saturation: hdr = C - bucket is kept beside the bucket, so the clamp at C is decided by one
//   subtraction (hdr - inc < 0) in parallel with the addition bucket + inc.
// Latency: the gates reflect a charge two cycles after the issue edge. Handshakes: none.
module fv_mem_bucket #(
  parameter integer BYTES_W = 11,   // charge width, bytes
  parameter integer RATE_W  = 16,   // rate, 1/256 byte per cycle
  parameter integer DEPTH_W = 24,   // depth, bytes
  parameter integer BURST_B = 512,  // bytes of the largest burst
  parameter integer BEAT_B  = 16    // bytes per beat
) (
  // Clock and reset
  input  wire               clk,        // core clock
  input  wire               rst_n,      // core reset, active low, asynchronous
  // Register values of the channel
  input  wire [ RATE_W-1:0] rate,       // CH_REG_RATE
  input  wire [DEPTH_W-1:0] depth,      // CH_REG_DEPTH
  input  wire               refill,     // event: CH_REG_DEPTH written
  // Direction turn (fv_mem_regul)
  input  wire               phase,      // 1: reads may issue this cycle, 0: writes
  // Charge of this cycle (registered requests of the channel)
  input  wire               chg_hit,    // a request of the channel was issued at the last edge
  input  wire [BYTES_W-1:0] chg_bytes,  // its bytes
  // Gates
  output wire               ok_rd,      // the channel may issue a read
  output wire               ok_wr       // the channel may issue a write
);

  localparam integer FRAC_W = 8;  // 1/256 byte
  localparam integer BKT_W = DEPTH_W + FRAC_W + 2;  // signed bucket and headroom
  localparam integer INC_W = BYTES_W + FRAC_W + 1;  // signed increment
  localparam integer WIN = 10000;  // the requirements' window, core cycles
  localparam integer SKEW = 32;  // margin for the issue-to-AXI delay variation, core cycles
  localparam integer GAIN_K = (256 * BURST_B + WIN - 1 + SKEW - 1) / (WIN - 1 + SKEW);
  localparam integer CAP_MIN = 2 * BEAT_B;  // least capacity, bytes
  localparam integer R3_W = RATE_W + 2;  // 3 rate
  localparam integer R7_W = RATE_W + 3;  // 7 rate
  localparam integer M_W = R3_W - 6;  // floor(3 rate / 64)
  localparam integer Q_W = R7_W - 2;  // floor(7 rate / 4)
  localparam integer CB_W = RATE_W + 2;  // signed floor(7 rate / 4) - BURST_B
  localparam integer CMP_W = DEPTH_W + 1;  // unsigned compare width of capacities

  // Elaboration-time parameter checks
  generate
    if ((RATE_W < 8) || (DEPTH_W < RATE_W + 1) || (INC_W < RATE_W + 1)) begin : g_bad_width
      $error("fv_mem_bucket: DEPTH_W and the increment must hold 7/4 of the rate");
      fv_mem_illegal_parameter u_stop ();
    end
    if ((BURST_B < 2 * BEAT_B) || (GAIN_K >= (1 << (RATE_W - 6)))) begin : g_bad_burst
      $error("fv_mem_bucket: BURST_B must lie between two beats and the rate's range");
      fv_mem_illegal_parameter u_stop ();
    end
  endgenerate

  localparam [M_W-1:0] K_M = GAIN_K[M_W-1:0];  // K, width of floor(3 rate / 64)
  localparam [RATE_W:0] K_S = GAIN_K[RATE_W:0];  // K, width of rate + floor(3 rate / 64)
  localparam [CB_W-1:0] BURST_CB = BURST_B[CB_W-1:0];
  localparam [CMP_W-1:0] CAP_MIN_C = CAP_MIN[CMP_W-1:0];

  // ---------------------------------------------------------------- settings, stage 1
  wire [   R3_W-1:0] r3 = {2'b00, rate} + {1'b0, rate, 1'b0};  // 3 rate
  wire [   R7_W-1:0] r7 = {rate, 3'b000} - {3'b000, rate};  // 7 rate
  wire               r_div_unused = &{1'b0, r3[5:0], r7[1:0]};  // bits below the divisions
  reg                set_run_q;  // left reset (the first edge starts a setting)
  reg                set_chg1_q;  // a new setting in stage 1
  reg  [ RATE_W-1:0] set_rate1_q;
  reg  [    M_W-1:0] set_m_q;  // floor(3 rate / 64)
  reg  [    Q_W-1:0] set_q_q;  // floor(7 rate / 4)
  reg  [DEPTH_W-1:0] set_depth1_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_run_q    <= 1'b0;
      set_chg1_q   <= 1'b1;
      set_rate1_q  <= {RATE_W{1'b0}};
      set_m_q      <= {M_W{1'b0}};
      set_q_q      <= {Q_W{1'b0}};
      set_depth1_q <= {DEPTH_W{1'b0}};
    end else begin
      set_run_q    <= 1'b1;
      set_chg1_q   <= refill || (rate != set_rate1_q) || !set_run_q;
      set_rate1_q  <= rate;
      set_m_q      <= r3[R3_W-1:6];
      set_q_q      <= r7[R7_W-1:2];
      set_depth1_q <= depth;
    end
  end

  // ---------------------------------------------------------------- settings, stage 2
  reg               set_chg2_q;
  reg               set_short_q;  // floor(3 rate / 64) < K: the gain is below the rate
  reg [ RATE_W-1:0] set_rate2_q;
  reg [   RATE_W:0] set_rm_q;  // rate + floor(3 rate / 64)
  reg [   CB_W-1:0] set_cb_q;  // floor(7 rate / 4) - BURST_B, signed
  reg [DEPTH_W-1:0] set_depth2_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_chg2_q   <= 1'b1;
      set_short_q  <= 1'b0;
      set_rate2_q  <= {RATE_W{1'b0}};
      set_rm_q     <= {(RATE_W + 1) {1'b0}};
      set_cb_q     <= {CB_W{1'b0}};
      set_depth2_q <= {DEPTH_W{1'b0}};
    end else begin
      set_chg2_q   <= set_chg1_q;
      set_short_q  <= (set_m_q < K_M);
      set_rate2_q  <= set_rate1_q;
      set_rm_q     <= {1'b0, set_rate1_q} + {{(RATE_W + 1 - M_W) {1'b0}}, set_m_q};
      set_cb_q     <= {1'b0, set_q_q} - BURST_CB;
      set_depth2_q <= set_depth1_q;
    end
  end

  // ---------------------------------------------------------------- settings, stage 3
  // g = rm - K when short (0 if rm < K: only rates the register map refuses), else the rate.
  // C = min(depth, max(CAP_MIN, cb)): the three comparisons in parallel, then the selection.
  wire [CMP_W-1:0] cb_u = {{(CMP_W - CB_W + 1) {1'b0}}, set_cb_q[CB_W-2:0]};  // cb if >= 0
  wire [CMP_W-1:0] depth_u = {1'b0, set_depth2_q};
  wire cb_small = set_cb_q[CB_W-1] || (cb_u < CAP_MIN_C);  // cb below CAP_MIN
  wire depth_lt_cb = (depth_u < cb_u);
  wire depth_lt_min = (depth_u < CAP_MIN_C);
  // rm - K, taken only when rm >= K: then it is below the rate and fits RATE_W bits.
  wire [RATE_W-1:0] rm_k = set_rm_q[RATE_W-1:0] - K_S[RATE_W-1:0];
  wire [RATE_W-1:0] gain_next = !set_short_q ? set_rate2_q :
                                (set_rm_q < K_S) ? {RATE_W{1'b0}} : rm_k;
  // Every candidate is at most the depth or below 2^(RATE_W + 1): DEPTH_W bits hold it.
  wire [DEPTH_W-1:0] cap_next = cb_small ?
      (depth_lt_min ? set_depth2_q : CAP_MIN_C[DEPTH_W-1:0]) :
      (depth_lt_cb ? set_depth2_q : cb_u[DEPTH_W-1:0]);
  reg set_chg3_q;
  reg [RATE_W-1:0] set_gain_q;  // g
  reg [DEPTH_W-1:0] set_cap_q;  // C, bytes

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_chg3_q <= 1'b1;
      set_gain_q <= {RATE_W{1'b0}};
      set_cap_q  <= {DEPTH_W{1'b0}};
    end else begin
      set_chg3_q <= set_chg2_q;
      set_gain_q <= gain_next;
      set_cap_q  <= cap_next;
    end
  end

  // ---------------------------------------------------------------- bucket
  wire [INC_W-1:0] inc_next;  // increment of the next cycle
  wire [BKT_W-1:0] inc_ext;  // increment, sign-extended
  wire [BKT_W-1:0] depth_ext;  // capacity in 1/256 byte
  wire [BKT_W-1:0] bkt_sum;  // bucket plus increment
  wire [BKT_W-1:0] hdr_diff;  // headroom minus increment
  wire             over;  // the bucket would pass its capacity
  wire             ok;  // the channel may issue in its direction's cycle
  reg              tb_en_q;  // bucket enabled (rate not zero)
  reg              tb_inc_chg_q;  // the increment register holds a charge
  reg  [INC_W-1:0] tb_inc_q;  // increment applied at the next edge
  reg  [BKT_W-1:0] tb_bkt_q;  // bucket, signed, 1/256 byte
  reg  [BKT_W-1:0] tb_hdr_q;  // capacity minus bucket, signed

  // g - (chg_bytes << 8): the fraction bits are the gain's, the rest one subtraction.
  assign inc_next  = {{(INC_W - RATE_W) {1'b0}}, set_gain_q} -
                     {1'b0, (chg_hit ? chg_bytes : {BYTES_W{1'b0}}), {FRAC_W{1'b0}}};
  assign inc_ext = {{(BKT_W - INC_W) {tb_inc_q[INC_W-1]}}, tb_inc_q};
  assign depth_ext = {2'b00, set_cap_q, {FRAC_W{1'b0}}};
  assign bkt_sum = tb_bkt_q + inc_ext;
  assign hdr_diff = tb_hdr_q - inc_ext;
  assign over = hdr_diff[BKT_W-1];
  assign ok = !tb_bkt_q[BKT_W-1] && !chg_hit && !tb_inc_chg_q &&
              !set_chg1_q && !set_chg2_q && !set_chg3_q;
  assign ok_rd = !tb_en_q || (ok && phase);
  assign ok_wr = !tb_en_q || (ok && !phase);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tb_en_q      <= 1'b0;
      tb_inc_chg_q <= 1'b0;
      tb_inc_q     <= {INC_W{1'b0}};
    end else begin
      tb_en_q      <= (rate != {RATE_W{1'b0}});
      tb_inc_chg_q <= tb_en_q && chg_hit;
      tb_inc_q     <= tb_en_q ? inc_next : {INC_W{1'b0}};
    end
  end

  // Bucket and headroom: a new setting and the clamp load C, otherwise both move by the
  // increment.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tb_bkt_q <= {BKT_W{1'b0}};
      tb_hdr_q <= {BKT_W{1'b0}};
    end else if (set_chg3_q || over) begin
      tb_bkt_q <= depth_ext;
      tb_hdr_q <= {BKT_W{1'b0}};
    end else begin
      tb_bkt_q <= bkt_sum;
      tb_hdr_q <= hdr_diff;
    end
  end

endmodule
