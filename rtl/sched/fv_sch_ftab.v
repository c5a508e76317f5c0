// fv_sch_ftab: frame-parameter table of the command processor (doc/interfaces.rst,
// frame-parameter table lookup), with the per-tag abort levels.
// Function: FV_TAG_N entries of FV_FTB_W bits and a valid bit each. The frame start engine
//   writes a free entry whole (ft_wr_en, the entry's valid bit low); the valid bit rises one
//   cycle later, so every field is stable before a unit can see the entry valid. The entry
//   does not change while valid. Retirement (ft_clr) clears the valid bit and the abort bit of
//   a tag; ft_abort_set sets abort bits of valid tags (held until retirement).
// Latency: write to sch_ftab 1 cycle, to sch_ftab_vld 2 cycles; clear and abort 1 cycle.
// Handshakes: none (write strobe and pulses; the writer only writes an entry whose valid and
//   pending bits are low, which the bound checker asserts).
module fv_sch_ftab #(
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
  ft_wr_en,
  ft_wr_tag,
  ft_wr_data,
  ft_clr,
  ft_abort_set,
  sch_ftab,
  sch_ftab_vld,
  sch_abort,
  ft_busy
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

  // Clock and reset
  input wire clk;  // core clock
  input wire rst_n;  // core reset, active low, asynchronous
  // Write port (frame start engine)
  input wire ft_wr_en;  // write entry ft_wr_tag
  input wire [FV_TAG_W-1:0] ft_wr_tag;
  input wire [FV_FTB_W-1:0] ft_wr_data;
  // Retirement and abort (fv_sch_ret)
  input wire [FV_TAG_N-1:0] ft_clr;  // retire: clear valid and abort
  input wire [FV_TAG_N-1:0] ft_abort_set;  // level: the frame of these tags aborts
  // Table outputs
  output wire [FV_TAG_N*FV_FTB_W-1:0] sch_ftab;  // entry t at [t * FV_FTB_W +: FV_FTB_W]
  output wire [FV_TAG_N-1:0] sch_ftab_vld;  // entry valid
  output wire [FV_TAG_N-1:0] sch_abort;  // frame of tag t aborted
  output wire [FV_TAG_N-1:0] ft_busy;  // valid or being validated

  reg     [FV_TAG_N*FV_FTB_W-1:0] ft_data_q;  // entries
  reg     [         FV_TAG_N-1:0] ft_vld_q;  // valid bits
  reg     [         FV_TAG_N-1:0] ft_pend_q;  // written, valid bit rises next cycle
  reg     [         FV_TAG_N-1:0] ft_abt_q;  // abort bits
  integer                         i1;  // loop index of one always block
  integer                         i2;  // loop index of one always block

  // Next state of ft_vld_q, ft_pend_q, ft_abt_q
  reg     [         FV_TAG_N-1:0] ft_vld_q_nx;
  reg     [         FV_TAG_N-1:0] ft_pend_q_nx;
  reg     [         FV_TAG_N-1:0] ft_abt_q_nx;
  always @(*) begin
    ft_vld_q_nx  = ft_vld_q;
    ft_pend_q_nx = ft_pend_q;
    ft_abt_q_nx  = ft_abt_q;
    for (i1 = 0; i1 < FV_TAG_N; i1 = i1 + 1) begin
      ft_pend_q_nx[i1] = ft_wr_en && (ft_wr_tag == i1[FV_TAG_W-1:0]);
      if (ft_pend_q[i1]) begin
        ft_vld_q_nx[i1] = 1'b1;
      end else if (ft_clr[i1]) begin
        ft_vld_q_nx[i1] = 1'b0;
      end
      if (ft_clr[i1]) begin
        ft_abt_q_nx[i1] = 1'b0;
      end else if (ft_abort_set[i1] && (ft_vld_q[i1] || ft_pend_q[i1])) begin
        ft_abt_q_nx[i1] = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ft_vld_q  <= {FV_TAG_N{1'b0}};
      ft_pend_q <= {FV_TAG_N{1'b0}};
      ft_abt_q  <= {FV_TAG_N{1'b0}};
    end else begin
      ft_vld_q  <= ft_vld_q_nx;
      ft_pend_q <= ft_pend_q_nx;
      ft_abt_q  <= ft_abt_q_nx;
    end
  end

  // Entry storage: datapath registers, written only while the entry is free
  always @(posedge clk) begin
    for (i2 = 0; i2 < FV_TAG_N; i2 = i2 + 1) begin
      if (ft_wr_en && (ft_wr_tag == i2[FV_TAG_W-1:0])) begin
        ft_data_q[i2*FV_FTB_W +: FV_FTB_W] <= ft_wr_data;
      end
    end
  end

  assign sch_ftab     = ft_data_q;
  assign sch_ftab_vld = ft_vld_q;
  assign sch_abort    = ft_abt_q;
  assign ft_busy      = ft_vld_q | ft_pend_q;

endmodule
