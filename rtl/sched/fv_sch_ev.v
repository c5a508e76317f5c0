// fv_sch_ev: interrupt cause records of the command processor (doc/sched.rst, register file
// boundary).
// Function: keeps a pending cause set (CH_INT_STATUS bit order) per channel. Four event
//   sources (status write-back, abort completion, slice done, ring stall) add causes; the
//   pending sets are offered one channel at a time in round-robin order on sch_irq_ev. A cause
//   raised again before its record is taken merges into the record (status bits are sticky).
//   Every source raises its cause after it has published the state the cause reports.
// Latency: source pulse to record valid 2 cycles (pending register, output register).
// Handshakes: sch_irq_ev_valid/ready stream with registered valid and data; sources are
//   one-cycle events, never refused.
module fv_sch_ev #(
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
  ev_a_valid,
  ev_a_ch,
  ev_a_cause,
  ev_b_valid,
  ev_b_ch,
  ev_b_cause,
  ev_c_valid,
  ev_c_ch,
  ev_c_cause,
  ev_d_valid,
  ev_d_ch,
  ev_d_cause,
  sch_irq_ev_valid,
  sch_irq_ev_ready,
  sch_irq_ev_ch,
  sch_irq_ev_cause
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

  localparam integer NC = 6;  // causes per channel
  localparam integer NA = (NUM_CH < 2) ? 2 : NUM_CH;  // round-robin width

  // Clock and reset
  input wire clk;  // core clock
  input wire rst_n;  // core reset, active low
  // Sources: a channel and its causes each
  input wire ev_a_valid;  // status write-back (FRAME_*, DESC_EMPTY)
  input wire [FV_CH_W-1:0] ev_a_ch;
  input wire [NC-1:0] ev_a_cause;
  input wire ev_b_valid;  // abort completion (ABORT_DONE)
  input wire [FV_CH_W-1:0] ev_b_ch;
  input wire [NC-1:0] ev_b_cause;
  input wire ev_c_valid;  // slice done (SLICE_DONE)
  input wire [FV_CH_W-1:0] ev_c_ch;
  input wire [NC-1:0] ev_c_cause;
  input wire ev_d_valid;  // ring stall (RING_STALL)
  input wire [FV_CH_W-1:0] ev_d_ch;
  input wire [NC-1:0] ev_d_cause;
  // Records to the interrupt logic
  output wire sch_irq_ev_valid;
  input wire sch_irq_ev_ready;
  output wire [FV_CH_W-1:0] sch_irq_ev_ch;
  output wire [NC-1:0] sch_irq_ev_cause;

  reg     [NUM_CH*NC-1:0] pend_q;  // pending causes per channel
  reg                     ov_q;  // output record held
  reg     [  FV_CH_W-1:0] och_q;
  reg     [       NC-1:0] oca_q;
  wire    [       NA-1:0] ev_req;  // channels with pending causes
  wire    [       NA-1:0] ev_gnt;
  reg     [  FV_CH_W-1:0] gnt_ch;
  wire                    ev_load;  // a pending set moves into the output register
  integer                 i1;  // loop index of one always block
  integer                 i2;  // loop index of one always block
  // Array views of the flattened vectors (element e of V_v is V[e * W +: W]): a variable
  // index selects an element without index arithmetic.
  wire    [       NC-1:0] pend_q_v                                                 [0:NUM_CH-1];
  genvar gv;
  generate
    for (gv = 0; gv < NUM_CH; gv = gv + 1) begin : g_view0
      assign pend_q_v[gv] = pend_q[gv*NC +: NC];
    end
  endgenerate

  genvar gc;
  generate
    for (gc = 0; gc < NA; gc = gc + 1) begin : g_req
      if (gc < NUM_CH) begin : g_ch
        assign ev_req[gc] = (pend_q[gc*NC +: NC] != {NC{1'b0}});
      end else begin : g_pad
        assign ev_req[gc] = 1'b0;
      end
    end
  endgenerate

  fv_arb_rr #(
    .N(NA)
  ) u_ev_arb (
    .clk     (clk),
    .rst_n   (rst_n),
    .arb_req (ev_req),
    .arb_gnt (ev_gnt),
    .arb_take(ev_load),
    .arb_lock(1'b0)
  );

  always @(*) begin
    gnt_ch = {FV_CH_W{1'b0}};
    for (i1 = 0; i1 < NA; i1 = i1 + 1) begin
      if (ev_gnt[i1]) begin
        gnt_ch = i1[FV_CH_W-1:0];
      end
    end
  end

  assign ev_load = (ev_gnt != {NA{1'b0}}) && (!ov_q || sch_irq_ev_ready);

  // Next state of pend_q, ov_q, och_q, oca_q
  reg [NUM_CH*NC-1:0] pend_q_nx;
  reg                 ov_q_nx;
  reg [  FV_CH_W-1:0] och_q_nx;
  reg [       NC-1:0] oca_q_nx;
  always @(*) begin
    pend_q_nx = pend_q;
    ov_q_nx   = ov_q;
    och_q_nx  = och_q;
    oca_q_nx  = oca_q;
    for (i2 = 0; i2 < NUM_CH; i2 = i2 + 1) begin
      pend_q_nx[i2*NC +: NC] =
          (pend_q[i2*NC +: NC] & ~((ev_load && (gnt_ch == i2[FV_CH_W-1:0])) ? {NC{1'b1}} :
                                                                            {NC{1'b0}})) |
          ((ev_a_valid && (ev_a_ch == i2[FV_CH_W-1:0])) ? ev_a_cause : {NC{1'b0}}) |
          ((ev_b_valid && (ev_b_ch == i2[FV_CH_W-1:0])) ? ev_b_cause : {NC{1'b0}}) |
          ((ev_c_valid && (ev_c_ch == i2[FV_CH_W-1:0])) ? ev_c_cause : {NC{1'b0}}) |
          ((ev_d_valid && (ev_d_ch == i2[FV_CH_W-1:0])) ? ev_d_cause : {NC{1'b0}});
    end
    if (ev_load) begin
      ov_q_nx  = 1'b1;
      och_q_nx = gnt_ch;
      oca_q_nx = pend_q_v[gnt_ch];
    end else if (sch_irq_ev_ready) begin
      ov_q_nx = 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_q <= {(NUM_CH * NC) {1'b0}};
      ov_q   <= 1'b0;
      och_q  <= {FV_CH_W{1'b0}};
      oca_q  <= {NC{1'b0}};
    end else begin
      pend_q <= pend_q_nx;
      ov_q   <= ov_q_nx;
      och_q  <= och_q_nx;
      oca_q  <= oca_q_nx;
    end
  end

  assign sch_irq_ev_valid = ov_q;
  assign sch_irq_ev_ch    = och_q;
  assign sch_irq_ev_cause = oca_q;

endmodule
