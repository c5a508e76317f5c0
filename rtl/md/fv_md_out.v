// fv_md_out: output stage of mode decision's L sub-stage (doc/md.rst, L: decision and outputs,
//   L sub-stage as built): the md to tq ping-pong writer, the FV_MDR header, the FV_NWM
//   write-back and the Intra4x4 prediction buffer (I4B: per block column a RAM of 2 x 4 blocks).
// Function: a source job (FLB half) copies FLB words 0..23 of that half to md to tq words 0..23
//   of the write half wh; it is taken only while md owns wh (free count >= 1, no header
//   pending). A decision then carries the FV_MDR header, the FV_NWM record and the prediction
//   kind: I16 copies FLB words 24..47; I4 copies the 16 I4B luma rows (one row from the four
//   column RAMs a cycle) to words 24..39 and FLB words 40..47; NONE (inter, skip) copies
//   nothing. FLB reads wait while md_out_flb_busy is high (the loop reads FLB in that cycle).
// Latency: one word per cycle without FLB contention; a write is presented two cycles after its
//   read; md_tq_hdr_valid rises the cycle after the last write (decision + 27 for I16 or I4,
//   decision + 2 for NONE); md_nbr_wm_valid rises the cycle after the decision transfer.
// Handshakes: md_out_src, md_out_dec, md_tq_hdr and md_nbr_wm are valid/ready streams; the
//   outputs toward tq and nbr and both readies come from registers; the FLB read strobe follows
//   md_out_flb_busy in the same cycle. md_out_flb_rel pulses once per decision after the MB's
//   last FLB read; md_out_i4b_rel once per decision after the last I4B read (at the decision
//   for NONE and I16). md_tq_rel is tq's release pulse.
// Reset: rst_n resets state, counters, halves, free count and valids; data registers use
//   enables.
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
  localparam integer MD_I4B_ROW_W = 4;  // luma row of the MB
  localparam integer MD_I4_SEG_W = 32;  // one block row: four samples
  // Prediction kind of a decision
  localparam integer MD_PRED_W = 2;
  localparam [MD_PRED_W-1:0] MD_PRED_NONE = 2'd0;  // inter or skip: source only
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
  localparam [WW-1:0] W_CHR0 = 6'd40;  // first chroma prediction word
  localparam [WW-1:0] W_LAST = 6'd47;  // last prediction word
  // Free-count width (0..2)
  localparam integer FC_W = 2;

  reg  [     ST_W-1:0] md_out_st_q;
  reg  [       WW-1:0] md_out_w_q;  // next word to read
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

  wire                 md_out_src_fire = md_out_src_valid && md_out_src_ready;
  wire                 md_out_dec_fire = md_out_dec_valid && md_out_dec_ready;
  wire                 md_out_hdr_fire = md_tq_hdr_valid && md_tq_hdr_ready;

  assign md_out_src_ready = (md_out_st_q == ST_IDLE) && (md_out_free_q != {FC_W{1'b0}});
  assign md_out_dec_ready = (md_out_st_q == ST_WDEC) && !md_nbr_wm_valid;
  assign md_tq_hdr_data   = md_out_mdr_q;
  assign md_nbr_wm_data   = md_out_nwm_q;

  // ---------------------------------------------------------------------------------------
  // Read selection: I4 luma rows come from I4B, every other word from FLB
  // ---------------------------------------------------------------------------------------
  // Decisions with a prediction to copy; the unused encoding 3 is rejected by the checker
  wire md_out_dec_has_pred = (md_out_dec_pred != MD_PRED_NONE);
  wire md_out_pred_i4 = (md_out_pred_q == MD_PRED_I4) || (md_out_pred_q != MD_PRED_I16);
  wire md_out_copy = (md_out_st_q == ST_SRC) || (md_out_st_q == ST_PRED);
  wire md_out_rd_i4b = (md_out_st_q == ST_PRED) && md_out_pred_i4 && (md_out_w_q < W_CHR0);
  wire md_out_rd_go = md_out_copy && (md_out_rd_i4b || !md_out_flb_busy);
  wire md_out_rd_last = md_out_rd_go &&
      (((md_out_st_q == ST_SRC) && (md_out_w_q == W_SRC_LAST)) ||
       ((md_out_st_q == ST_PRED) && (md_out_w_q == W_LAST)));
  wire [WW-1:0] md_out_i4row = md_out_w_q - W_PRED0;  // 0..15 while an I4B row is read
  wire unused_i4row = |md_out_i4row[WW-1:MD_I4B_ROW_W];

  assign md_out_flb_rd_en   = md_out_rd_go && !md_out_rd_i4b;
  assign md_out_flb_rd_addr = {md_out_fh_q, md_out_w_q};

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
        .rd_en  (md_out_rd_go && md_out_rd_i4b),
        .rd_addr({md_out_ih_q, md_out_i4row[3:2]}),
        .rd_data(md_out_i4b_col[gx])
      );
      // Row j of block (x, y) is samples 4 x .. 4 x + 3 of luma row 4 y + j
      assign md_out_i4b_rd_data[gx*MD_I4_SEG_W +: MD_I4_SEG_W] = md_out_i4b_col[gx][{
        md_out_rj_q, 5'd0
      } +: MD_I4_SEG_W];
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // Control: states and word counter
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
          if (md_out_rd_last) begin
            md_out_st_q <= ST_WDEC;
          end else if (md_out_rd_go) begin
            md_out_w_q <= md_out_w_q + 6'd1;
          end
        end
        ST_WDEC: begin
          if (md_out_dec_fire) begin
            md_out_st_q <= md_out_dec_has_pred ? ST_PRED : ST_DRAIN;
            md_out_w_q  <= W_PRED0;
          end
        end
        ST_PRED: begin
          if (md_out_rd_last) begin
            md_out_st_q <= ST_DRAIN;
          end else if (md_out_rd_go) begin
            md_out_w_q <= md_out_w_q + 6'd1;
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

  // Per-MB halves and prediction kind
  always @(posedge clk) begin
    if (md_out_src_fire) begin
      md_out_fh_q <= md_out_src_half;
    end
    if (md_out_dec_fire) begin
      md_out_ih_q   <= md_out_dec_i4half;
      md_out_pred_q <= md_out_dec_pred;
      md_out_mdr_q  <= md_out_dec_mdr;
      md_out_nwm_q  <= md_out_dec_nwm;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Buffer releases toward L: FLB half after its last read, I4B half after its last read
  // ---------------------------------------------------------------------------------------
  wire md_out_dec_no_pred = md_out_dec_fire && !md_out_dec_has_pred;
  wire md_out_dec_no_i4 = md_out_dec_fire && ((md_out_dec_pred == MD_PRED_NONE) ||
      (md_out_dec_pred == MD_PRED_I16));
  wire md_out_i4_last = md_out_rd_go && md_out_rd_i4b && (md_out_w_q == W_CHR0 - 6'd1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_out_flb_rel <= 1'b0;
      md_out_i4b_rel <= 1'b0;
    end else begin
      md_out_flb_rel <= md_out_dec_no_pred || ((md_out_st_q == ST_PRED) && md_out_rd_last);
      md_out_i4b_rel <= md_out_dec_no_i4 || md_out_i4_last;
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
      md_out_rw_q <= md_out_w_q;
      md_out_rj_q <= md_out_i4row[1:0];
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
    end else if ((md_out_st_q == ST_DRAIN) && !md_out_rv_q) begin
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
