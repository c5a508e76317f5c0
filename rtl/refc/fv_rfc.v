// fv_rfc: sliding reference cache (belt) of the encoder (doc/belt.rst, doc/refc.rst).
// Function: fv_rfc_fetch turns group-start events into the fill order of the belt's column
//   ring and issues the tile reads (client FILL); fv_rfc_fill writes each column's tiles,
//   with boundary padding, into fv_rfc_bank (full-resolution store, block reads of rfn, md
//   and mc) and fv_rfc_sub (subsampled store, coarse-search reads of ime); fv_rfc_lease
//   keeps the leases of the MBs in flight, the left bound and the read context. P frames use
//   one belt, B frames two (L0, L1) on the same ring; I frames do not use the belt.
// Latency: subsampled read: rvalid in the cycle after the request's transfer edge t; block
//   read: rvalid in the cycle after edge t + 6 plus the cycles lost in bank arbitration; see
//   doc/refc.rst for the fill and lease timing.
// Handshakes: valid/ready streams and events of doc/interfaces.rst (group-start event, MB
//   command, belt read ports, lease interface, memory-port client FILL); rfc_sch_fill pulses
//   once per 256-byte reference read issued (CH_REF_BYTES).
module fv_rfc #(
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
  sch_ftab,
  sch_ftab_vld,
  sch_abort,
  sch_rfc_mbc_valid,
  sch_rfc_mbc_ready,
  sch_rfc_mbc_data,
  sch_rfc_grp_valid,
  sch_rfc_grp_ready,
  sch_rfc_grp_data,
  ime_rfc_lease_valid,
  ime_rfc_lease_ready,
  ime_rfc_lease_data,
  mc_rfc_rel_valid,
  mc_rfc_rel_data,
  ime_rfc_srd_valid,
  ime_rfc_srd_ready,
  ime_rfc_srd_data,
  ime_rfc_srd_rvalid,
  ime_rfc_srd_rdata,
  rfn_rfc_brd_valid,
  rfn_rfc_brd_ready,
  rfn_rfc_brd_data,
  rfn_rfc_brd_rvalid,
  rfn_rfc_brd_rdata,
  md_rfc_brd_valid,
  md_rfc_brd_ready,
  md_rfc_brd_data,
  md_rfc_brd_rvalid,
  md_rfc_brd_rdata,
  mc_rfc_brd_valid,
  mc_rfc_brd_ready,
  mc_rfc_brd_data,
  mc_rfc_brd_rvalid,
  mc_rfc_brd_rdata,
  fill_mem_ar_valid,
  fill_mem_ar_ready,
  fill_mem_ar_data,
  mem_fill_r_valid,
  mem_fill_r_ready,
  mem_fill_r_data,
  mem_fill_r_last,
  mem_fill_r_resp,
  rfc_sch_fill_valid,
  rfc_sch_fill_tag,
  rfc_idle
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
  `include "fv_belt.vh"

  // Geometry of the frame kinds (doc/belt.rst)
  localparam integer RFC_TRW = (FV_BELT_P_TR > 8) ? 4 : (FV_BELT_P_TR > 4) ? 3 : 2;  // tile row
  localparam integer RFC_CW = FV_SPX_W;  // signed tile column (units of 16 pixels)
  localparam integer RFC_YW = FV_BTOP_W;  // signed tile row of the frame (units of 16 rows)
  localparam integer RFC_SW = FV_BELT_SLOT_W;  // physical slot
  localparam integer RFC_ZW = FV_SUB_POS_W;  // low bits of the ring position
  localparam integer RFC_LDW = 5;  // leases held, 0 .. FV_LEASE_DEPTH
  localparam integer CMDQ_DEPTH = 4;  // column commands between requester and writer
  localparam integer RFC_CMD_W = FV_MBX_W + 2 + 2 * RFC_SW + 2 * RFC_ZW + 4 * RFC_TRW + 6;

  // Clock and reset
  input wire clk;  // core clock
  input wire rst_n;  // reset, active low, asynchronous
  // Frame-parameter table and abort
  input wire [FV_TAG_N*FV_FTB_W-1:0] sch_ftab;  // entries by tag
  input wire [FV_TAG_N-1:0] sch_ftab_vld;  // entry valid
  input wire [FV_TAG_N-1:0] sch_abort;  // frame of tag t aborted
  // MB commands and group-start events
  input wire sch_rfc_mbc_valid;  // MB command offered
  output wire sch_rfc_mbc_ready;  // MB command taken
  input wire [FV_MBH_W-1:0] sch_rfc_mbc_data;  // MB header
  input wire sch_rfc_grp_valid;  // group-start event offered
  output wire sch_rfc_grp_ready;  // group-start event taken
  input wire [FV_GRP_W-1:0] sch_rfc_grp_data;  // FV_GRP record
  // Leases
  input wire ime_rfc_lease_valid;  // acquire offered
  output wire ime_rfc_lease_ready;  // acquire granted
  input wire [FV_LSQ_W-1:0] ime_rfc_lease_data;  // TAG, POS, MBX, MBY
  input wire mc_rfc_rel_valid;  // release event
  input wire [FV_LSR_W-1:0] mc_rfc_rel_data;  // TAG, POS
  // Coarse-search subsampled reads
  input wire ime_rfc_srd_valid;  // request offered
  output wire ime_rfc_srd_ready;  // request taken
  input wire [FV_SRQ_W-1:0] ime_rfc_srd_data;  // LIST, SPX, SPY[k]
  output wire ime_rfc_srd_rvalid;  // response strobe
  output wire [FV_SRD_W-1:0] ime_rfc_srd_rdata;  // FV_SRD_PARTS partitions
  // Block reads
  input wire rfn_rfc_brd_valid;  // refinement request offered
  output wire rfn_rfc_brd_ready;  // request taken
  input wire [FV_BRQ_W-1:0] rfn_rfc_brd_data;  // LIST, PX, PY
  output wire rfn_rfc_brd_rvalid;  // response strobe
  output wire [FV_BRD_W-1:0] rfn_rfc_brd_rdata;  // block
  input wire md_rfc_brd_valid;  // mode-decision request offered
  output wire md_rfc_brd_ready;  // request taken
  input wire [FV_BRQ_W-1:0] md_rfc_brd_data;  // LIST, PX, PY
  output wire md_rfc_brd_rvalid;  // response strobe
  output wire [FV_BRD_W-1:0] md_rfc_brd_rdata;  // block
  input wire mc_rfc_brd_valid;  // luma MC request offered
  output wire mc_rfc_brd_ready;  // request taken
  input wire [FV_BRQ_W-1:0] mc_rfc_brd_data;  // LIST, PX, PY
  output wire mc_rfc_brd_rvalid;  // response strobe
  output wire [FV_BRD_W-1:0] mc_rfc_brd_rdata;  // block
  // Memory-port client FILL (reads only)
  output wire fill_mem_ar_valid;  // read request offered
  input wire fill_mem_ar_ready;  // read request accepted
  output wire [FV_MRQ_W-1:0] fill_mem_ar_data;  // FV_MRQ record
  input wire mem_fill_r_valid;  // read beat offered
  output wire mem_fill_r_ready;  // read beat taken
  input wire [FV_MEM_DATA_W-1:0] mem_fill_r_data;  // data
  input wire mem_fill_r_last;  // last beat of the burst
  input wire [FV_MRSP_W-1:0] mem_fill_r_resp;  // response
  // Reference traffic count
  output wire rfc_sch_fill_valid;  // event: 256-byte tile read issued
  output wire [FV_TAG_W-1:0] rfc_sch_fill_tag;  // its frame tag
  // Status
  output wire rfc_idle;  // no fill in progress, no lease held

  // ---------------------------------------------------------------- internal nets
  wire [           RFC_SW:0] lse_adv;
  wire [         RFC_CW-1:0] lse_lcol;
  wire [         RFC_CW-1:0] lse_rcol;
  wire [         RFC_SW-1:0] lse_lslot;
  wire [         RFC_ZW-1:0] lse_lz;
  wire [FV_NLIST*RFC_YW-1:0] lse_btop;
  wire                       lse_kind_b;
  wire [        RFC_LDW-1:0] lse_held;
  wire                       fch_cmd_valid;
  wire                       fch_cmd_ready;
  wire [      RFC_CMD_W-1:0] fch_cmd_data;
  wire                       fch_ring_rst;
  wire [           RFC_SW:0] fch_live;
  wire                       fch_idle;
  wire                       fcq_valid;
  wire                       fcq_ready;
  wire [      RFC_CMD_W-1:0] fcq_data;
  wire [                2:0] fcq_level;
  wire                       fil_tw_valid;
  wire                       fil_tw_kb;
  wire                       fil_tw_list;
  wire [         RFC_SW-1:0] fil_tw_slot;
  wire [         RFC_ZW-1:0] fil_tw_z;
  wire [        RFC_TRW-1:0] fil_tw_tr;
  wire [             2047:0] fil_tw_tile;
  wire                       bnk_tw_done;
  wire                       sub_tw_done;
  wire [                3:0] fil_seq;
  wire [         FV_MBX_W:0] fil_rdone;
  wire                       fil_idle;

  fv_rfc_lease #(
    .NUM_CH          (NUM_CH),
    .MAX_WIDTH       (MAX_WIDTH),
    .MAX_HEIGHT      (MAX_HEIGHT),
    .P_SR_X          (P_SR_X),
    .P_SR_Y          (P_SR_Y),
    .B_SR_X          (B_SR_X),
    .B_SR_Y          (B_SR_Y),
    .IME_CAND        (IME_CAND),
    .RFC_BANKS       (RFC_BANKS),
    .BELT_BYTES      (BELT_BYTES),
    .P_BELT_ROWS     (P_BELT_ROWS),
    .P_BELT_COLS     (P_BELT_COLS),
    .B_BELT_ROWS     (B_BELT_ROWS),
    .B_BELT_COLS     (B_BELT_COLS),
    .GROUP_ROWS      (GROUP_ROWS),
    .GROUP_SKEW      (GROUP_SKEW),
    .ROWS_IN_TURN    (ROWS_IN_TURN),
    .AXI_DATA_W      (AXI_DATA_W),
    .AXI_ADDR_W      (AXI_ADDR_W),
    .AXI_ID_W        (AXI_ID_W),
    .MAX_RD_OUT      (MAX_RD_OUT),
    .MAX_WR_OUT      (MAX_WR_OUT),
    .FRAMES_IN_FLIGHT(FRAMES_IN_FLIGHT)
  ) u_lease (
    .clk                (clk),
    .rst_n              (rst_n),
    .sch_ftab           (sch_ftab),
    .sch_rfc_mbc_valid  (sch_rfc_mbc_valid),
    .sch_rfc_mbc_ready  (sch_rfc_mbc_ready),
    .sch_rfc_mbc_data   (sch_rfc_mbc_data),
    .ime_rfc_lease_valid(ime_rfc_lease_valid),
    .ime_rfc_lease_ready(ime_rfc_lease_ready),
    .ime_rfc_lease_data (ime_rfc_lease_data),
    .mc_rfc_rel_valid   (mc_rfc_rel_valid),
    .mc_rfc_rel_data    (mc_rfc_rel_data),
    .fil_seq            (fil_seq),
    .fil_rdone          (fil_rdone),
    .fch_ring_rst       (fch_ring_rst),
    .lse_adv            (lse_adv),
    .lse_lcol           (lse_lcol),
    .lse_rcol           (lse_rcol),
    .lse_lslot          (lse_lslot),
    .lse_lz             (lse_lz),
    .lse_btop           (lse_btop),
    .lse_kind_b         (lse_kind_b),
    .lse_held           (lse_held)
  );

  fv_rfc_fetch #(
    .NUM_CH          (NUM_CH),
    .MAX_WIDTH       (MAX_WIDTH),
    .MAX_HEIGHT      (MAX_HEIGHT),
    .P_SR_X          (P_SR_X),
    .P_SR_Y          (P_SR_Y),
    .B_SR_X          (B_SR_X),
    .B_SR_Y          (B_SR_Y),
    .IME_CAND        (IME_CAND),
    .RFC_BANKS       (RFC_BANKS),
    .BELT_BYTES      (BELT_BYTES),
    .P_BELT_ROWS     (P_BELT_ROWS),
    .P_BELT_COLS     (P_BELT_COLS),
    .B_BELT_ROWS     (B_BELT_ROWS),
    .B_BELT_COLS     (B_BELT_COLS),
    .GROUP_ROWS      (GROUP_ROWS),
    .GROUP_SKEW      (GROUP_SKEW),
    .ROWS_IN_TURN    (ROWS_IN_TURN),
    .AXI_DATA_W      (AXI_DATA_W),
    .AXI_ADDR_W      (AXI_ADDR_W),
    .AXI_ID_W        (AXI_ID_W),
    .MAX_RD_OUT      (MAX_RD_OUT),
    .MAX_WR_OUT      (MAX_WR_OUT),
    .FRAMES_IN_FLIGHT(FRAMES_IN_FLIGHT)
  ) u_fetch (
    .clk               (clk),
    .rst_n             (rst_n),
    .sch_ftab          (sch_ftab),
    .sch_abort         (sch_abort),
    .sch_rfc_grp_valid (sch_rfc_grp_valid),
    .sch_rfc_grp_ready (sch_rfc_grp_ready),
    .sch_rfc_grp_data  (sch_rfc_grp_data),
    .lse_adv           (lse_adv),
    .fill_mem_ar_valid (fill_mem_ar_valid),
    .fill_mem_ar_ready (fill_mem_ar_ready),
    .fill_mem_ar_data  (fill_mem_ar_data),
    .rfc_sch_fill_valid(rfc_sch_fill_valid),
    .rfc_sch_fill_tag  (rfc_sch_fill_tag),
    .fch_cmd_valid     (fch_cmd_valid),
    .fch_cmd_ready     (fch_cmd_ready),
    .fch_cmd_data      (fch_cmd_data),
    .fch_ring_rst      (fch_ring_rst),
    .fch_live          (fch_live),
    .fch_idle          (fch_idle)
  );

  // Column commands queue between the requester and the writer: the requester issues the
  // reads of up to CMDQ_DEPTH columns ahead of the column being written (fill look-ahead)
  fv_fifo_sync #(
    .WIDTH  (RFC_CMD_W),
    .DEPTH  (CMDQ_DEPTH),
    .OUT_REG(0),
    .LEVEL_W(3)
  ) u_cmd_q (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (fch_cmd_valid),
    .in_ready (fch_cmd_ready),
    .in_data  (fch_cmd_data),
    .out_valid(fcq_valid),
    .out_ready(fcq_ready),
    .out_data (fcq_data),
    .level    (fcq_level)
  );

  fv_rfc_fill #(
    .NUM_CH          (NUM_CH),
    .MAX_WIDTH       (MAX_WIDTH),
    .MAX_HEIGHT      (MAX_HEIGHT),
    .P_SR_X          (P_SR_X),
    .P_SR_Y          (P_SR_Y),
    .B_SR_X          (B_SR_X),
    .B_SR_Y          (B_SR_Y),
    .IME_CAND        (IME_CAND),
    .RFC_BANKS       (RFC_BANKS),
    .BELT_BYTES      (BELT_BYTES),
    .P_BELT_ROWS     (P_BELT_ROWS),
    .P_BELT_COLS     (P_BELT_COLS),
    .B_BELT_ROWS     (B_BELT_ROWS),
    .B_BELT_COLS     (B_BELT_COLS),
    .GROUP_ROWS      (GROUP_ROWS),
    .GROUP_SKEW      (GROUP_SKEW),
    .ROWS_IN_TURN    (ROWS_IN_TURN),
    .AXI_DATA_W      (AXI_DATA_W),
    .AXI_ADDR_W      (AXI_ADDR_W),
    .AXI_ID_W        (AXI_ID_W),
    .MAX_RD_OUT      (MAX_RD_OUT),
    .MAX_WR_OUT      (MAX_WR_OUT),
    .FRAMES_IN_FLIGHT(FRAMES_IN_FLIGHT)
  ) u_fill (
    .clk             (clk),
    .rst_n           (rst_n),
    .fch_cmd_valid   (fcq_valid),
    .fch_cmd_ready   (fcq_ready),
    .fch_cmd_data    (fcq_data),
    .mem_fill_r_valid(mem_fill_r_valid),
    .mem_fill_r_ready(mem_fill_r_ready),
    .mem_fill_r_data (mem_fill_r_data),
    .mem_fill_r_last (mem_fill_r_last),
    .mem_fill_r_resp (mem_fill_r_resp),
    .fil_tw_valid    (fil_tw_valid),
    .fil_tw_kb       (fil_tw_kb),
    .fil_tw_list     (fil_tw_list),
    .fil_tw_slot     (fil_tw_slot),
    .fil_tw_z        (fil_tw_z),
    .fil_tw_tr       (fil_tw_tr),
    .fil_tw_tile     (fil_tw_tile),
    .bnk_tw_done     (bnk_tw_done),
    .sub_tw_done     (sub_tw_done),
    .fil_seq         (fil_seq),
    .fil_rdone       (fil_rdone),
    .fil_idle        (fil_idle)
  );

  fv_rfc_bank #(
    .NUM_CH          (NUM_CH),
    .MAX_WIDTH       (MAX_WIDTH),
    .MAX_HEIGHT      (MAX_HEIGHT),
    .P_SR_X          (P_SR_X),
    .P_SR_Y          (P_SR_Y),
    .B_SR_X          (B_SR_X),
    .B_SR_Y          (B_SR_Y),
    .IME_CAND        (IME_CAND),
    .RFC_BANKS       (RFC_BANKS),
    .BELT_BYTES      (BELT_BYTES),
    .P_BELT_ROWS     (P_BELT_ROWS),
    .P_BELT_COLS     (P_BELT_COLS),
    .B_BELT_ROWS     (B_BELT_ROWS),
    .B_BELT_COLS     (B_BELT_COLS),
    .GROUP_ROWS      (GROUP_ROWS),
    .GROUP_SKEW      (GROUP_SKEW),
    .ROWS_IN_TURN    (ROWS_IN_TURN),
    .AXI_DATA_W      (AXI_DATA_W),
    .AXI_ADDR_W      (AXI_ADDR_W),
    .AXI_ID_W        (AXI_ID_W),
    .MAX_RD_OUT      (MAX_RD_OUT),
    .MAX_WR_OUT      (MAX_WR_OUT),
    .FRAMES_IN_FLIGHT(FRAMES_IN_FLIGHT)
  ) u_bank (
    .clk               (clk),
    .rst_n             (rst_n),
    .rfn_rfc_brd_valid (rfn_rfc_brd_valid),
    .rfn_rfc_brd_ready (rfn_rfc_brd_ready),
    .rfn_rfc_brd_data  (rfn_rfc_brd_data),
    .rfn_rfc_brd_rvalid(rfn_rfc_brd_rvalid),
    .rfn_rfc_brd_rdata (rfn_rfc_brd_rdata),
    .md_rfc_brd_valid  (md_rfc_brd_valid),
    .md_rfc_brd_ready  (md_rfc_brd_ready),
    .md_rfc_brd_data   (md_rfc_brd_data),
    .md_rfc_brd_rvalid (md_rfc_brd_rvalid),
    .md_rfc_brd_rdata  (md_rfc_brd_rdata),
    .mc_rfc_brd_valid  (mc_rfc_brd_valid),
    .mc_rfc_brd_ready  (mc_rfc_brd_ready),
    .mc_rfc_brd_data   (mc_rfc_brd_data),
    .mc_rfc_brd_rvalid (mc_rfc_brd_rvalid),
    .mc_rfc_brd_rdata  (mc_rfc_brd_rdata),
    .lse_lcol          (lse_lcol),
    .lse_lslot         (lse_lslot),
    .lse_btop          (lse_btop),
    .lse_kind_b        (lse_kind_b),
    .fil_tw_valid      (fil_tw_valid),
    .fil_tw_kb         (fil_tw_kb),
    .fil_tw_list       (fil_tw_list),
    .fil_tw_slot       (fil_tw_slot),
    .fil_tw_tr         (fil_tw_tr),
    .fil_tw_tile       (fil_tw_tile),
    .bnk_tw_done       (bnk_tw_done)
  );

  fv_rfc_sub #(
    .NUM_CH          (NUM_CH),
    .MAX_WIDTH       (MAX_WIDTH),
    .MAX_HEIGHT      (MAX_HEIGHT),
    .P_SR_X          (P_SR_X),
    .P_SR_Y          (P_SR_Y),
    .B_SR_X          (B_SR_X),
    .B_SR_Y          (B_SR_Y),
    .IME_CAND        (IME_CAND),
    .RFC_BANKS       (RFC_BANKS),
    .BELT_BYTES      (BELT_BYTES),
    .P_BELT_ROWS     (P_BELT_ROWS),
    .P_BELT_COLS     (P_BELT_COLS),
    .B_BELT_ROWS     (B_BELT_ROWS),
    .B_BELT_COLS     (B_BELT_COLS),
    .GROUP_ROWS      (GROUP_ROWS),
    .GROUP_SKEW      (GROUP_SKEW),
    .ROWS_IN_TURN    (ROWS_IN_TURN),
    .AXI_DATA_W      (AXI_DATA_W),
    .AXI_ADDR_W      (AXI_ADDR_W),
    .AXI_ID_W        (AXI_ID_W),
    .MAX_RD_OUT      (MAX_RD_OUT),
    .MAX_WR_OUT      (MAX_WR_OUT),
    .FRAMES_IN_FLIGHT(FRAMES_IN_FLIGHT)
  ) u_sub (
    .clk               (clk),
    .rst_n             (rst_n),
    .ime_rfc_srd_valid (ime_rfc_srd_valid),
    .ime_rfc_srd_ready (ime_rfc_srd_ready),
    .ime_rfc_srd_data  (ime_rfc_srd_data),
    .ime_rfc_srd_rvalid(ime_rfc_srd_rvalid),
    .ime_rfc_srd_rdata (ime_rfc_srd_rdata),
    .lse_lcol          (lse_lcol),
    .lse_rcol          (lse_rcol),
    .lse_lz            (lse_lz),
    .lse_btop          (lse_btop),
    .lse_kind_b        (lse_kind_b),
    .fil_tw_valid      (fil_tw_valid),
    .fil_tw_kb         (fil_tw_kb),
    .fil_tw_list       (fil_tw_list),
    .fil_tw_z          (fil_tw_z),
    .fil_tw_tr         (fil_tw_tr),
    .fil_tw_tile       (fil_tw_tile),
    .sub_tw_done       (sub_tw_done)
  );

  assign rfc_idle = fch_idle && fil_idle && !fcq_valid && (lse_held == {RFC_LDW{1'b0}}) &&
                    (fch_live == {(RFC_SW + 1) {1'b0}});

  // The table's valid bits: every event and command arrives for a valid entry (checker)
  wire rfc_unused = &{1'b0, sch_ftab_vld, fcq_level};

endmodule
