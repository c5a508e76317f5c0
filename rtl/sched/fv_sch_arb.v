// fv_sch_arb: channel choice of the command processor at run boundaries.
// Function: real-time candidates (arb_cand and arb_cls) go through a pipelined comparator tree
//   that keeps the earliest deadline: two entries compare by the signed 32-bit difference of
//   their DEADLINE words (correct across the timer wrap within 2^31 ticks), ties to the lower
//   channel. Best-effort candidates are served by weighted round-robin: fv_arb_rr gives the
//   next channel after the one served last; the quantum (groups per turn) is counted by the
//   MB sequencer, which ends a best-effort run at the next group boundary when its quantum is
//   used and another frame waits, or when a checked real-time frame waits (fv_sch_start).
// Latency: candidate change to arb_rt_* 1 + log2(NP) cycles (4 at eight channels), to arb_be_*
//   1 cycle. The outputs may be stale by that much; the frame start engine checks the chosen
//   channel again when it commits.
// Handshakes: arb_be_take is a pulse when a best-effort choice is committed.
module fv_sch_arb #(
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
  arb_cand,
  arb_cls,
  arb_dl,
  arb_rt_vld,
  arb_rt_ch,
  arb_be_vld,
  arb_be_ch,
  arb_be_take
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

  localparam integer LV = (NUM_CH <= 2) ? 1 : (NUM_CH <= 4) ? 2 : 3;  // tree levels
  localparam integer NP = 1 << LV;  // padded leaves
  localparam integer NA = (NUM_CH < 2) ? 2 : NUM_CH;  // round-robin width

  generate
    if ((NUM_CH < 1) || (NUM_CH > 8)) begin : g_bad_cfg
      $error("fv_sch_arb: the deadline comparator tree takes 1 to 8 channels");
      fv_sch_arb_illegal_parameter u_stop ();
    end
  endgenerate

  // Clock and reset
  input wire clk;  // core clock
  input wire rst_n;  // core reset, active low, asynchronous
  // Candidates
  input wire [NUM_CH-1:0] arb_cand;  // channel can start or resume a run
  input wire [NUM_CH-1:0] arb_cls;  // its class (1 real-time)
  input wire [NUM_CH*32-1:0] arb_dl;  // deadline of its next frame, ticks
  // Choice
  output wire arb_rt_vld;  // a real-time candidate exists
  output wire [FV_CH_W-1:0] arb_rt_ch;  // the one with the earliest deadline
  output wire arb_be_vld;  // a best-effort candidate exists
  output wire [FV_CH_W-1:0] arb_be_ch;  // the next one in round-robin order
  input wire arb_be_take;  // the best-effort choice is committed

  // ---- Earliest deadline first: comparator tree, one level per stage ----------------------
  // Level l occupies bits [l * NP +: NP] (valid), [l * NP * 32 +: NP * 32] (deadline) and
  // [l * NP * FV_CH_W +: NP * FV_CH_W] (channel); level 0 holds the candidate registers,
  // entry k of level l + 1 is the earlier of entries 2k and 2k + 1 of level l.
  wire    [        (LV+1)*NP-1:0] edf_v;  // entry valid
  wire    [     (LV+1)*NP*32-1:0] edf_d;  // entry deadline
  wire    [(LV+1)*NP*FV_CH_W-1:0] edf_c;  // entry channel
  integer                         i1;  // loop index of one always block

  genvar gl;
  genvar gk;
  generate
    for (gk = 0; gk < NP; gk = gk + 1) begin : g_leaf
      reg        v_q;  // candidate is real-time
      reg [31:0] d_q;  // its deadline
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          v_q <= 1'b0;
        end else begin
          v_q <= (gk < NUM_CH) ? (arb_cand[gk % NUM_CH] && arb_cls[gk % NUM_CH]) : 1'b0;
        end
      end
      always @(posedge clk) begin
        d_q <= arb_dl[(gk % NUM_CH)*32 +: 32];
      end
      assign edf_v[gk]                    = v_q;
      assign edf_d[gk*32 +: 32]           = d_q;
      assign edf_c[gk*FV_CH_W +: FV_CH_W] = gk[FV_CH_W-1:0];
    end
    for (gl = 0; gl < LV; gl = gl + 1) begin : g_lvl
      for (gk = 0; gk < (NP >> (gl + 1)); gk = gk + 1) begin : g_node
        wire               va;  // even entry valid
        wire               vb;  // odd entry valid
        wire [       31:0] da;  // even entry deadline
        wire [       31:0] db;  // odd entry deadline
        wire [       31:0] diff;  // da - db: negative or zero keeps the even entry
        wire               pick_b;
        reg                v_q;
        reg  [       31:0] d_q;
        reg  [FV_CH_W-1:0] c_q;
        assign va     = edf_v[gl*NP + 2*gk];
        assign vb     = edf_v[gl*NP + 2*gk + 1];
        assign da     = edf_d[(gl*NP + 2*gk)*32 +: 32];
        assign db     = edf_d[(gl*NP + 2*gk + 1)*32 +: 32];
        assign diff   = da - db;
        assign pick_b = !va || (vb && !diff[31] && (diff != 32'd0));
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            v_q <= 1'b0;
          end else begin
            v_q <= va || vb;
          end
        end
        always @(posedge clk) begin
          d_q <= pick_b ? db : da;
          c_q <= pick_b ? edf_c[(gl*NP + 2*gk + 1)*FV_CH_W +: FV_CH_W] :
                          edf_c[(gl*NP + 2*gk)*FV_CH_W +: FV_CH_W];
        end
        assign edf_v[(gl+1)*NP + gk]                      = v_q;
        assign edf_d[((gl+1)*NP + gk)*32 +: 32]           = d_q;
        assign edf_c[((gl+1)*NP + gk)*FV_CH_W +: FV_CH_W] = c_q;
      end
      // Unused upper entries of level gl + 1
      localparam integer NN = NP >> (gl + 1);  // entries of level gl + 1
      localparam integer NU = NP - NN;  // unused entries
      assign edf_v[(gl+1)*NP + NN +: NU]                   = {NU{1'b0}};
      assign edf_d[((gl+1)*NP + NN)*32 +: NU*32]           = {(NU * 32) {1'b0}};
      assign edf_c[((gl+1)*NP + NN)*FV_CH_W +: NU*FV_CH_W] = {(NU * FV_CH_W) {1'b0}};
    end
  endgenerate

  // Only entry 0 of the last level and the even/odd inputs are read.
  wire edf_unused = ^{edf_d, edf_c, edf_v};
  assign arb_rt_vld = edf_v[LV*NP];
  assign arb_rt_ch  = edf_c[LV*NP*FV_CH_W +: FV_CH_W];

  // ---- Weighted round-robin among best-effort candidates ----------------------------------
  wire [     NA-1:0] wrr_req;  // best-effort candidates
  wire [     NA-1:0] wrr_gnt;  // round-robin grant
  reg                be_vld_q;  // registered choice
  reg  [FV_CH_W-1:0] be_ch_q;
  reg  [FV_CH_W-1:0] wrr_ch;  // encoded grant

  generate
    if (NA > NUM_CH) begin : g_pad
      assign wrr_req = {{(NA - NUM_CH) {1'b0}}, arb_cand & ~arb_cls};
    end else begin : g_nopad
      assign wrr_req = arb_cand & ~arb_cls;
    end
  endgenerate

  fv_arb_rr #(
    .N(NA)
  ) u_wrr (
    .clk     (clk),
    .rst_n   (rst_n),
    .arb_req (wrr_req),
    .arb_gnt (wrr_gnt),
    .arb_take(arb_be_take),
    .arb_lock(1'b0)
  );

  always @(*) begin
    wrr_ch = {FV_CH_W{1'b0}};
    for (i1 = 0; i1 < NA; i1 = i1 + 1) begin
      if (wrr_gnt[i1]) begin
        wrr_ch = i1[FV_CH_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      be_vld_q <= 1'b0;
      be_ch_q  <= {FV_CH_W{1'b0}};
    end else begin
      be_vld_q <= (wrr_gnt != {NA{1'b0}}) && !arb_be_take;
      be_ch_q  <= wrr_ch;
    end
  end

  assign arb_be_vld = be_vld_q;
  assign arb_be_ch  = be_ch_q;

endmodule
