// fv_mc_lrd: luma block reads of motion compensation, response buffer, footprint row streaming
//   and lease release (doc/mc.rst, Luma reads).
// Function: per MB of a P or B frame (coding order), for each quadrant q = 0..3 and list
//   l = 0, 1 with REF[2q + l] used (a job), reads the 16x16 luma area at partition
//   (floor((X - 2) / 4), floor((Y - 2) / 4)), X, Y = the quadrant's integer position, with
//   NRD = (16 / FV_RD_BLK)^2 block reads into a response buffer of SLOTS jobs, then streams
//   its 13 footprint rows (13 pixels each) to fv_mc_lflt, one row per cycle, jobs back to back.
//   After the MB's last response (intra MBs: at once) it sends the lease release. The first
//   job of an MB streams only with lr_wr_ok (an output half may be written) and claims it.
// Latency: a job's first footprint row is on lr_row_* five cycles after its last response
//   (response register, stages R decide, A read, D select, O out); rows follow one per cycle.
// Handshakes: lr_mb valid/ready (ready pulses when the MB is finished: record read in place);
//   mc_rfc_brd valid/ready with responses accepted without back-pressure; mc_rfc_rel event;
//   lr_start pulses when an inter MB starts, lr_claim when its first job streams.
// Reset: rst_n resets the control state, counters and valids; buffers have no reset.
module fv_mc_lrd #(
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
  parameter integer FRAMES_IN_FLIGHT = 4,       // frames in the pipeline at once
  parameter integer FME_EN           = 1        // 1: fractional search built
) (
  clk,
  rst_n,
  lr_mb_valid,
  lr_mb_ready,
  lr_mb_tag,
  lr_mb_pos,
  lr_mb_mbx,
  lr_mb_mby,
  lr_mb_inter,
  lr_mb_ref,
  lr_mb_mv,
  lr_start,
  lr_wr_ok,
  lr_claim,
  mc_rfc_brd_valid,
  mc_rfc_brd_ready,
  mc_rfc_brd_data,
  mc_rfc_brd_rvalid,
  mc_rfc_brd_rdata,
  mc_rfc_rel_valid,
  mc_rfc_rel_data,
  lr_row_valid,
  lr_row_px,
  lr_row_sb
);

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

  localparam integer NSX = 16 / FV_RD_BLK;  // block reads per 16-pixel row of the area
  localparam integer NRD = NSX * NSX;  // block reads per job
  localparam integer SLOTS = 4;  // jobs held in the response buffer
  localparam integer SLOT_W = 2;
  localparam integer NSX_W = (NSX > 1) ? $clog2(NSX) : 1;
  localparam integer RD_W = (NRD > 1) ? $clog2(NRD) : 1;
  localparam integer RD_LAST_I = NRD - 1;
  localparam [RD_W-1:0] RD_LAST = RD_LAST_I[RD_W-1:0];  // last block read of a job
  localparam integer RB_DEPTH = SLOTS * NSX;  // words per response RAM (one RAM per column)
  localparam integer RB_AW = $clog2(RB_DEPTH);
  localparam integer BLK_ROW_W = 8 * FV_RD_BLK;  // bits of one block row
  localparam integer SB_W = 13;  // fv_mc_lflt sideband
  localparam integer OUT_W = 4;  // outstanding block reads, 0..SLOTS * NRD
  localparam [1:0] MODE_SINGLE = 2'd0;
  localparam [1:0] MODE_BI0 = 2'd1;
  localparam [1:0] MODE_BI1 = 2'd2;
  // Job descriptor: fx, fy, ox, oy, q, mode, last, first
  localparam integer JD_W = 2 + 2 + 2 + 2 + 2 + 2 + 1 + 1;
  localparam integer JD_FIRST = 13;  // first job of the MB
  localparam integer JD_OY_LSB = 6;  // fields: fx 0, fy 2, ox 4, oy 6, q 8, mode 10, last 12

  // Clock and reset
  input wire clk;  // clock
  input wire rst_n;  // reset, active low, async
  // MB record (held until lr_mb_ready)
  input wire lr_mb_valid;  // record offered
  output wire lr_mb_ready;  // pulse: MB finished
  input wire [FV_TAG_W-1:0] lr_mb_tag;  // frame tag
  input wire [FV_POS_W-1:0] lr_mb_pos;  // coding-order position
  input wire [FV_MBX_W-1:0] lr_mb_mbx;  // MB column
  input wire [FV_MBY_W-1:0] lr_mb_mby;  // MB row
  input wire lr_mb_inter;  // MB kind FV_MBK_P_SKIP or above
  input wire [8*FV_REFIDX_W-1:0] lr_mb_ref;  // REF[2q + l]
  input wire [8*FV_MV2_W-1:0] lr_mb_mv;  // MV[2q + l]
  // Output half claim
  output wire lr_start;  // pulse: an inter MB starts (its header is queued)
  input wire lr_wr_ok;  // an output half may be claimed
  output wire lr_claim;  // pulse: the MB's first job streams and claims the half
  // Belt block reads
  output wire mc_rfc_brd_valid;  // request offered
  input wire mc_rfc_brd_ready;  // rfc takes it
  output wire [FV_BRQ_W-1:0] mc_rfc_brd_data;  // FV_BRQ record
  input wire mc_rfc_brd_rvalid;  // response strobe
  input wire [FV_BRD_W-1:0] mc_rfc_brd_rdata;  // FV_RD_BLK x FV_RD_BLK pixels
  // Lease release
  output wire mc_rfc_rel_valid;  // event
  output wire [FV_LSR_W-1:0] mc_rfc_rel_data;  // FV_LSR record
  // Footprint rows to fv_mc_lflt
  output wire lr_row_valid;  // row valid
  output wire [13*8-1:0] lr_row_px;  // pixel c at [8 c +: 8]
  output wire [SB_W-1:0] lr_row_sb;  // sideband

  generate
    if (FV_CFG_ERR != 0) begin : g_bad_cfg
      $error("fv_mc_lrd: configuration constraint violated (FV_CFG_ERR)");
    end
    if ((FV_RD_BLK != 16) && (FV_RD_BLK != 8)) begin : g_bad_blk
      $error("fv_mc_lrd: block reads must be 16x16 or 8x8");
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // Issue state
  // ---------------------------------------------------------------------------------------
  localparam [1:0] IS_IDLE = 2'd0;  // waiting for an MB record (and a free half if inter)
  localparam [1:0] IS_SETUP = 2'd1;  // job j: geometry, or skip an unused job
  localparam [1:0] IS_ISSUE = 2'd2;  // block reads of job j
  localparam [1:0] IS_DRAIN = 2'd3;  // all reads issued: wait for the responses, release

  reg     [            1:0] is_st_q;
  reg     [            2:0] is_job_q;  // job j = 2q + l
  reg     [       RD_W-1:0] is_sub_q;  // block read of the job
  reg     [      OUT_W-1:0] is_out_q;  // block reads requested and not answered
  reg     [            2:0] is_jobs_q;  // jobs in the response buffer, 0..SLOTS
  reg                       is_req_v_q;  // request register full
  reg     [   FV_BRQ_W-1:0] is_req_q;
  reg                       is_rel_v_q;
  reg     [   FV_LSR_W-1:0] is_rel_q;
  reg                       is_start_q;
  reg                       is_first_q;  // no job of the MB pushed yet
  reg                       is_done_q;  // pulse: record finished
  // Geometry of the current job
  reg                       is_list_q;
  reg     [   FV_PPX_W-1:0] is_px_q;
  reg     [   FV_PPY_W-1:0] is_py_q;
  reg     [       JD_W-1:0] is_jd_q;

  wire    [            1:0] is_q = is_job_q[2:1];
  wire                      is_l = is_job_q[0];
  reg     [FV_REFIDX_W-1:0] is_ref;  // REF and MV of job j, REF of the job's other list
  reg     [FV_REFIDX_W-1:0] is_ref_other;
  reg     [   FV_MV2_W-1:0] is_mv;
  integer                   ji;
  always @* begin
    is_ref       = FV_REFIDX_NONE;
    is_ref_other = FV_REFIDX_NONE;
    is_mv        = {FV_MV2_W{1'b0}};
    for (ji = 0; ji < 8; ji = ji + 1) begin
      if (is_job_q == ji[2:0]) begin
        is_ref = lr_mb_ref[ji*FV_REFIDX_W +: FV_REFIDX_W];
        is_mv  = lr_mb_mv[ji*FV_MV2_W +: FV_MV2_W];
      end
      if ({is_q, !is_l} == ji[2:0]) is_ref_other = lr_mb_ref[ji*FV_REFIDX_W +: FV_REFIDX_W];
    end
  end
  wire [FV_REFIDX_W-1:0] is_ref_q3l1 = lr_mb_ref[7*FV_REFIDX_W +: FV_REFIDX_W];
  wire                   is_used = (is_ref != FV_REFIDX_NONE);
  wire                   is_bi = is_used && (is_ref_other != FV_REFIDX_NONE);
  wire                   is_last_job = (is_q == 2'd3) && (is_l || (is_ref_q3l1 == FV_REFIDX_NONE));
  wire [    FV_MV_W-1:0] is_mvx = is_mv[FV_MV_X_LSB +: FV_MV_W];
  wire [    FV_MV_W-1:0] is_mvy = is_mv[FV_MV_Y_LSB +: FV_MV_W];

  // Footprint origin: X = 16 MBX + 8 (q mod 2) + (mvx >> 2) - 2 (likewise Y), signed pixels in
  // CO_W bits; a usable MV keeps it inside the partition range of the request fields
  localparam integer CO_W = 16;
  localparam signed [CO_W-1:0] CO_TWO = 2;  // 6-tap margin left of and above the block
  wire signed [CO_W-1:0] is_fx0 = $signed(
    {{(CO_W - FV_MBX_W - 4) {1'b0}}, lr_mb_mbx, is_q[0], 3'b000}
  ) + $signed(
    {{(CO_W - FV_MV_W + 2) {is_mvx[FV_MV_W-1]}}, is_mvx[FV_MV_W-1:2]}
  ) - CO_TWO;
  wire signed [CO_W-1:0] is_fy0 = $signed(
    {{(CO_W - FV_MBY_W - 4) {1'b0}}, lr_mb_mby, is_q[1], 3'b000}
  ) + $signed(
    {{(CO_W - FV_MV_W + 2) {is_mvy[FV_MV_W-1]}}, is_mvy[FV_MV_W-1:2]}
  ) - CO_TWO;

  wire is_req_fire = is_req_v_q && mc_rfc_brd_ready;
  wire is_req_free = !is_req_v_q || mc_rfc_brd_ready;
  wire is_credit = (is_jobs_q < SLOTS[2:0]);
  wire is_issue = (is_st_q == IS_ISSUE) && is_req_free && ((is_sub_q != {RD_W{1'b0}}) || is_credit);
  wire is_sub_last = (is_sub_q == RD_LAST);
  wire is_jd_push = is_issue && (is_sub_q == {RD_W{1'b0}});
  wire is_start = (is_st_q == IS_IDLE) && lr_mb_valid && !is_done_q;
  wire is_drained = (is_st_q == IS_DRAIN) && (is_out_q == {OUT_W{1'b0}}) && !is_rel_v_q &&
                    !is_done_q;

  // Streamer side events used by the issue counters
  wire st_job_end;  // a job's last row leaves the buffer
  wire rb_resp;  // a response is in the response register

  // Next state
  reg [1:0] is_st_nxt;
  always @* begin
    is_st_nxt = is_st_q;
    case (is_st_q)
      IS_IDLE: if (is_start) is_st_nxt = lr_mb_inter ? IS_SETUP : IS_DRAIN;
      IS_SETUP: begin
        if (is_used) is_st_nxt = IS_ISSUE;
        else if (is_job_q == 3'd7) is_st_nxt = IS_DRAIN;
      end
      IS_ISSUE: begin
        if (is_issue && is_sub_last) is_st_nxt = (is_job_q == 3'd7) ? IS_DRAIN : IS_SETUP;
      end
      default: if (is_drained) is_st_nxt = IS_IDLE;
    endcase
  end

  // Control registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      is_st_q    <= IS_IDLE;
      is_job_q   <= 3'd0;
      is_sub_q   <= {RD_W{1'b0}};
      is_out_q   <= {OUT_W{1'b0}};
      is_jobs_q  <= 3'd0;
      is_req_v_q <= 1'b0;
      is_rel_v_q <= 1'b0;
      is_start_q <= 1'b0;
      is_first_q <= 1'b0;
      is_done_q  <= 1'b0;
    end else begin
      is_st_q    <= is_st_nxt;
      is_start_q <= is_start && lr_mb_inter;
      if (is_start) is_first_q <= 1'b1;
      else if (is_jd_push) is_first_q <= 1'b0;
      is_rel_v_q <= is_drained;
      is_done_q  <= is_drained;
      if (is_start) is_job_q <= 3'd0;
      else if ((is_st_q == IS_SETUP) && !is_used) is_job_q <= is_job_q + 3'd1;
      else if (is_issue && is_sub_last) is_job_q <= is_job_q + 3'd1;
      if (is_issue)
        is_sub_q <= is_sub_last ? {RD_W{1'b0}} : (is_sub_q + {{(RD_W - 1) {1'b0}}, 1'b1});
      if (is_issue) is_req_v_q <= 1'b1;
      else if (is_req_fire) is_req_v_q <= 1'b0;
      is_out_q  <= is_out_q + {{(OUT_W - 1) {1'b0}}, is_issue} - {{(OUT_W - 1) {1'b0}}, rb_resp};
      is_jobs_q <= is_jobs_q + {2'b00, is_jd_push} - {2'b00, st_job_end};
    end
  end

  // Job geometry and request data
  wire [FV_PPX_W-1:0] is_sub_dx;
  wire [FV_PPY_W-1:0] is_sub_dy;
  generate
    if (NSX > 1) begin : g_sub2
      // 8x8 reads: sub-read s covers the area's column s mod 2, row s / 2 (2 partitions each)
      assign is_sub_dx = {{(FV_PPX_W - 2) {1'b0}}, is_sub_q[0], 1'b0};
      assign is_sub_dy = {{(FV_PPY_W - 2) {1'b0}}, is_sub_q[NSX_W], 1'b0};
    end else begin : g_sub1
      assign is_sub_dx = {FV_PPX_W{1'b0}};
      assign is_sub_dy = {FV_PPY_W{1'b0}};
    end
  endgenerate

  always @(posedge clk) begin
    if ((is_st_q == IS_SETUP) && is_used) begin
      is_list_q <= is_l;
      is_px_q <= is_fx0[2 +: FV_PPX_W];
      is_py_q <= is_fy0[2 +: FV_PPY_W];
      is_jd_q <= {
        1'b0,
        is_last_job,
        (is_bi ? (is_l ? MODE_BI1 : MODE_BI0) : MODE_SINGLE),
        is_q,
        is_fy0[1:0],
        is_fx0[1:0],
        is_mvy[1:0],
        is_mvx[1:0]
      };
    end
    if (is_issue) begin
      is_req_q[FV_BRQ_LIST_LSB +: FV_BRQ_LIST_W] <= is_list_q;
      is_req_q[FV_BRQ_PX_LSB +: FV_BRQ_PX_W]     <= is_px_q + is_sub_dx;
      is_req_q[FV_BRQ_PY_LSB +: FV_BRQ_PY_W]     <= is_py_q + is_sub_dy;
    end
    if (is_drained) begin
      is_rel_q[FV_LSR_TAG_LSB +: FV_LSR_TAG_W] <= lr_mb_tag;
      is_rel_q[FV_LSR_POS_LSB +: FV_LSR_POS_W] <= lr_mb_pos;
    end
  end

  assign mc_rfc_brd_valid = is_req_v_q;
  assign mc_rfc_brd_data  = is_req_q;
  assign mc_rfc_rel_valid = is_rel_v_q;
  assign mc_rfc_rel_data  = is_rel_q;
  assign lr_start         = is_start_q;
  assign lr_mb_ready      = is_done_q;

  // ---------------------------------------------------------------------------------------
  // Job descriptors (issue order = response order = stream order)
  // ---------------------------------------------------------------------------------------
  wire            jd_valid;
  wire            jd_ready;
  wire [JD_W-1:0] jd_data;
  wire [     2:0] jd_level;
  wire            jd_in_ready;

  fv_fifo_sync #(
    .WIDTH  (JD_W),
    .DEPTH  (SLOTS),
    .OUT_REG(0),
    .LEVEL_W(3)
  ) u_jd_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (is_jd_push),
    .in_ready (jd_in_ready),
    .in_data  ({is_first_q, is_jd_q[JD_W-2:0]}),
    .out_valid(jd_valid),
    .out_ready(jd_ready),
    .out_data (jd_data),
    .level    (jd_level)
  );

  // ---------------------------------------------------------------------------------------
  // Response register: the belt response is registered at the input, so that the response
  // strobe from rfc loads only these flip-flops and the data enables (no RAM macro pin, no
  // counter logic); everything below works on the registered response, one cycle later.
  // rb_v_q feeds the counters; rb_wen_n_q, a copy held inverted (so that synthesis keeps it
  // apart from rb_v_q), is the RAMs' write enable, whose net reaches every RAM macro.
  // ---------------------------------------------------------------------------------------
  reg                rb_v_q;  // response register full
  reg                rb_wen_n_q;  // inverted copy of rb_v_q: RAM write enable
  reg [FV_BRD_W-1:0] rb_data_q;  // response block

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rb_v_q     <= 1'b0;
      rb_wen_n_q <= 1'b1;
    end else begin
      rb_v_q     <= mc_rfc_brd_rvalid;
      rb_wen_n_q <= !mc_rfc_brd_rvalid;
    end
  end

  always @(posedge clk) begin
    if (mc_rfc_brd_rvalid) rb_data_q <= mc_rfc_brd_rdata;
  end

  assign rb_resp = rb_v_q;
  wire              rb_wen = !rb_wen_n_q;  // equals rb_v_q

  // ---------------------------------------------------------------------------------------
  // Response buffer: one RAM per 8-pixel column group at 8x8 reads, word slot * NSX + row
  // ---------------------------------------------------------------------------------------
  reg  [  RD_W-1:0] rb_idx_q;  // response index within the job
  reg  [SLOT_W-1:0] rb_wslot_q;  // slot of the job being written (counter)
  // Copy of the write slot for the RAM write address only, held inverted: the address net
  // reaches every RAM macro, and the counter's own increment must not see that load (an equal
  // copy would be merged with the counter by synthesis)
  reg  [SLOT_W-1:0] rb_wadr_n_q;
  reg  [       2:0] rb_ready_q;  // jobs whose responses are all in the buffer
  wire              rb_job_in = rb_resp && (rb_idx_q == RD_LAST);
  wire [SLOT_W-1:0] rb_wslot_nxt = rb_wslot_q + {{(SLOT_W - 1) {1'b0}}, rb_job_in};
  wire [SLOT_W-1:0] rb_wadr = ~rb_wadr_n_q;  // equals rb_wslot_q
  wire              st_start;  // the streamer takes a ready job

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rb_idx_q    <= {RD_W{1'b0}};
      rb_wslot_q  <= {SLOT_W{1'b0}};
      rb_wadr_n_q <= {SLOT_W{1'b1}};
      rb_ready_q  <= 3'd0;
    end else begin
      if (rb_resp) rb_idx_q <= rb_job_in ? {RD_W{1'b0}} : (rb_idx_q + {{(RD_W - 1) {1'b0}}, 1'b1});
      if (rb_job_in) rb_wslot_q <= rb_wslot_nxt;
      rb_wadr_n_q <= ~rb_wslot_nxt;
      rb_ready_q  <= rb_ready_q + {2'b00, rb_job_in} - {2'b00, st_start};
    end
  end

  // ---------------------------------------------------------------------------------------
  // Streamer: stage R decides the read of footprint row k, stage A reads it from registers
  // (read enable and address straight from flip-flops), stage D selects and aligns the rows
  // ---------------------------------------------------------------------------------------
  reg               st_act_q;  // a job is streaming
  reg  [       3:0] st_k_q;  // footprint row 0..12
  reg  [SLOT_W-1:0] st_rslot_q;
  reg  [  JD_W-1:0] st_jd_q;
  wire              st_row_last = st_act_q && (st_k_q == 4'd12);
  assign st_start   = jd_valid && (rb_ready_q != 3'd0) && (!st_act_q || st_row_last) &&
                      (!jd_data[JD_FIRST] || lr_wr_ok);
  reg st_claim_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_claim_q <= 1'b0;
    end else begin
      st_claim_q <= st_start && jd_data[JD_FIRST];
    end
  end
  assign lr_claim   = st_claim_q;
  assign jd_ready   = st_start;
  assign st_job_end = st_row_last;

  // Rows of the area for row k of the current job (or row 0 of the starting job)
  wire [  JD_W-1:0] st_jd = st_start ? jd_data : st_jd_q;
  wire [       3:0] st_k = st_start ? 4'd0 : (st_k_q + 4'd1);
  wire [SLOT_W-1:0] st_slot = st_start ? (st_rslot_q + (st_act_q ? 2'd1 : 2'd0)) : st_rslot_q;
  wire [       3:0] st_oy = {2'b00, st_jd[JD_OY_LSB +: 2]};
  wire [       3:0] st_wrow = st_oy + st_k;  // area row 0..15
  wire              st_rd = st_start || (st_act_q && !st_row_last);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_act_q   <= 1'b0;
      st_k_q     <= 4'd0;
      st_rslot_q <= {SLOT_W{1'b0}};
    end else begin
      if (st_start) st_act_q <= 1'b1;
      else if (st_row_last) st_act_q <= 1'b0;
      if (st_rd) st_k_q <= st_k;
      if (st_start && st_act_q) st_rslot_q <= st_rslot_q + {{(SLOT_W - 1) {1'b0}}, 1'b1};
      else if (st_row_last && !st_start) st_rslot_q <= st_rslot_q + {{(SLOT_W - 1) {1'b0}}, 1'b1};
    end
  end

  always @(posedge clk) begin
    if (st_start) st_jd_q <= jd_data;
  end

  // RAM read address of stage R
  wire [       RB_AW-1:0] rb_waddr;
  wire [       RB_AW-1:0] rb_raddr;
  wire [NSX*FV_BRD_W-1:0] rb_rdata;
  wire [       NSX_W-1:0] rb_wsx;
  generate
    if (NSX > 1) begin : g_addr2
      assign rb_wsx   = rb_idx_q[0 +: NSX_W];
      assign rb_waddr = {rb_wadr, rb_idx_q[NSX_W +: NSX_W]};
      assign rb_raddr = {st_slot, st_wrow[3 -: NSX_W]};
    end else begin : g_addr1
      assign rb_wsx   = 1'b0;
      assign rb_waddr = rb_wadr;
      assign rb_raddr = st_slot;
    end
  endgenerate

  // Stage A: the read decided in stage R, registered; sa_v_q is the RAMs' read enable and the
  // enable of stage D, straight from a flip-flop. The RAM reads at the end of stage A; the slot
  // read stays allocated until that edge (is_jobs_q frees it at the same edge, and its next
  // response is written at least three cycles later).
  reg             sa_v_q;  // stage valid: RAM read enable
  reg [RB_AW-1:0] sa_raddr_q;  // RAM read address
  reg [      3:0] sa_wrow_q;
  reg [      3:0] sa_k_q;
  reg [ JD_W-1:0] sa_jd_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sa_v_q <= 1'b0;
    end else begin
      sa_v_q <= st_rd;
    end
  end

  always @(posedge clk) begin
    if (st_rd) begin
      sa_raddr_q <= rb_raddr;
      sa_wrow_q  <= st_wrow;
      sa_k_q     <= st_k;
      sa_jd_q    <= st_jd;
    end
  end

  // RAMs
  genvar gx;
  generate
    for (gx = 0; gx < NSX; gx = gx + 1) begin : g_rb
      fv_ram_1r1w #(
        .WIDTH (FV_BRD_W),
        .DEPTH (RB_DEPTH),
        .ADDR_W(RB_AW)
      ) u_ram (
        .clk    (clk),
        .wr_en  (rb_wen && (rb_wsx == gx[NSX_W-1:0])),
        .wr_addr(rb_waddr),
        .wr_data(rb_data_q),
        .rd_en  (sa_v_q),
        .rd_addr(sa_raddr_q),
        .rd_data(rb_rdata[gx*FV_BRD_W +: FV_BRD_W])
      );
    end
  endgenerate

  // Stage D: block row select, concatenation to 16 pixels, shift by ox to 13 pixels
  reg            sd_v_q;
  reg [     3:0] sd_wrow_q;
  reg [     3:0] sd_k_q;
  reg [JD_W-1:0] sd_jd_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sd_v_q <= 1'b0;
    end else begin
      sd_v_q <= sa_v_q;
    end
  end

  always @(posedge clk) begin
    if (sa_v_q) begin
      sd_wrow_q <= sa_wrow_q;
      sd_k_q    <= sa_k_q;
      sd_jd_q   <= sa_jd_q;
    end
  end

  wire [                 16*8-1:0] sd_row16;
  wire [FV_RD_BLK == 16 ? 3 : 2:0] sd_brow = sd_wrow_q[(FV_RD_BLK == 16 ? 3 : 2):0];
  generate
    for (gx = 0; gx < NSX; gx = gx + 1) begin : g_row
      reg     [BLK_ROW_W-1:0] brow;  // block row sd_brow of RAM gx
      integer                 bi;
      always @* begin
        brow = {BLK_ROW_W{1'b0}};
        for (bi = 0; bi < FV_RD_BLK; bi = bi + 1) begin
          if (sd_brow == bi[(FV_RD_BLK == 16 ? 3 : 2):0]) begin
            brow = rb_rdata[gx*FV_BRD_W + bi*BLK_ROW_W +: BLK_ROW_W];
          end
        end
      end
      assign sd_row16[gx*BLK_ROW_W +: BLK_ROW_W] = brow;
    end
  endgenerate
  wire [     1:0] sd_ox = sd_jd_q[4 +: 2];
  wire [16*8-1:0] sd_shift = sd_row16 >> {sd_ox, 3'b000};

  reg             so_v_q;
  reg  [13*8-1:0] so_px_q;
  reg  [SB_W-1:0] so_sb_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      so_v_q <= 1'b0;
    end else begin
      so_v_q <= sd_v_q;
    end
  end

  // Sideband of fv_mc_lflt: k, fx, fy, q, mode, last
  always @(posedge clk) begin
    if (sd_v_q) begin
      so_px_q <= sd_shift[13*8-1:0];
      so_sb_q <= {sd_jd_q[12], sd_jd_q[11:10], sd_jd_q[9:8], sd_jd_q[3:2], sd_jd_q[1:0], sd_k_q};
    end
  end

  assign lr_row_valid = so_v_q;
  assign lr_row_px    = so_px_q;
  assign lr_row_sb    = so_sb_q;

  // The descriptor FIFO never refuses (is_jobs_q bounds it) and its level is not needed; the
  // coordinate bits above the request fields are zero or sign for a usable MV; the row bit
  // the 16x16 block row select does not use; descriptor fields used only at stage R
  wire lr_unused = ^{sd_wrow_q[3], is_fx0[CO_W-1:FV_PPX_W+2], is_fy0[CO_W-1:FV_PPY_W+2],
                     jd_in_ready, jd_level, sd_shift[16*8-1:13*8], sd_jd_q[JD_OY_LSB+:2],
                     sd_jd_q[JD_FIRST], is_jd_q[JD_FIRST]};

endmodule
