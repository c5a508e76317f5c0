// fv_md_cla: chroma look-ahead of mode decision's F sub-stage (doc/md.rst, Context look-ahead
//   and chroma reads): at each context response transfer (the MB held by fv_md_fin or the next
//   header) it derives that MB's slot-0 motion and MC reachability, as F does for the same MB,
//   and starts fv_md_crq's chroma reads when slot 0 is usable.
// Function: c0 the response's MBH, SKMV, DREF and DMV and the tag's level_idc registered;
//   fv_md_fmot (no FMR entries) forms the slot-0 request; c1..c2 fv_md_reach; c3 the result
//   registered; c4 md_cla_start with the MB's tag, position, used lists and the eight MVs when
//   slot 0 is a candidate (P frame, or B with a used direct list, and reachable).
// Latency: md_cla_start 5 cycles after the response transfer; md_cla_idle is low from the
//   transfer to the start cycle (inclusive).
// Handshakes: md_cla_take is a pulse; the caller takes no response while md_cla_idle is low.
// Reset: rst_n clears the pipeline valids; data registers load with enables.
module fv_md_cla #(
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
  md_cla_take,
  md_cla_mbh,
  md_cla_ctx,
  md_cla_idle,
  md_cla_start,
  md_cla_tag,
  md_cla_mbx,
  md_cla_mby,
  md_cla_use,
  md_cla_mv
);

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
  `include "fv_cfg_derived.vh"
  `include "fv_defs.vh"
  `include "fv_if.vh"
  `include "fv_belt.vh"

  localparam integer MW = FV_MV2_W;
  localparam integer RW = FV_REFIDX_W;
  localparam integer SL_LSB = FV_NCR_SKMV_LSB;  // SKMV, DREF[2], DMV[8]: contiguous fields
  localparam integer SL_W = FV_NCR_I4A_LSB - FV_NCR_SKMV_LSB;

  generate
    if ((FV_CFG_ERR != 0) || (FV_BELT_CFG_OK == 0) || ((CFG_FME_EN != 0) && (CFG_FME_EN != 1)) ||
        (SL_W != 9 * MW + 2 * RW) || (FV_NCR_DREF_LSB != SL_LSB + MW)) begin : g_bad_cfg
      $error("fv_md_cla: configuration parameters out of range");
    end
  endgenerate

  // Clock and reset
  input wire clk;  // clock
  input wire rst_n;  // reset, active low, asynchronous
  // Frame-parameter table
  input wire [FV_TAG_N*FV_FTB_W-1:0] sch_ftab;  // entries; md reads level_idc
  // Context response of an MB
  input wire md_cla_take;  // a context response transfer (one cycle)
  input wire [FV_MBH_W-1:0] md_cla_mbh;  // its MB's MBH
  input wire [FV_NCR_W-1:0] md_cla_ctx;  // the response (FV_NCR)
  output wire md_cla_idle;  // no MB in the pipeline
  // Start of the MB's chroma reads (fv_md_crq)
  output reg md_cla_start;  // slot 0 usable: start (one cycle)
  output wire [FV_TAG_W-1:0] md_cla_tag;  // frame tag
  output wire [FV_MBX_W-1:0] md_cla_mbx;  // MB column
  output wire [FV_MBY_W-1:0] md_cla_mby;  // MB row
  output wire [1:0] md_cla_use;  // list l used by slot 0
  output wire [8*MW-1:0] md_cla_mv;  // MV of element 2q + l

  // ---------------------------------------------------------------------------------------
  // c0: the response's fields
  // ---------------------------------------------------------------------------------------
  reg     [FV_MBH_W-1:0] md_cla_mbh_q;
  reg     [    SL_W-1:0] md_cla_sl_q;
  reg     [         7:0] md_cla_level_q;
  reg     [FV_FTB_W-1:0] md_cla_ftab_e;
  integer                kt;
  always @* begin
    md_cla_ftab_e = sch_ftab[0+:FV_FTB_W];
    for (kt = 1; kt < FV_TAG_N; kt = kt + 1) begin
      if (md_cla_mbh[FV_MBH_TAG_LSB+:FV_MBH_TAG_W] == kt[FV_TAG_W-1:0]) begin
        md_cla_ftab_e = sch_ftab[kt*FV_FTB_W+:FV_FTB_W];
      end
    end
  end

  always @(posedge clk) begin
    if (md_cla_take) begin
      md_cla_mbh_q   <= md_cla_mbh;
      md_cla_sl_q    <= md_cla_ctx[SL_LSB+:SL_W];
      md_cla_level_q <= md_cla_ftab_e[FV_FTB_LEVEL_LSB+:FV_FTB_LEVEL_W];
    end
  end

  // Pipeline valids: c1 (reachability request), c3 (result), c4 (start decision)
  reg        md_cla_v1_q;
  wire       md_cla_rc_valid;
  wire       md_cla_rc_ok;
  wire [7:0] md_cla_rc_each;
  reg        md_cla_v4_q;
  reg        md_cla_ok_q;
  reg        md_cla_busy_q;  // from the transfer to the start cycle

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_cla_v1_q   <= 1'b0;
      md_cla_v4_q   <= 1'b0;
      md_cla_busy_q <= 1'b0;
    end else begin
      md_cla_v1_q <= md_cla_take;
      md_cla_v4_q <= md_cla_rc_valid;
      if (md_cla_take) begin
        md_cla_busy_q <= 1'b1;
      end else if (md_cla_v4_q) begin
        md_cla_busy_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (md_cla_rc_valid) begin
      md_cla_ok_q <= md_cla_rc_ok;
    end
  end

  assign md_cla_idle = !md_cla_busy_q && !md_cla_take && !md_cla_start;

  // ---------------------------------------------------------------------------------------
  // Slot-0 motion (fv_md_fmot without FMR entries) and reachability
  // ---------------------------------------------------------------------------------------
  wire [             FV_FTYPE_W-1:0] md_cla_ft = md_cla_mbh_q[FV_MBH_FT_LSB+:FV_MBH_FT_W];
  wire [               FV_NCR_W-1:0] md_cla_cx;
  wire [               FV_FMH_W-1:0] md_cla_hdr = {FV_FMH_W{1'b0}};
  wire [FV_FMR_ENTRIES*FV_FMR_W-1:0] md_cla_fmr = {FV_FMR_ENTRIES * FV_FMR_W{1'b0}};

  generate
    if (SL_LSB > 0) begin : g_cx_lo
      assign md_cla_cx[SL_LSB-1:0] = {SL_LSB{1'b0}};
    end
    if (SL_LSB + SL_W < FV_NCR_W) begin : g_cx_hi
      assign md_cla_cx[FV_NCR_W-1:SL_LSB+SL_W] = {(FV_NCR_W - SL_LSB - SL_W) {1'b0}};
    end
  endgenerate
  assign md_cla_cx[SL_LSB+:SL_W] = md_cla_sl_q;

  wire [            2:0] md_cla_svalid;
  wire [  3*FV_PT_W-1:0] md_cla_spt;
  wire [3*4*FV_PD_W-1:0] md_cla_spd;
  wire [     3*8*MW-1:0] md_cla_smv;
  wire [     3*8*RW-1:0] md_cla_qref;
  wire [     3*8*MW-1:0] md_cla_qmv;
  wire [            1:0] md_cla_merge;
  wire [            1:0] md_cla_duse;
  wire [       8*MW-1:0] md_cla_rcmv;
  wire [            7:0] md_cla_rcuse;

  fv_md_fmot #(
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
    .FRAMES_IN_FLIGHT(FRAMES_IN_FLIGHT),
    .FME_EN          (FME_EN)
  ) u_mot (
    .md_fm_ft    (md_cla_ft),
    .md_fm_hdr   (md_cla_hdr),
    .md_fm_fmr   (md_cla_fmr),
    .md_fm_ctx   (md_cla_cx),
    .md_fm_s0ok  (md_cla_ok_q),
    .md_fm_svalid(md_cla_svalid),
    .md_fm_spt   (md_cla_spt),
    .md_fm_spd   (md_cla_spd),
    .md_fm_smv   (md_cla_smv),
    .md_fm_qref  (md_cla_qref),
    .md_fm_qmv   (md_cla_qmv),
    .md_fm_merge (md_cla_merge),
    .md_fm_duse  (md_cla_duse),
    .md_fm_rc_mv (md_cla_rcmv),
    .md_fm_rc_use(md_cla_rcuse)
  );

  fv_md_reach #(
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
    .FRAMES_IN_FLIGHT(FRAMES_IN_FLIGHT),
    .FME_EN          (FME_EN)
  ) u_reach (
    .clk            (clk),
    .rst_n          (rst_n),
    .md_rc_in_valid (md_cla_v1_q),
    .md_rc_in_b     (md_cla_ft == FV_FTYPE_B),
    .md_rc_in_mby   (md_cla_mby),
    .md_rc_in_btop  (md_cla_mbh_q[FV_MBH_BTOP_LSB+:2*FV_BTOP_W]),
    .md_rc_in_level (md_cla_level_q),
    .md_rc_in_mv    (md_cla_rcmv),
    .md_rc_in_use   (md_cla_rcuse),
    .md_rc_out_valid(md_cla_rc_valid),
    .md_rc_out_ok   (md_cla_rc_ok),
    .md_rc_out_each (md_cla_rc_each)
  );

  // c4: start when slot 0 is a candidate (md_cla_ok_q holds the reachability of this MB)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_cla_start <= 1'b0;
    end else begin
      md_cla_start <= md_cla_v4_q && md_cla_svalid[0];
    end
  end

  reg [     1:0] md_cla_use_q;
  reg [8*MW-1:0] md_cla_mv_q;
  always @(posedge clk) begin
    if (md_cla_v4_q) begin
      md_cla_use_q <= md_cla_duse;
      md_cla_mv_q  <= md_cla_qmv[0+:8*MW];
    end
  end

  assign md_cla_tag = md_cla_mbh_q[FV_MBH_TAG_LSB+:FV_MBH_TAG_W];
  assign md_cla_mbx = md_cla_mbh_q[FV_MBH_MBX_LSB+:FV_MBH_MBX_W];
  assign md_cla_mby = md_cla_mbh_q[FV_MBH_MBY_LSB+:FV_MBH_MBY_W];
  assign md_cla_use = md_cla_use_q;
  assign md_cla_mv  = md_cla_mv_q;

  wire unused_cla = |{md_cla_rc_each, md_cla_ftab_e, md_cla_mbh_q, md_cla_svalid[2:1], md_cla_spt,
      md_cla_spd, md_cla_smv, md_cla_qref, md_cla_qmv[8*MW+:16*MW], md_cla_merge, md_cla_cx,
      md_cla_hdr, md_cla_fmr, md_cla_ctx};

endmodule
