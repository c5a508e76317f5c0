// fv_fme: fractional-search unit (stage 4, second half of the fme unit; doc/fme.rst,
//   fractional search).
// Function: consumer of the rfn-to-fme handoff: holds its region banks (one per block column,
//   written one cycle after rfn's write through a register stage, each split by bits over
//   several fv_ram_1r1w), source RAM and one result RAM per list, a two-entry header queue and the
//   release; looks up FME_ON for each MB in the frame-parameter table; producer of the
//   fme-to-md handoff (write half, free count, FV_FMH header). An MB with FME_ON = 1 and LUSE
//   not 00 runs the fractional path (fv_fme_frac), every other MB the bypass (fv_fme_byp).
// Latency: an MB starts when its header heads the queue, the md free count is at least 1, no
//   FV_FMH header is offered and both paths are idle. Bypass: from the start cycle,
//   rfn_fme_rel pulses in cycle 25 and the header is offered in cycle 27; fractional path:
//   doc/fme.rst, fractional cycles per MB.
// Handshakes: rfn_fme_hdr and fme_md_hdr streams, buffer writes and releases as the stage
//   handoff of doc/interfaces.rst (fme consumes rfn's halves in order and produces md's).
// Reset: rst_n resets control (queue, halves, free count, valids); datapath registers load
//   with enables.
module fv_fme #(
  parameter integer NUM_CH           = 8,
  parameter integer MAX_WIDTH        = 4096,
  parameter integer MAX_HEIGHT       = 2304,
  parameter integer P_SR_X           = 128,
  parameter integer P_SR_Y           = 64,
  parameter integer B_SR_X           = 64,
  parameter integer B_SR_Y           = 32,
  parameter integer IME_CAND         = 16,
  parameter integer RFC_BANKS        = 16,
  parameter integer BELT_BYTES       = 131072,
  parameter integer P_BELT_ROWS      = 256,
  parameter integer P_BELT_COLS      = 512,
  parameter integer B_BELT_ROWS      = 160,
  parameter integer B_BELT_COLS      = 400,
  parameter integer GROUP_ROWS       = 4,
  parameter integer GROUP_SKEW       = 2,
  parameter integer ROWS_IN_TURN     = 0,
  parameter integer AXI_DATA_W       = 128,
  parameter integer AXI_ADDR_W       = 40,
  parameter integer AXI_ID_W         = 4,
  parameter integer MAX_RD_OUT       = 32,
  parameter integer MAX_WR_OUT       = 16,
  parameter integer FRAMES_IN_FLIGHT = 4,
  parameter integer FME_EN           = 1
) (
  clk,
  rst_n,
  sch_ftab,
  sch_ftab_vld,
  rfn_fme_bw_en,
  rfn_fme_bw_half,
  rfn_fme_bw_addr,
  rfn_fme_bw_data,
  rfn_fme_wr_en,
  rfn_fme_wr_half,
  rfn_fme_wr_addr,
  rfn_fme_wr_data,
  rfn_fme_rw_en,
  rfn_fme_rw_half,
  rfn_fme_rw_addr,
  rfn_fme_rw_data,
  rfn_fme_hdr_valid,
  rfn_fme_hdr_ready,
  rfn_fme_hdr_data,
  rfn_fme_rel,
  fme_md_wr_en,
  fme_md_wr_half,
  fme_md_wr_addr,
  fme_md_wr_data,
  fme_md_rw_en,
  fme_md_rw_half,
  fme_md_rw_addr,
  fme_md_rw_data,
  fme_md_hdr_valid,
  fme_md_hdr_ready,
  fme_md_hdr_data,
  fme_md_rel
);

  // Configuration constants under their CFG_* names for the derived-value include; fme reads
  // the block read side, the frame tags and the fractional-search build switch only.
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
  localparam integer CFG_FME_EN = FME_EN;
  /* verilator lint_on UNUSEDPARAM */

  `include "fv_cfg_derived.vh"
  `include "fv_defs.vh"
  `include "fv_if.vh"

  // Region banks: word a = r NB + NBS by + bx in bank bx at {half, r, by}
  localparam integer FME_NBS = FV_RFG_NBS;  // banks (2 / 4)
  localparam integer FME_NBS_LOG = (FME_NBS == 4) ? 2 : 1;
  localparam integer FME_BYW = FME_NBS_LOG;  // block row index width
  localparam integer FME_RB_AW = 1 + 2 + FME_BYW;  // bank address {half, r, by}
  localparam integer FME_RB_DEPTH = 1 << FME_RB_AW;
  // Source RAM {half, word}, result RAMs {half, pidx}
  localparam integer FME_SB_AW = FV_RFB_AW + 1;
  localparam integer FME_RR_AW = 5;

  // Clock and reset
  input wire clk;  // clock
  input wire rst_n;  // reset, active low, asynchronous
  // Frame-parameter table
  input wire [FV_TAG_N*FV_FTB_W-1:0] sch_ftab;  // entry t at [t FV_FTB_W +: FV_FTB_W]
  input wire [FV_TAG_N-1:0] sch_ftab_vld;  // bit t: entry t valid (read by the checker)
  // Handoff from rfn: region blocks
  input wire rfn_fme_bw_en;  // region buffer write strobe
  input wire rfn_fme_bw_half;  // half
  input wire [FV_RFG_AW-1:0] rfn_fme_bw_addr;  // word r NB + NBS by + bx
  input wire [FV_BRD_W-1:0] rfn_fme_bw_data;  // one block as read from the belt
  // Handoff from rfn: source words
  input wire rfn_fme_wr_en;  // source buffer write strobe
  input wire rfn_fme_wr_half;  // half
  input wire [FV_RFB_AW-1:0] rfn_fme_wr_addr;  // word, FV_SRCW layout
  input wire [FV_BUF_W-1:0] rfn_fme_wr_data;  // 16 bytes
  // Handoff from rfn: result entries
  input wire rfn_fme_rw_en;  // result RAM write strobe
  input wire rfn_fme_rw_half;  // half
  input wire [FV_RFR_AW-1:0] rfn_fme_rw_addr;  // entry 9 l + PIDX
  input wire [FV_RFR_W-1:0] rfn_fme_rw_data;  // FV_RFR record
  // Handoff from rfn: header and release
  input wire rfn_fme_hdr_valid;  // header offered
  output wire rfn_fme_hdr_ready;  // fewer than two halves owned
  input wire [FV_RFH_W-1:0] rfn_fme_hdr_data;  // FV_RFH record
  output reg rfn_fme_rel;  // release of the oldest owned half
  // Handoff to md: source words
  output wire fme_md_wr_en;  // FMB write strobe
  output wire fme_md_wr_half;  // half
  output wire [FV_FMB_AW-1:0] fme_md_wr_addr;  // word, FV_SRCW layout
  output wire [FV_BUF_W-1:0] fme_md_wr_data;  // 16 bytes
  // Handoff to md: result entries
  output wire fme_md_rw_en;  // FMR write strobe
  output wire fme_md_rw_half;  // half
  output wire [FV_FMR_AW-1:0] fme_md_rw_addr;  // entry pidx
  output wire [FV_FMR_W-1:0] fme_md_rw_data;  // FV_FMR record
  // Handoff to md: header and release
  output reg fme_md_hdr_valid;  // header offered
  input wire fme_md_hdr_ready;
  output reg [FV_FMH_W-1:0] fme_md_hdr_data;  // FV_FMH record
  input wire fme_md_rel;  // md releases its oldest half

  // ---------------------------------------------------------------------------------------------
  // Elaboration checks
  // ---------------------------------------------------------------------------------------------
  generate
    if (FV_CFG_ERR != 0 || (FV_RD_BLK != 16 && FV_RD_BLK != 8) || FV_NREGION != 4 ||
        FV_RFG_NB * FV_NREGION > (1 << FV_RFG_AW) || FV_RFR_AW != 5 || FV_FMR_AW != 4 ||
        FV_RFB_AW != 5 || FV_FMB_AW != 5 || FV_BUF_W != 128 || FV_MV_W != 14 ||
        FV_COST_W != 20 || (CFG_FME_EN != 0 && CFG_FME_EN != 1) ||
        (FME_NBS != 2 && FME_NBS != 4)) begin : g_bad_cfg
      initial $fatal(1, "fv_fme: unsupported configuration");
    end
  endgenerate

  // ---------------------------------------------------------------------------------------------
  // Input buffers
  // ---------------------------------------------------------------------------------------------
  // Region banks, read by the block windows of the fractional path (all banks at one address).
  // Write stage: rfn's region-block write is registered here and lands in the bank one edge
  // later. Each bank is split by bits into FME_RB_SL slices (one fv_ram_1r1w each) with their
  // own copy of the write strobe and address register, so that one register drives the write
  // inputs of at most 9 (multi-camera) / 6 (sensor-node) macros and an input port only the
  // copies. The (* keep *) attribute stops synthesis from merging the identical copies.
  localparam integer FME_RB_SL = (FME_NBS == 2) ? 5 : 2;  // slices per bank
  localparam integer FME_RB_SW = (FV_BRD_W + FME_RB_SL - 1) / FME_RB_SL;  // slice width
  wire [FME_NBS*FV_BRD_W-1:0] rb_rd_data;
  wire [FME_NBS-1:0] rb_rd_en;  // per bank
  wire [FME_RB_AW-1:0] rb_rd_addr;
  wire [FME_RB_AW-1:0] rb_wr_addr = {rfn_fme_bw_half, rfn_fme_bw_addr[FME_NBS_LOG+:2+FME_BYW]};
  // Write data register: loads every cycle and is used only with a registered strobe. An
  // enable would put rfn_fme_bw_en on the select of one multiplexer per bit (FV_BRD_W); the
  // block data from rfc holds between its read responses, so the register toggles only then.
  reg [FV_BRD_W-1:0] rb_wr_data_q;
  always @(posedge clk) begin
    rb_wr_data_q <= rfn_fme_bw_data;
  end

  genvar gb;
  genvar gs;
  generate
    for (gb = 0; gb < FME_NBS; gb = gb + 1) begin : g_rbank
      wire rb_wr_sel = rfn_fme_bw_en && (rfn_fme_bw_addr[FME_NBS_LOG-1:0] == gb);
      for (gs = 0; gs < FME_RB_SL; gs = gs + 1) begin : g_slice
        // Bits [gs SW, gs SW + w) of the block; the last slice holds the remainder.
        localparam integer SL_LO = gs * FME_RB_SW;
        localparam integer SL_W = (gs == FME_RB_SL - 1) ? (FV_BRD_W - SL_LO) : FME_RB_SW;
        reg                 rb_wr_en_q;  // this slice's copy of the bank write strobe
        reg [FME_RB_AW-1:0] rb_wr_addr_q;  // this slice's copy of the bank write address
        (* keep *)
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) rb_wr_en_q <= 1'b0;
          else rb_wr_en_q <= rb_wr_sel;
        end
        (* keep *)
        always @(posedge clk) begin
          if (rfn_fme_bw_en) rb_wr_addr_q <= rb_wr_addr;
        end
        fv_ram_1r1w #(
          .WIDTH (SL_W),
          .DEPTH (FME_RB_DEPTH),
          .ADDR_W(FME_RB_AW)
        ) u_rbank (
          .clk    (clk),
          .wr_en  (rb_wr_en_q),
          .wr_addr(rb_wr_addr_q),
          .wr_data(rb_wr_data_q[SL_LO+:SL_W]),
          .rd_en  (rb_rd_en[gb]),
          .rd_addr(rb_rd_addr),
          .rd_data(rb_rd_data[gb*FV_BRD_W+SL_LO+:SL_W])
        );
      end
    end
  endgenerate

  // Source RAM
  wire                 sb_rd_en;
  wire [FME_SB_AW-1:0] sb_rd_addr;
  wire [ FV_BUF_W-1:0] sb_rd_data;

  fv_ram_1r1w #(
    .WIDTH (FV_BUF_W),
    .DEPTH (1 << FME_SB_AW),
    .ADDR_W(FME_SB_AW)
  ) u_src (
    .clk    (clk),
    .wr_en  (rfn_fme_wr_en),
    .wr_addr({rfn_fme_wr_half, rfn_fme_wr_addr}),
    .wr_data(rfn_fme_wr_data),
    .rd_en  (sb_rd_en),
    .rd_addr(sb_rd_addr),
    .rd_data(sb_rd_data)
  );

  // Result RAMs, one per list: entry e < 9 to list 0 at pidx e, else to list 1 at pidx e - 9
  localparam [FV_RFR_AW-1:0] FME_L1_E0 = 5'd9;  // first list-1 entry
  wire                 rr_wr_l1 = (rfn_fme_rw_addr >= FME_L1_E0);
  // e - 9 on four bits: entries 9 .. 17 give 0 .. 8 (modulo 16)
  wire [          3:0] rr_wr_e1 = rfn_fme_rw_addr[3:0] - FME_L1_E0[3:0];
  wire [          3:0] rr_wr_pidx = rr_wr_l1 ? rr_wr_e1 : rfn_fme_rw_addr[3:0];
  wire                 rr_rd_en;
  wire [FME_RR_AW-1:0] rr_rd_addr;
  wire [ FV_RFR_W-1:0] rr0_rd_data;
  wire [ FV_RFR_W-1:0] rr1_rd_data;

  fv_ram_1r1w #(
    .WIDTH (FV_RFR_W),
    .DEPTH (1 << FME_RR_AW),
    .ADDR_W(FME_RR_AW)
  ) u_res0 (
    .clk    (clk),
    .wr_en  (rfn_fme_rw_en && !rr_wr_l1),
    .wr_addr({rfn_fme_rw_half, rr_wr_pidx}),
    .wr_data(rfn_fme_rw_data),
    .rd_en  (rr_rd_en),
    .rd_addr(rr_rd_addr),
    .rd_data(rr0_rd_data)
  );

  fv_ram_1r1w #(
    .WIDTH (FV_RFR_W),
    .DEPTH (1 << FME_RR_AW),
    .ADDR_W(FME_RR_AW)
  ) u_res1 (
    .clk    (clk),
    .wr_en  (rfn_fme_rw_en && rr_wr_l1),
    .wr_addr({rfn_fme_rw_half, rr_wr_pidx}),
    .wr_data(rfn_fme_rw_data),
    .rd_en  (rr_rd_en),
    .rd_addr(rr_rd_addr),
    .rd_data(rr1_rd_data)
  );

  // ---------------------------------------------------------------------------------------------
  // Input header queue, read half and release
  // ---------------------------------------------------------------------------------------------
  wire                iq_valid;  // header of the MB at the head
  wire                iq_pop;  // last read of the head MB's half
  wire [FV_RFH_W-1:0] iq_data;
  wire [         1:0] iq_level;  // halves owned
  reg                 iq_rh;  // read half (the head's)

  fv_fifo_sync #(
    .WIDTH  (FV_RFH_W),
    .DEPTH  (2),
    .OUT_REG(0),
    .LEVEL_W(2)
  ) u_iq (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (rfn_fme_hdr_valid),
    .in_ready (rfn_fme_hdr_ready),
    .in_data  (rfn_fme_hdr_data),
    .out_valid(iq_valid),
    .out_ready(iq_pop),
    .out_data (iq_data),
    .level    (iq_level)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iq_rh       <= 1'b0;
      rfn_fme_rel <= 1'b0;
    end else begin
      iq_rh       <= iq_rh ^ iq_pop;
      rfn_fme_rel <= iq_pop;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // MB start and FME_ON
  // ---------------------------------------------------------------------------------------------
  wire    [FV_MBH_W-1:0] iq_mbh = iq_data[FV_RFH_MBH_LSB+:FV_RFH_MBH_W];
  wire    [FV_TAG_W-1:0] iq_tag = iq_mbh[FV_MBH_TAG_LSB+:FV_MBH_TAG_W];
  wire    [FV_NLIST-1:0] iq_luse = iq_data[FV_RFH_LUSE_LSB+:FV_RFH_LUSE_W];
  reg                    iq_ftb_fme;  // FV_FTB_FME of the head MB's tag

  integer                kt;
  always @(*) begin
    iq_ftb_fme = 1'b0;
    for (kt = 0; kt < FV_TAG_N; kt = kt + 1) begin
      if (iq_tag == kt[FV_TAG_W-1:0]) begin
        iq_ftb_fme = sch_ftab[kt*FV_FTB_W+FV_FTB_FME_LSB];
      end
    end
  end

  // FME_ON of the head MB; an MB without lists (I MB) always takes the bypass
  wire mb_fme_on = (CFG_FME_EN != 0) && iq_ftb_fme && (iq_luse != {FV_NLIST{1'b0}});
  wire mb_byp = !mb_fme_on;

  reg [1:0] md_free;  // fme-to-md free count
  reg md_wh;  // fme-to-md write half
  reg md_rel_q;  // md release, applied one cycle later
  reg mb_busy;  // an MB started and its header not yet offered
  reg mb_on;  // FME_ON of the MB in work (for the checker)
  wire byp_busy;
  wire byp_wr_last;
  wire byp_rd_last;
  wire fr_busy;
  wire fr_wr_last;
  wire fr_rd_last;
  wire mb_wr_last = byp_wr_last || fr_wr_last;
  wire       mb_start = iq_valid && !mb_busy && !fme_md_hdr_valid && (md_free != 2'd0) &&
    !byp_busy && !fr_busy;

  assign iq_pop = byp_rd_last || fr_rd_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mb_busy <= 1'b0;
      mb_on   <= 1'b0;
    end else if (mb_start) begin
      mb_busy <= 1'b1;
      mb_on   <= mb_fme_on;
    end else if (mb_wr_last) begin
      mb_busy <= 1'b0;
    end
  end

  // Input RAM read ports: the two paths never run at the same time (one MB in work)
  wire                 by_src_rd_en;
  wire [FME_SB_AW-1:0] by_src_rd_addr;
  wire                 by_res_rd_en;
  wire [FME_RR_AW-1:0] by_res_rd_addr;
  wire                 fr_src_rd_en;
  wire [FME_SB_AW-1:0] fr_src_rd_addr;
  wire                 fr_res_rd_en;
  wire [FME_RR_AW-1:0] fr_res_rd_addr;

  assign sb_rd_en   = by_src_rd_en || fr_src_rd_en;
  assign sb_rd_addr = fr_src_rd_en ? fr_src_rd_addr : by_src_rd_addr;
  assign rr_rd_en   = by_res_rd_en || fr_res_rd_en;
  assign rr_rd_addr = fr_res_rd_en ? fr_res_rd_addr : by_res_rd_addr;

  // ---------------------------------------------------------------------------------------------
  // Bypass
  // ---------------------------------------------------------------------------------------------
  wire                 by_wr_en;
  wire                 by_wr_half;
  wire [FV_FMB_AW-1:0] by_wr_addr;
  wire [ FV_BUF_W-1:0] by_wr_data;
  wire                 by_rw_en;
  wire                 by_rw_half;
  wire [FV_FMR_AW-1:0] by_rw_addr;
  wire [ FV_FMR_W-1:0] by_rw_data;

  fv_fme_byp #(
    .RFR_W       (FV_RFR_W),
    .RFR_VLD_LSB (FV_RFR_VLD_LSB),
    .RFR_MV_LSB  (FV_RFR_MV_LSB),
    .RFR_COST_LSB(FV_RFR_COST_LSB),
    .FMR_W       (FV_FMR_W),
    .FMR_VLD_LSB (FV_FMR_VLD_LSB),
    .FMR_PD_LSB  (FV_FMR_PD_LSB),
    .FMR_MV_LSB  (FV_FMR_MV_LSB),
    .FMR_COST_LSB(FV_FMR_COST_LSB)
  ) u_byp (
    .clk         (clk),
    .rst_n       (rst_n),
    .start       (mb_start && mb_byp),
    .st_b        (iq_luse[1]),
    .st_rh       (iq_rh),
    .st_wh       (md_wh),
    .busy        (byp_busy),
    .rd_last     (byp_rd_last),
    .src_rd_en   (by_src_rd_en),
    .src_rd_addr (by_src_rd_addr),
    .src_rd_data (sb_rd_data),
    .res_rd_en   (by_res_rd_en),
    .res_rd_addr (by_res_rd_addr),
    .res0_rd_data(rr0_rd_data),
    .res1_rd_data(rr1_rd_data),
    .md_wr_en    (by_wr_en),
    .md_wr_half  (by_wr_half),
    .md_wr_addr  (by_wr_addr),
    .md_wr_data  (by_wr_data),
    .md_rw_en    (by_rw_en),
    .md_rw_half  (by_rw_half),
    .md_rw_addr  (by_rw_addr),
    .md_rw_data  (by_rw_data),
    .wr_last     (byp_wr_last)
  );

  // ---------------------------------------------------------------------------------------------
  // Fractional path
  // ---------------------------------------------------------------------------------------------
  wire [4*FV_PIX_X_W-1:0] iq_rx = iq_data[FV_RFH_RX_LSB+:FV_RFH_RX_N*FV_RFH_RX_W];
  wire [4*FV_PIX_Y_W-1:0] iq_ry = iq_data[FV_RFH_RY_LSB+:FV_RFH_RY_N*FV_RFH_RY_W];
  wire [55:0] iq_pmv = iq_data[FV_RFH_PMV_LSB+:FV_RFH_PMV_N*FV_RFH_PMV_W];
  wire [FV_MBX_W-1:0] iq_mbx = iq_mbh[FV_MBH_MBX_LSB+:FV_MBH_MBX_W];
  wire [FV_MBY_W-1:0] iq_mby = iq_mbh[FV_MBH_MBY_LSB+:FV_MBH_MBY_W];
  wire [5:0] iq_qp = iq_mbh[FV_MBH_QP_LSB+:FV_MBH_QP_W];
  wire [1:0] rr_vld = {rr1_rd_data[FV_RFR_VLD_LSB], rr0_rd_data[FV_RFR_VLD_LSB]};
  wire [3:0] rr_reg = {
    rr1_rd_data[FV_RFR_REG_LSB+:FV_RFR_REG_W], rr0_rd_data[FV_RFR_REG_LSB+:FV_RFR_REG_W]
  };
  wire [55:0] rr_mv = {
    rr1_rd_data[FV_RFR_MV_LSB+:FV_RFR_MV_W], rr0_rd_data[FV_RFR_MV_LSB+:FV_RFR_MV_W]
  };
  wire [319:0] rr_nc = {
    rr1_rd_data[FV_RFR_NC_LSB+:FV_RFR_NC_N*FV_RFR_NC_W],
    rr0_rd_data[FV_RFR_NC_LSB+:FV_RFR_NC_N*FV_RFR_NC_W]
  };
  wire fr_wr_en;
  wire fr_wr_half;
  wire [FV_FMB_AW-1:0] fr_wr_addr;
  wire [FV_BUF_W-1:0] fr_wr_data;
  wire fr_rw_en;
  wire fr_rw_half;
  wire [FV_FMR_AW-1:0] fr_rw_addr;
  wire fr_rw_vld;
  wire [1:0] fr_rw_pd;
  wire [55:0] fr_rw_mv;
  wire [19:0] fr_rw_cost;
  wire [FV_FMR_W-1:0] fr_rw_data;

  fv_fme_frac #(
    .RD_BLK(FV_RD_BLK),
    .MBX_W (FV_MBX_W),
    .MBY_W (FV_MBY_W),
    .PX_W  (FV_PIX_X_W),
    .PY_W  (FV_PIX_Y_W)
  ) u_frac (
    .clk        (clk),
    .rst_n      (rst_n),
    .start      (mb_start && !mb_byp),
    .st_b       (iq_luse[1]),
    .st_rh      (iq_rh),
    .st_wh      (md_wh),
    .st_mbx     (iq_mbx),
    .st_mby     (iq_mby),
    .st_qp      (iq_qp),
    .st_pmv     (iq_pmv),
    .st_rx      (iq_rx),
    .st_ry      (iq_ry),
    .busy       (fr_busy),
    .rd_last    (fr_rd_last),
    .wr_last    (fr_wr_last),
    .src_rd_en  (fr_src_rd_en),
    .src_rd_addr(fr_src_rd_addr),
    .src_rd_data(sb_rd_data),
    .res_rd_en  (fr_res_rd_en),
    .res_rd_addr(fr_res_rd_addr),
    .res_vld    (rr_vld),
    .res_reg    (rr_reg),
    .res_mv     (rr_mv),
    .res_nc     (rr_nc),
    .rb_rd_en   (rb_rd_en),
    .rb_rd_addr (rb_rd_addr),
    .rb_rd_data (rb_rd_data),
    .md_wr_en   (fr_wr_en),
    .md_wr_half (fr_wr_half),
    .md_wr_addr (fr_wr_addr),
    .md_wr_data (fr_wr_data),
    .md_rw_en   (fr_rw_en),
    .md_rw_half (fr_rw_half),
    .md_rw_addr (fr_rw_addr),
    .md_rw_vld  (fr_rw_vld),
    .md_rw_pd   (fr_rw_pd),
    .md_rw_mv   (fr_rw_mv),
    .md_rw_cost (fr_rw_cost)
  );

  assign fr_rw_data[FV_FMR_VLD_LSB+:FV_FMR_VLD_W]           = fr_rw_vld;
  assign fr_rw_data[FV_FMR_PD_LSB+:FV_FMR_PD_W]             = fr_rw_pd;
  assign fr_rw_data[FV_FMR_MV_LSB+:FV_FMR_MV_N*FV_FMR_MV_W] = fr_rw_mv;
  assign fr_rw_data[FV_FMR_COST_LSB+:FV_FMR_COST_W]         = fr_rw_cost;

  // fme-to-md writes: the strobes of the idle path are low (reset and between MBs), so one
  // 2:1 multiplexer after the two paths' output registers selects the active one
  assign fme_md_wr_en                                       = by_wr_en || fr_wr_en;
  assign fme_md_wr_half                                     = fr_wr_en ? fr_wr_half : by_wr_half;
  assign fme_md_wr_addr                                     = fr_wr_en ? fr_wr_addr : by_wr_addr;
  assign fme_md_wr_data                                     = fr_wr_en ? fr_wr_data : by_wr_data;
  assign fme_md_rw_en                                       = by_rw_en || fr_rw_en;
  assign fme_md_rw_half                                     = fr_rw_en ? fr_rw_half : by_rw_half;
  assign fme_md_rw_addr                                     = fr_rw_en ? fr_rw_addr : by_rw_addr;
  assign fme_md_rw_data                                     = fr_rw_en ? fr_rw_data : by_rw_data;

  // ---------------------------------------------------------------------------------------------
  // Output handoff: FV_FMH header, write half and free count
  // ---------------------------------------------------------------------------------------------
  wire                md_hdr_xfer = fme_md_hdr_valid && fme_md_hdr_ready;
  reg  [FV_FMH_W-1:0] mb_fmh;  // header of the MB in work, registered at its start
  wire [FV_FMH_W-1:0] iq_fmh;

  assign iq_fmh[FV_FMH_MBH_LSB+:FV_FMH_MBH_W] = iq_mbh;
  assign iq_fmh[FV_FMH_LUSE_LSB+:FV_FMH_LUSE_W] = iq_luse;
  assign iq_fmh[FV_FMH_TYP_LSB+:FV_FMH_TYP_N*FV_FMH_TYP_W] =
      iq_data[FV_RFH_TYP_LSB+:FV_RFH_TYP_N*FV_RFH_TYP_W];
  assign iq_fmh[FV_FMH_PMV_LSB+:FV_FMH_PMV_N*FV_FMH_PMV_W] =
      iq_data[FV_RFH_PMV_LSB+:FV_RFH_PMV_N*FV_RFH_PMV_W];

  always @(posedge clk) begin
    if (mb_start) begin
      mb_fmh <= iq_fmh;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fme_md_hdr_valid <= 1'b0;
    end else if (mb_wr_last) begin
      fme_md_hdr_valid <= 1'b1;
    end else if (md_hdr_xfer) begin
      fme_md_hdr_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (mb_wr_last) begin
      fme_md_hdr_data <= mb_fmh;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_rel_q <= 1'b0;
      md_wh    <= 1'b0;
      md_free  <= 2'd2;
    end else begin
      md_rel_q <= fme_md_rel;
      md_wh    <= md_wh ^ md_hdr_xfer;
      md_free  <= md_free + {1'b0, md_rel_q} - {1'b0, md_hdr_xfer};
    end
  end

  // Inputs and state read only by the checker, header fields not used by fme
  wire fme_unused = ^{sch_ftab_vld, iq_level, mb_on, iq_data, rfn_fme_bw_addr};

endmodule
