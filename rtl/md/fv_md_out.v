// fv_md_out: output stage of mode decision's L sub-stage (doc/md.rst, L: decision and outputs,
//   L sub-stage as built): the md to tq ping-pong writer, the FV_MDR header, the FV_NWM
//   write-back and the Intra4x4 prediction buffer (I4B: per block column a RAM of 2 x 4 blocks).
// Function: a source job copies FLB words 0..23 of its half to md to tq words 0..23 of the
//   write half wh, taken only while md owns wh. Prediction words 24..47 go in groups of four
//   (luma block rows 0..3, chroma 40..43, 44..47). While the MB waits for its decision and L
//   reports it intra for certain (early), its chroma groups (FLB) and its completed Intra4x4
//   block rows (I4B), or its Intra16x16 luma (FLB) once Intra4x4 cannot win, are copied; the
//   decision copies what remains of its kind (I4: Intra4x4 rows, I16: Intra16x16 luma, and the
//   chroma groups not yet written; NONE, inter or skip: nothing). FLB reads wait while md_out_flb_busy is high (loop reads).
// Latency: one word per cycle without FLB contention; a write is presented two cycles after its
//   read; md_tq_hdr_valid rises the cycle after the last write (decision + 1 without a group
//   left and no write in flight, up to decision + 27 for a full copy); md_nbr_wm_valid the
//   cycle after the decision transfer.
// Handshakes: md_out_src, md_out_dec, md_tq_hdr and md_nbr_wm are valid/ready streams (readies
//   from registers); md_out_flb_rel and md_out_i4b_rel pulse once per decision after the MB's
//   last read of that buffer (at the decision when it reads the buffer no more); md_tq_rel is
//   tq's release pulse. FLB read strobe combinational from md_out_flb_busy.
// Reset: rst_n resets state, counters, group flags, halves, free count and valids.
module fv_md_out #(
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
  md_out_flb_rd_en,
  md_out_flb_rd_addr,
  md_out_flb_busy,
  md_out_flb_rd_data,
  md_out_flb_rel,
  md_out_i4w_en,
  md_out_i4w_half,
  md_out_i4w_idx,
  md_out_i4w_data,
  md_out_i4b_rel,
  md_out_src_valid,
  md_out_src_ready,
  md_out_src_half,
  md_out_dec_valid,
  md_out_dec_ready,
  md_out_dec_pred,
  md_out_dec_i4half,
  md_out_dec_mdr,
  md_out_dec_nwm,
  md_out_early_valid,
  md_out_early_strips,
  md_out_early_i16,
  md_out_early_i4half,
  md_tq_wr_en,
  md_tq_wr_half,
  md_tq_wr_addr,
  md_tq_wr_data,
  md_tq_hdr_valid,
  md_tq_hdr_ready,
  md_tq_hdr_data,
  md_tq_rel,
  md_nbr_wm_valid,
  md_nbr_wm_ready,
  md_nbr_wm_data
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

  // FLB (F to L buffer): 2 halves x 48 words, half at address bit 6
  localparam integer MD_FLB_AW = 7;
  // I4B (Intra4x4 prediction buffer): one RAM per block column x, word {half, block row y}
  // holding the 16 samples of block (x, y), sample (i, j) at [8 (4 j + i) +: 8]
  localparam integer MD_I4B_AW = 3;
  localparam integer MD_I4B_COLS = 4;
  localparam integer MD_I4_SEG_W = 32;  // one block row: four samples
  // Prediction kind of a decision
  localparam integer MD_PRED_W = 2;
  // (encoding 0: inter or skip, source only)
  localparam [MD_PRED_W-1:0] MD_PRED_I16 = 2'd1;  // luma and chroma prediction from FLB
  localparam [MD_PRED_W-1:0] MD_PRED_I4 = 2'd2;  // luma from I4B, chroma from FLB

  // Clock and reset
  input wire clk;  // clock
  input wire rst_n;  // reset, active low, asynchronous
  // FLB read port, shared with the Intra4x4 loop (the loop has priority)
  output wire md_out_flb_rd_en;  // FLB read this cycle
  output wire [MD_FLB_AW-1:0] md_out_flb_rd_addr;  // {half, word}
  input wire md_out_flb_busy;  // the loop reads FLB this cycle
  input wire [FV_BUF_W-1:0] md_out_flb_rd_data;  // word read in the previous cycle
  output reg md_out_flb_rel;  // the MB's last FLB read is done (one cycle)
  // I4B write port (the chosen prediction of each Intra4x4 block, md_i4_blk event)
  input wire md_out_i4w_en;  // write strobe
  input wire md_out_i4w_half;  // I4B half
  input wire [3:0] md_out_i4w_idx;  // luma4x4BlkIdx of the block
  input wire [FV_BUF_W-1:0] md_out_i4w_data;  // block samples, (i, j) at [8 (4 j + i) +: 8]
  output reg md_out_i4b_rel;  // the decision's I4B half is no longer read (one cycle)
  // Source job
  input wire md_out_src_valid;  // copy the source of an MB
  output wire md_out_src_ready;  // md owns wh and is idle
  input wire md_out_src_half;  // FLB half of the MB
  // Decision
  input wire md_out_dec_valid;  // decision of the MB whose source was copied
  output wire md_out_dec_ready;  // source copied and the previous FV_NWM transferred
  input wire [MD_PRED_W-1:0] md_out_dec_pred;  // MD_PRED_* prediction kind
  input wire md_out_dec_i4half;  // I4B half of the MB
  input wire [FV_MDR_W-1:0] md_out_dec_mdr;  // FV_MDR header
  input wire [FV_NWM_W-1:0] md_out_dec_nwm;  // FV_NWM write-back
  // Early prediction copies of the MB waiting for its decision (intra winner certain)
  input wire md_out_early_valid;  // the MB will be intra; its FLB prediction words are in
  input wire [3:0] md_out_early_strips;  // Intra4x4 strips (block rows) whose blocks are in I4B
  input wire md_out_early_i16;  // Intra4x4 cannot win: the winner is Intra16x16
  input wire md_out_early_i4half;  // its I4B half
  // md to tq handoff (doc/interfaces.rst, Stage handoff; FV_MDB map)
  output reg md_tq_wr_en;  // buffer write strobe
  output reg md_tq_wr_half;  // half written (wh)
  output reg [FV_MDB_AW-1:0] md_tq_wr_addr;  // word in the half
  output reg [FV_BUF_W-1:0] md_tq_wr_data;  // word data
  output reg md_tq_hdr_valid;  // header offered
  input wire md_tq_hdr_ready;  // tq takes the header
  output wire [FV_MDR_W-1:0] md_tq_hdr_data;  // FV_MDR
  input wire md_tq_rel;  // tq releases its oldest half (one cycle)
  // ME-final write-back to nbr
  output reg md_nbr_wm_valid;  // FV_NWM offered
  input wire md_nbr_wm_ready;  // nbr takes it
  output wire [FV_NWM_W-1:0] md_nbr_wm_data;  // FV_NWM

  generate
    if ((FV_CFG_ERR != 0) || ((CFG_FME_EN != 0) && (CFG_FME_EN != 1)) || (FV_MDB_AW != 6) ||
        (FV_MDB_WORDS != 48)) begin : g_bad_cfg
      $error("fv_md_out: configuration parameters or the FV_MDB map out of range");
    end
  endgenerate

  // States
  localparam integer ST_W = 3;
  localparam [ST_W-1:0] ST_IDLE = 3'd0;  // waiting for a source job
  localparam [ST_W-1:0] ST_SRC = 3'd1;  // copying words 0..23
  localparam [ST_W-1:0] ST_WDEC = 3'd2;  // waiting for the decision
  localparam [ST_W-1:0] ST_PRED = 3'd3;  // copying words 24..47
  localparam [ST_W-1:0] ST_DRAIN = 3'd4;  // last write in flight
  localparam [ST_W-1:0] ST_HDR = 3'd5;  // header offered
  // Word counter and its limits
  localparam integer WW = FV_MDB_AW;
  localparam [WW-1:0] W_SRC_LAST = 6'd23;  // last source word
  localparam [WW-1:0] W_PRED0 = 6'd24;  // first prediction word
  // Prediction groups of four words: luma block rows 0..3, chroma 4 and 5
  localparam integer NGRP = 6;
  localparam [NGRP-1:0] G_LUMA = 6'b001111;
  localparam [NGRP-1:0] G_CHROMA = 6'b110000;
  localparam [NGRP-1:0] G_ONE = 6'b000001;
  // Free-count width (0..2)
  localparam integer FC_W = 2;

  reg  [     ST_W-1:0] md_out_st_q;
  reg  [       WW-1:0] md_out_w_q;  // next source word to read
  reg                  md_out_fh_q;  // FLB half of the MB
  reg                  md_out_ih_q;  // I4B half of the MB
  reg  [MD_PRED_W-1:0] md_out_pred_q;  // prediction kind of the MB
  reg  [     FC_W-1:0] md_out_free_q;  // halves md may write
  reg                  md_out_wh_q;  // write half
  reg                  md_out_rel_q;  // md_tq_rel delayed by one cycle
  reg  [ FV_MDR_W-1:0] md_out_mdr_q;
  reg  [ FV_NWM_W-1:0] md_out_nwm_q;
  reg                  md_out_rv_q;  // a read was issued in the previous cycle
  reg                  md_out_rs_q;  // that read was from I4B
  reg  [       WW-1:0] md_out_rw_q;  // its word
  reg  [          1:0] md_out_rj_q;  // its row within the block row (I4B reads)
  // Prediction groups: group g is words 24 + 4 g .. 27 + 4 g (0..3 luma block rows, 4 and 5
  // chroma); a group is copied whole, four reads in consecutive read slots
  reg                  md_out_gact_q;  // a group copy is in progress
  reg  [          2:0] md_out_g_q;  // its group
  reg  [          1:0] md_out_gw_q;  // its next word
  reg  [          3:0] md_out_wl4_q;  // luma groups holding Intra4x4 rows
  reg  [          3:0] md_out_wl16_q;  // luma groups holding the Intra16x16 prediction
  reg  [          1:0] md_out_wc_q;  // chroma groups written
  reg                  md_out_gs4_q;  // the group in progress reads I4B
  reg  [     NGRP-1:0] md_out_todo_q;  // groups the decision still has to copy
  reg                  md_out_li4_q;  // luma groups of the decision come from I4B

  wire                 md_out_src_fire = md_out_src_valid && md_out_src_ready;
  wire                 md_out_dec_fire = md_out_dec_valid && md_out_dec_ready;
  wire                 md_out_hdr_fire = md_tq_hdr_valid && md_tq_hdr_ready;

  assign md_out_src_ready = (md_out_st_q == ST_IDLE) && (md_out_free_q != {FC_W{1'b0}});
  // The decision waits for a group copy in progress to end
  assign md_out_dec_ready = (md_out_st_q == ST_WDEC) && !md_nbr_wm_valid && !md_out_gact_q;
  assign md_tq_hdr_data   = md_out_mdr_q;
  assign md_nbr_wm_data   = md_out_nwm_q;

  // ---------------------------------------------------------------------------------------
  // Groups the decision copies: Intra4x4 every group not yet written (luma from I4B);
  // Intra16x16 the four luma groups (from FLB, replacing early Intra4x4 rows) and the chroma
  // groups not yet written; NONE nothing. The unused encoding 3 is rejected by the checker.
  // ---------------------------------------------------------------------------------------
  wire md_out_dec_i4 = (md_out_dec_pred == MD_PRED_I4);
  wire md_out_dec_i16 = (md_out_dec_pred == MD_PRED_I16);
  wire [NGRP-1:0] md_out_dec_todo = md_out_dec_i4 ? {~md_out_wc_q, ~md_out_wl4_q} :
      md_out_dec_i16 ? {~md_out_wc_q, ~md_out_wl16_q} : {NGRP{1'b0}};
  wire [NGRP-1:0] md_out_dec_flbm = md_out_dec_i16 ? {NGRP{1'b1}} :
      md_out_dec_i4 ? G_CHROMA : {NGRP{1'b0}};
  wire [NGRP-1:0] md_out_dec_i4bm = md_out_dec_i4 ? G_LUMA : {NGRP{1'b0}};
  wire md_out_dec_has_pred = (md_out_dec_todo != {NGRP{1'b0}});

  // ---------------------------------------------------------------------------------------
  // Read selection: the source copy (FLB 0..23), else the current or next group: early
  // groups while waiting for the decision (Intra4x4 rows from I4B, chroma from FLB), the
  // decision's groups after it. FLB reads wait while md_out_flb_busy is high.
  // ---------------------------------------------------------------------------------------
  wire md_out_wdec = (md_out_st_q == ST_WDEC);
  wire md_out_ppred = (md_out_st_q == ST_PRED);
  wire [NGRP-1:0] md_out_early = !md_out_early_valid ? {NGRP{1'b0}} :
      md_out_early_i16 ? {~md_out_wc_q, ~md_out_wl16_q} :
      {~md_out_wc_q, md_out_early_strips & ~md_out_wl4_q};
  wire [NGRP-1:0] md_out_cand = (md_out_wdec && !md_out_dec_fire) ? md_out_early :
      md_out_ppred ? md_out_todo_q : {NGRP{1'b0}};
  reg [2:0] md_out_low;  // lowest candidate group
  integer kg;
  always @* begin
    md_out_low = 3'd0;
    for (kg = NGRP - 1; kg >= 0; kg = kg - 1) begin
      if (md_out_cand[kg]) begin
        md_out_low = kg[2:0];
      end
    end
  end
  wire [2:0] md_out_gsel = md_out_gact_q ? md_out_g_q : md_out_low;
  wire [1:0] md_out_gwe = md_out_gact_q ? md_out_gw_q : 2'd0;
  wire md_out_gon = md_out_gact_q || (md_out_cand != {NGRP{1'b0}});
  // Luma groups come from I4B while early (unless Intra4x4 cannot win) and for an Intra4x4
  // decision; a group keeps its source to its end
  wire md_out_g_i4b = md_out_gact_q ? md_out_gs4_q : !md_out_gsel[2] &&
      (md_out_wdec ? !md_out_early_i16 : md_out_li4_q);
  wire md_out_src_go = (md_out_st_q == ST_SRC) && !md_out_flb_busy;
  wire md_out_grp_go = md_out_gon && (md_out_wdec || md_out_ppred) &&
      (md_out_g_i4b || !md_out_flb_busy);
  wire md_out_rd_go = md_out_src_go || md_out_grp_go;
  wire md_out_rd_i4b = md_out_grp_go && md_out_g_i4b;
  wire md_out_g_end = md_out_grp_go && (md_out_gwe == 2'd3);
  wire [NGRP-1:0] md_out_gbit = G_ONE << md_out_gsel;
  wire [NGRP-1:0] md_out_todo_rest = md_out_todo_q & ~md_out_gbit;
  wire md_out_src_last = md_out_src_go && (md_out_w_q == W_SRC_LAST);
  wire md_out_pred_last = md_out_ppred && md_out_g_end && (md_out_todo_rest == {NGRP{1'b0}});
  wire [WW-1:0] md_out_gword = W_PRED0 + {1'b0, md_out_gsel, md_out_gwe};
  wire [WW-1:0] md_out_rd_word = md_out_src_go ? md_out_w_q : md_out_gword;
  wire md_out_ih = md_out_wdec ? md_out_early_i4half : md_out_ih_q;

  assign md_out_flb_rd_en   = md_out_rd_go && !md_out_rd_i4b;
  assign md_out_flb_rd_addr = {md_out_fh_q, md_out_rd_word};

  // Block position of the written block: luma4x4BlkIdx = {y[1], x[1], y[0], x[0]}
  wire [1:0] md_out_i4w_x = {md_out_i4w_idx[2], md_out_i4w_idx[0]};
  wire [1:0] md_out_i4w_y = {md_out_i4w_idx[3], md_out_i4w_idx[1]};
  wire [FV_BUF_W-1:0] md_out_i4b_col[0:MD_I4B_COLS-1];
  wire [FV_BUF_W-1:0] md_out_i4b_rd_data;  // luma row of the previous read, sample 0 low

  genvar gx;
  generate
    for (gx = 0; gx < MD_I4B_COLS; gx = gx + 1) begin : g_i4b
      fv_ram_1r1w #(
        .WIDTH (FV_BUF_W),
        .DEPTH (8),
        .ADDR_W(MD_I4B_AW)
      ) u_i4b (
        .clk    (clk),
        .wr_en  (md_out_i4w_en && (md_out_i4w_x == gx[1:0])),
        .wr_addr({md_out_i4w_half, md_out_i4w_y}),
        .wr_data(md_out_i4w_data),
        .rd_en  (md_out_rd_i4b),
        .rd_addr({md_out_ih, md_out_gsel[1:0]}),
        .rd_data(md_out_i4b_col[gx])
      );
      // Row j of block (x, y) is samples 4 x .. 4 x + 3 of luma row 4 y + j
      assign md_out_i4b_rd_data[gx*MD_I4_SEG_W +: MD_I4_SEG_W] = md_out_i4b_col[gx][{
        md_out_rj_q, 5'd0
      } +: MD_I4_SEG_W];
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // Control: states, source word counter, group copies
  // ---------------------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_out_st_q <= ST_IDLE;
      md_out_w_q  <= {WW{1'b0}};
    end else begin
      case (md_out_st_q)
        ST_IDLE: begin
          if (md_out_src_fire) begin
            md_out_st_q <= ST_SRC;
            md_out_w_q  <= {WW{1'b0}};
          end
        end
        ST_SRC: begin
          if (md_out_src_last) begin
            md_out_st_q <= ST_WDEC;
          end else if (md_out_src_go) begin
            md_out_w_q <= md_out_w_q + 6'd1;
          end
        end
        ST_WDEC: begin
          // Without a group left to copy the header follows the last write in flight (the
          // last one, if any, is presented in this cycle when no read was issued before)
          if (md_out_dec_fire) begin
            md_out_st_q <= md_out_dec_has_pred ? ST_PRED : (md_out_rv_q ? ST_DRAIN : ST_HDR);
          end
        end
        ST_PRED: begin
          if (md_out_pred_last) begin
            md_out_st_q <= ST_DRAIN;
          end
        end
        ST_DRAIN: begin
          // The last read's word is written in this cycle or the next; the header follows it
          if (!md_out_rv_q) begin
            md_out_st_q <= ST_HDR;
          end
        end
        ST_HDR: begin
          if (md_out_hdr_fire) begin
            md_out_st_q <= ST_IDLE;
          end
        end
        default: md_out_st_q <= ST_IDLE;
      endcase
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_out_gact_q <= 1'b0;
      md_out_g_q    <= 3'd0;
      md_out_gw_q   <= 2'd0;
      md_out_wl4_q  <= 4'b0000;
      md_out_wl16_q <= 4'b0000;
      md_out_wc_q   <= 2'b00;
      md_out_todo_q <= {NGRP{1'b0}};
      md_out_gs4_q  <= 1'b0;
    end else begin
      if (md_out_src_fire) begin
        md_out_wl4_q  <= 4'b0000;
        md_out_wl16_q <= 4'b0000;
        md_out_wc_q   <= 2'b00;
      end else if (md_out_g_end) begin
        if (md_out_gsel[2]) begin
          md_out_wc_q[md_out_gsel[0]] <= 1'b1;
        end else begin
          md_out_wl4_q[md_out_gsel[1:0]]  <= md_out_g_i4b;
          md_out_wl16_q[md_out_gsel[1:0]] <= !md_out_g_i4b;
        end
      end
      if (md_out_dec_fire) begin
        md_out_todo_q <= md_out_dec_todo;
      end else if (md_out_g_end) begin
        md_out_todo_q <= md_out_todo_rest;
      end
      if (md_out_grp_go) begin
        md_out_gact_q <= !md_out_g_end;
        md_out_g_q    <= md_out_gsel;
        md_out_gw_q   <= md_out_gwe + 2'd1;
        md_out_gs4_q  <= md_out_g_i4b;
      end
    end
  end

  // Per-MB halves and prediction kind
  always @(posedge clk) begin
    if (md_out_src_fire) begin
      md_out_fh_q <= md_out_src_half;
    end
    if (md_out_dec_fire) begin
      md_out_ih_q   <= md_out_dec_i4half;
      md_out_pred_q <= md_out_dec_pred;
      md_out_li4_q  <= md_out_dec_i4;
      md_out_mdr_q  <= md_out_dec_mdr;
      md_out_nwm_q  <= md_out_dec_nwm;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Buffer releases toward L: each half after the MB's last read of it, at the decision when
  // the decision reads it no more
  // ---------------------------------------------------------------------------------------
  wire [NGRP-1:0] md_out_flbm_q = (md_out_pred_q == MD_PRED_I16) ? {NGRP{1'b1}} :
      (md_out_pred_q == MD_PRED_I4) ? G_CHROMA : {NGRP{1'b0}};
  wire [NGRP-1:0] md_out_i4bm_q = (md_out_pred_q == MD_PRED_I4) ? G_LUMA : {NGRP{1'b0}};
  wire md_out_flb_dec = md_out_dec_fire && ((md_out_dec_todo & md_out_dec_flbm) == {NGRP{1'b0}});
  wire md_out_i4b_dec = md_out_dec_fire && ((md_out_dec_todo & md_out_dec_i4bm) == {NGRP{1'b0}});
  wire md_out_flb_end = md_out_ppred && md_out_g_end && !md_out_g_i4b &&
      ((md_out_todo_rest & md_out_flbm_q) == {NGRP{1'b0}});
  wire md_out_i4b_end = md_out_ppred && md_out_g_end && md_out_g_i4b &&
      ((md_out_todo_rest & md_out_i4bm_q) == {NGRP{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_out_flb_rel <= 1'b0;
      md_out_i4b_rel <= 1'b0;
    end else begin
      md_out_flb_rel <= md_out_flb_dec || md_out_flb_end;
      md_out_i4b_rel <= md_out_i4b_dec || md_out_i4b_end;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Write pipeline: read at t, RAM data at t + 1, md_tq_wr_* presented at t + 2
  // ---------------------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_out_rv_q <= 1'b0;
      md_tq_wr_en <= 1'b0;
    end else begin
      md_out_rv_q <= md_out_rd_go;
      md_tq_wr_en <= md_out_rv_q;
    end
  end

  always @(posedge clk) begin
    if (md_out_rd_go) begin
      md_out_rs_q <= md_out_rd_i4b;
      md_out_rw_q <= md_out_rd_word;
      md_out_rj_q <= md_out_gwe;
    end
    if (md_out_rv_q) begin
      md_tq_wr_half <= md_out_wh_q;
      md_tq_wr_addr <= md_out_rw_q;
      md_tq_wr_data <= md_out_rs_q ? md_out_i4b_rd_data : md_out_flb_rd_data;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Handoff ownership: header valid, write half, free count
  // ---------------------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_tq_hdr_valid <= 1'b0;
    end else if (md_out_hdr_fire) begin
      md_tq_hdr_valid <= 1'b0;
    end else if (((md_out_st_q == ST_DRAIN) && !md_out_rv_q) ||
                 (md_out_dec_fire && !md_out_dec_has_pred && !md_out_rv_q)) begin
      md_tq_hdr_valid <= 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_out_wh_q <= 1'b0;
    end else if (md_out_hdr_fire) begin
      md_out_wh_q <= !md_out_wh_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_out_rel_q <= 1'b0;
    end else begin
      md_out_rel_q <= md_tq_rel;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_out_free_q <= 2'd2;
    end else begin
      case ({
        md_out_hdr_fire, md_out_rel_q
      })
        2'b10:   md_out_free_q <= md_out_free_q - 2'd1;
        2'b01:   md_out_free_q <= md_out_free_q + 2'd1;
        default: md_out_free_q <= md_out_free_q;
      endcase
    end
  end

  // ---------------------------------------------------------------------------------------
  // ME-final write-back
  // ---------------------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_nbr_wm_valid <= 1'b0;
    end else if (md_out_dec_fire) begin
      md_nbr_wm_valid <= 1'b1;
    end else if (md_nbr_wm_ready) begin
      md_nbr_wm_valid <= 1'b0;
    end
  end

endmodule
