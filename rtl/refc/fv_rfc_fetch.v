// fv_rfc_fetch: fill requester of the belt (doc/belt.rst, physical columns and the column ring,
// bounds, fill order and look-ahead; doc/refc.rst).
// Function: takes group-start events (segments) in order; I-frame segments are dropped. For a
//   P or B segment it looks up the frame's size and reference bases, computes per list the
//   belt tile rows inside the frame and the tile index of the first one, and walks the
//   segment's tile columns -K .. W_mb - 1 + K in ring order. Each column's ring position is
//   admitted by the fill rule (positions admitted minus positions freed below NTC, the count
//   fch_live); then a column 0 .. W_mb - 1 sends its command to the fill writer and issues one
//   256-byte read per in-frame tile (L0 tiles, then L1 tiles, increasing tile row), a column
//   beyond the right edge sends a padding command, a column left of 0 only takes its position
//   (the writer pads it after column 0). A column of an aborted frame issues no read and is
//   marked for zero tiles. A change of frame kind waits for every position to be freed and
//   restarts the ring at slot 0.
// Latency: event to the first admission 4 cycles (5 with a ring restart); a column takes
//   2 cycles plus its reads (one per cycle while fill_mem_ar_ready is high).
// Handshakes: sch_rfc_grp, fill_mem_ar and fch_cmd valid/ready (valid and data registered);
//   rfc_sch_fill is an event (one per read issued); fch_ring_rst is a pulse.
module fv_rfc_fetch #(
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
  sch_abort,
  sch_rfc_grp_valid,
  sch_rfc_grp_ready,
  sch_rfc_grp_data,
  lse_adv,
  fill_mem_ar_valid,
  fill_mem_ar_ready,
  fill_mem_ar_data,
  rfc_sch_fill_valid,
  rfc_sch_fill_tag,
  fch_cmd_valid,
  fch_cmd_ready,
  fch_cmd_data,
  fch_ring_rst,
  fch_live,
  fch_idle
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
  localparam integer RFC_YW = FV_BTOP_W;  // signed tile row of the frame (units of 16 rows)
  localparam integer RFC_SW = FV_BELT_SLOT_W;  // physical slot
  localparam integer RFC_ZW = FV_SUB_POS_W;  // low bits of the ring position
  localparam integer RFC_CMD_W = FV_MBX_W + 2 + 2 * RFC_SW + 2 * RFC_ZW + 4 * RFC_TRW + 6;
  localparam integer TW = FV_MEM_ADDR_W - 8;  // tile index (256-byte units)
  localparam integer YW = RFC_YW;
  localparam integer XW = FV_MBX_W;
  localparam integer PW = XW + 2;  // column position c + K, 0 .. W_mb + 2K - 1
  localparam [RFC_SW:0] P_NTC = FV_BELT_P_TC[RFC_SW:0];
  localparam [RFC_SW:0] B_NTC = FV_BELT_B_TC[RFC_SW:0];
  localparam [PW-1:0] P_KP = FV_BELT_P_K[PW-1:0];
  localparam [PW-1:0] B_KP = FV_BELT_B_K[PW-1:0];
  localparam integer P_TRM_I = FV_BELT_P_TR - 1;
  localparam integer B_TRM_I = FV_BELT_B_TR - 1;
  localparam [RFC_TRW-1:0] P_TRM = P_TRM_I[RFC_TRW-1:0];
  localparam [RFC_TRW-1:0] B_TRM = B_TRM_I[RFC_TRW-1:0];
  localparam integer BEATS_M1 = FV_TILE_Y_BEATS - 1;

  // Clock and reset
  input wire clk;  // core clock
  input wire rst_n;  // reset, active low, asynchronous
  // Frame-parameter table and abort
  input wire [FV_TAG_N*FV_FTB_W-1:0] sch_ftab;  // entries by tag
  input wire [FV_TAG_N-1:0] sch_abort;  // frame of tag t aborted
  // Group-start events
  input wire sch_rfc_grp_valid;  // event offered
  output wire sch_rfc_grp_ready;  // event accepted
  input wire [FV_GRP_W-1:0] sch_rfc_grp_data;  // FV_GRP record
  // Positions freed by releases
  input wire [RFC_SW:0] lse_adv;  // ring positions freed this cycle
  // Fill reads
  output wire fill_mem_ar_valid;  // read request offered
  input wire fill_mem_ar_ready;  // read request accepted
  output wire [FV_MRQ_W-1:0] fill_mem_ar_data;  // FV_MRQ record
  // Reference traffic count
  output wire rfc_sch_fill_valid;  // event: one 256-byte read issued
  output wire [FV_TAG_W-1:0] rfc_sch_fill_tag;  // its frame tag
  // Column commands to the fill writer
  output wire fch_cmd_valid;  // command offered
  input wire fch_cmd_ready;  // command accepted
  output wire [RFC_CMD_W-1:0] fch_cmd_data;  // column command
  // Ring restart and state
  output wire fch_ring_rst;  // pulse: ring positions restart at 0
  output wire [RFC_SW:0] fch_live;  // positions admitted and not freed
  output wire fch_idle;  // no segment in progress

  localparam [3:0] F_IDLE = 4'd0;  // wait for a segment
  localparam [3:0] F_TOPS = 4'd1;  // tile rows inside the frame
  localparam [3:0] F_MUL = 4'd2;  // first in-frame frame tile row times W_mb
  localparam [3:0] F_BASE = 4'd3;  // tile index of the first in-frame tile per list
  localparam [3:0] F_RING = 4'd4;  // change of frame kind: wait for every position freed
  localparam [3:0] F_ADMIT = 4'd5;  // wait for the fill rule to admit the column's position
  localparam [3:0] F_CMD = 4'd6;  // column command offered to the writer
  localparam [3:0] F_ISSUE = 4'd7;  // tile reads of the column
  localparam [3:0] F_NEXT = 4'd8;  // next column

  // ---------------------------------------------------------------- group-start queue
  wire                gq_valid;
  wire [FV_GRP_W-1:0] gq_data;
  wire                gq_pop;
  wire [         2:0] gq_level;

  fv_fifo_sync #(
    .WIDTH  (FV_GRP_W),
    .DEPTH  (4),
    .OUT_REG(0),
    .LEVEL_W(3)
  ) u_grp_q (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (sch_rfc_grp_valid),
    .in_ready (sch_rfc_grp_ready),
    .in_data  (sch_rfc_grp_data),
    .out_valid(gq_valid),
    .out_ready(gq_pop),
    .out_data (gq_data),
    .level    (gq_level)
  );

  wire    [  FV_TAG_W-1:0] gq_tag = gq_data[FV_GRP_TAG_LSB+:FV_GRP_TAG_W];
  wire    [FV_FTYPE_W-1:0] gq_ft = gq_data[FV_GRP_FT_LSB+:FV_GRP_FT_W];
  reg     [  FV_FTB_W-1:0] gq_ftb;  // table entry of the event's tag (4:1 multiplexer)
  integer                  t;
  always @(*) begin
    gq_ftb = {FV_FTB_W{1'b0}};
    for (t = 0; t < FV_TAG_N; t = t + 1) begin
      if (gq_tag == t[FV_TAG_W-1:0]) begin
        gq_ftb = sch_ftab[t*FV_FTB_W+:FV_FTB_W];
      end
    end
  end

  // ---------------------------------------------------------------- segment registers
  reg [3:0] fch_st_q;  // state
  reg [FV_TAG_W-1:0] fch_tag_q;  // frame tag
  reg [FV_CH_W-1:0] fch_ch_q;  // channel
  reg fch_kb_q;  // B frame: two belts
  reg fch_kb_last_q;  // kind of the previous inter segment
  reg fch_any_q;  // an inter segment has been filled since reset
  reg [XW-1:0] fch_wm1_q;  // W_mb - 1
  reg [FV_MBY_W-1:0] fch_hm1_q;  // H_mb - 1
  reg [YW-1:0] fch_top_q[0:1];  // belt top per list, tile rows (signed)
  reg [TW-1:0] fch_ref_q[0:1];  // reference base per list, tile index
  reg [RFC_TRW-1:0] fch_trlo_q[0:1];  // first belt tile row inside the frame
  reg [RFC_TRW-1:0] fch_trhi_q[0:1];  // last belt tile row inside the frame
  reg [TW-1:0] fch_prod_q[0:1];  // first in-frame frame tile row times W_mb
  reg [TW-1:0] fch_base_q[0:1];  // tile index of (first in-frame row, column 0)
  reg [PW-1:0] fch_cpos_q;  // column position in the segment, c + K
  reg [RFC_SW-1:0] fch_slot_q;  // slot of the next position
  reg [RFC_ZW-1:0] fch_z_q;  // ring-position bits of the next position
  reg [RFC_SW-1:0] fch_bslot_q;  // slot of the segment's column -K
  reg [RFC_ZW-1:0] fch_bz_q;  // its ring-position bits
  reg [RFC_SW:0] fch_live_q;  // positions admitted and not yet freed
  reg fch_zero_q;  // column of an aborted frame: no reads
  reg fch_lst_q;  // list of the tile being requested
  reg [RFC_TRW-1:0] fch_tr_q;  // belt tile row of the tile being requested
  reg [TW-1:0] fch_addr_q;  // its tile index
  reg fch_ar_valid_q;  // request offered
  reg [FV_MRQ_W-1:0] fch_ar_data;  // request (registers and constants)
  reg fch_cmd_valid_q;  // command offered
  reg [RFC_CMD_W-1:0] fch_cmd_data_q;  // command
  reg fch_rst_q;  // ring restart pulse

  wire [XW:0] fch_w = {1'b0, fch_wm1_q} + 1'b1;  // W_mb
  wire [PW-1:0] fch_wp = {1'b0, fch_w};
  wire [RFC_SW:0] fch_ntc = fch_kb_q ? B_NTC : P_NTC;
  wire [PW-1:0] fch_k = fch_kb_q ? B_KP : P_KP;
  wire [PW-1:0] fch_last = fch_wp + {fch_k[PW-2:0], 1'b0} - 1'b1;  // W_mb + 2K - 1
  wire fch_inl = (fch_cpos_q >= fch_k) && (fch_cpos_q < fch_k + fch_wp);
  wire fch_padr = (fch_cpos_q >= fch_k + fch_wp);
  wire fch_col0 = (fch_cpos_q == fch_k);
  wire fch_colw = (fch_cpos_q == fch_k + {2'b00, fch_wm1_q});
  wire fch_pos0 = (fch_cpos_q == {PW{1'b0}});
  wire [RFC_TRW-1:0] fch_tr_max = fch_kb_q ? B_TRM : P_TRM;
  wire fch_admit = (fch_live_q < fch_ntc);
  wire fch_ar_fire = fch_ar_valid_q && fill_mem_ar_ready;
  wire fch_cmd_fire = fch_cmd_valid_q && fch_cmd_ready;
  wire fch_tile_last = (fch_tr_q == fch_trhi_q[fch_lst_q]) && (fch_lst_q == fch_kb_q);
  // column offset c = cpos - K as a tile-index increment (c >= 0 for columns in the frame)
  wire [PW-1:0] fch_c = fch_cpos_q - fch_k;
  wire [TW-1:0] fch_ct = {{(TW - PW) {1'b0}}, fch_c};

  assign gq_pop = (fch_st_q == F_IDLE) && gq_valid;

  // Belt tile rows inside the frame: ty = top + tr in 0 .. H_mb - 1
  wire [RFC_TRW-1:0] trlo_l   [0:1];
  wire [RFC_TRW-1:0] trhi_l   [0:1];
  wire [     TW-1:0] tylo_prod[0:1];  // frame tile row of the first in-frame belt row, x W_mb
  genvar gl;
  generate
    for (gl = 0; gl < 2; gl = gl + 1) begin : g_list
      wire signed [   YW:0] top_s = $signed({fch_top_q[gl][YW-1], fch_top_q[gl]});
      wire signed [   YW:0] neg_top = -top_s;
      wire signed [   YW:0] bot = $signed({{(YW + 1 - FV_MBY_W) {1'b0}}, fch_hm1_q}) - top_s;
      wire signed [   YW:0] trmax_s = $signed({{(YW + 1 - RFC_TRW) {1'b0}}, fch_tr_max});
      // first in-frame frame tile row = max(top, 0)
      wire        [ YW-1:0] tylo = fch_top_q[gl][YW-1] ? {YW{1'b0}} : fch_top_q[gl];
      // YW x (XW + 1)-bit product, once per segment, registered on both sides
      wire        [YW+XW:0] tylo_x = {{(XW + 1) {1'b0}}, tylo};
      wire        [YW+XW:0] w_x = {{YW{1'b0}}, fch_w};
      wire        [YW+XW:0] prod = tylo_x * w_x;
      assign tylo_prod[gl] = {{(TW - YW - XW - 1) {1'b0}}, prod};
      assign trlo_l[gl]    = (neg_top <= 0) ? {RFC_TRW{1'b0}} : neg_top[RFC_TRW-1:0];
      assign trhi_l[gl]    = (bot >= trmax_s) ? fch_tr_max : bot[RFC_TRW-1:0];
    end
  endgenerate

  // ---------------------------------------------------------------- sequencing
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fch_st_q        <= F_IDLE;
      fch_kb_last_q   <= 1'b0;
      fch_any_q       <= 1'b0;
      fch_slot_q      <= {RFC_SW{1'b0}};
      fch_z_q         <= {RFC_ZW{1'b0}};
      fch_ar_valid_q  <= 1'b0;
      fch_cmd_valid_q <= 1'b0;
      fch_rst_q       <= 1'b0;
    end else begin
      fch_rst_q <= 1'b0;
      case (fch_st_q)
        F_IDLE: begin
          if (gq_valid && (gq_ft != FV_FTYPE_I)) begin
            fch_st_q <= F_TOPS;
          end
        end
        F_TOPS:  fch_st_q <= F_MUL;
        F_MUL:   fch_st_q <= F_BASE;
        F_BASE:  fch_st_q <= (fch_any_q && (fch_kb_last_q != fch_kb_q)) ? F_RING : F_ADMIT;
        F_RING: begin
          if (fch_live_q == {(RFC_SW + 1) {1'b0}}) begin
            fch_rst_q  <= 1'b1;
            fch_slot_q <= {RFC_SW{1'b0}};
            fch_z_q    <= {RFC_ZW{1'b0}};
            fch_st_q   <= F_ADMIT;
          end
        end
        F_ADMIT: begin
          if (fch_admit) begin
            fch_slot_q    <= ({1'b0, fch_slot_q} == fch_ntc - 1'b1) ? {RFC_SW{1'b0}} :
                             fch_slot_q + 1'b1;
            fch_z_q <= fch_z_q + 1'b1;
            fch_any_q <= 1'b1;
            fch_kb_last_q <= fch_kb_q;
            if (fch_inl || fch_padr) begin
              fch_cmd_valid_q <= 1'b1;
              fch_st_q        <= F_CMD;
            end else begin
              fch_st_q <= F_NEXT;
            end
          end
        end
        F_CMD: begin
          if (fch_cmd_fire) begin
            fch_cmd_valid_q <= 1'b0;
            if (fch_inl && !fch_zero_q) begin
              fch_ar_valid_q <= 1'b1;
              fch_st_q       <= F_ISSUE;
            end else begin
              fch_st_q <= F_NEXT;
            end
          end
        end
        F_ISSUE: begin
          if (fch_ar_fire && fch_tile_last) begin
            fch_ar_valid_q <= 1'b0;
            fch_st_q       <= F_NEXT;
          end
        end
        F_NEXT:  fch_st_q <= (fch_cpos_q == fch_last) ? F_IDLE : F_ADMIT;
        default: fch_st_q <= F_IDLE;
      endcase
    end
  end

  // Positions admitted and not freed (the fill rule compares it with NTC)
  wire fch_adm_fire = (fch_st_q == F_ADMIT) && fch_admit;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fch_live_q <= {(RFC_SW + 1) {1'b0}};
    end else begin
      fch_live_q <= fch_live_q + {{RFC_SW{1'b0}}, fch_adm_fire} - lse_adv;
    end
  end

  // Segment parameters (datapath registers with enables)
  always @(posedge clk) begin
    if (gq_pop) begin
      fch_tag_q    <= gq_tag;
      fch_ch_q     <= gq_data[FV_GRP_CH_LSB+:FV_GRP_CH_W];
      fch_kb_q     <= (gq_ft == FV_FTYPE_B);
      fch_wm1_q    <= gq_ftb[FV_FTB_MBWM1_LSB+:FV_FTB_MBWM1_W];
      fch_hm1_q    <= gq_ftb[FV_FTB_MBHM1_LSB+:FV_FTB_MBHM1_W];
      fch_top_q[0] <= gq_data[FV_GRP_BTOP_LSB+:YW];
      fch_top_q[1] <= gq_data[FV_GRP_BTOP_LSB+YW+:YW];
      fch_ref_q[0] <= gq_ftb[FV_FTB_REFY_LSB+8+:TW];
      fch_ref_q[1] <= gq_ftb[FV_FTB_REFY_LSB+FV_FTB_REFY_W+8+:TW];
    end
    if (fch_st_q == F_TOPS) begin
      fch_trlo_q[0] <= trlo_l[0];
      fch_trlo_q[1] <= trlo_l[1];
      fch_trhi_q[0] <= trhi_l[0];
      fch_trhi_q[1] <= trhi_l[1];
    end
    if (fch_st_q == F_MUL) begin
      fch_prod_q[0] <= tylo_prod[0];
      fch_prod_q[1] <= tylo_prod[1];
    end
    if (fch_st_q == F_BASE) begin
      fch_base_q[0] <= fch_ref_q[0] + fch_prod_q[0];
      fch_base_q[1] <= fch_ref_q[1] + fch_prod_q[1];
    end
  end

  // Column walk and the column command
  always @(posedge clk) begin
    if (fch_st_q == F_BASE) begin
      fch_cpos_q <= {PW{1'b0}};
    end
    if (fch_st_q == F_NEXT) begin
      fch_cpos_q <= fch_cpos_q + 1'b1;
    end
    if (fch_adm_fire) begin
      fch_zero_q <= sch_abort[fch_tag_q];
      if (fch_pos0) begin
        fch_bslot_q <= fch_slot_q;
        fch_bz_q    <= fch_z_q;
      end
      fch_cmd_data_q <= {
        fch_trhi_q[1],
        fch_trlo_q[1],
        fch_trhi_q[0],
        fch_trlo_q[0],
        fch_pos0 ? fch_z_q : fch_bz_q,
        fch_pos0 ? fch_slot_q : fch_bslot_q,
        fch_z_q,
        fch_slot_q,
        fch_cpos_q,
        fch_cpos_q == fch_last,
        fch_colw,
        fch_col0,
        sch_abort[fch_tag_q],
        fch_padr,
        fch_kb_q
      };
    end
  end

  // Tile walk: L0 rows tr_lo .. tr_hi, then L1's; the next frame tile row is W_mb further
  always @(posedge clk) begin
    if (fch_adm_fire) begin
      fch_lst_q  <= 1'b0;
      fch_tr_q   <= fch_trlo_q[0];
      fch_addr_q <= fch_base_q[0] + fch_ct;
    end else if (fch_ar_fire) begin
      if (fch_tr_q == fch_trhi_q[fch_lst_q]) begin
        fch_lst_q  <= 1'b1;
        fch_tr_q   <= fch_trlo_q[1];
        fch_addr_q <= fch_base_q[1] + fch_ct;
      end else begin
        fch_tr_q   <= fch_tr_q + 1'b1;
        fch_addr_q <= fch_addr_q + {{(TW - XW - 1) {1'b0}}, fch_w};
      end
    end
  end

  // Read request: 256 bytes at tile index addr (FV_TILE_Y_BEATS beats)
  always @(*) begin
    fch_ar_data                                 = {FV_MRQ_W{1'b0}};
    fch_ar_data[FV_MRQ_ADDR_LSB+:FV_MRQ_ADDR_W] = {fch_addr_q, 8'h00};
    fch_ar_data[FV_MRQ_LEN_LSB+:FV_MRQ_LEN_W]   = BEATS_M1[FV_MRQ_LEN_W-1:0];
    fch_ar_data[FV_MRQ_CH_LSB+:FV_MRQ_CH_W]     = fch_ch_q;
    fch_ar_data[FV_MRQ_TAG_LSB+:FV_MRQ_TAG_W]   = fch_tag_q;
    fch_ar_data[FV_MRQ_TAGV_LSB]                = 1'b1;
    fch_ar_data[FV_MRQ_CLI_LSB+:FV_MRQ_CLI_W]   = FV_CLI_FILL;
  end

  assign fill_mem_ar_valid  = fch_ar_valid_q;
  assign fill_mem_ar_data   = fch_ar_data;
  assign rfc_sch_fill_valid = fch_ar_fire;
  assign rfc_sch_fill_tag   = fch_tag_q;
  assign fch_cmd_valid      = fch_cmd_valid_q;
  assign fch_cmd_data       = fch_cmd_data_q;
  assign fch_ring_rst       = fch_rst_q;
  assign fch_live           = fch_live_q;
  assign fch_idle           = (fch_st_q == F_IDLE) && !gq_valid;

  // The event's other fields (group row, rows, run and frame flags) and the table's other
  // fields are not needed by the fill order
  wire fch_unused = &{1'b0, gq_level, gq_data, gq_ftb};

endmodule
