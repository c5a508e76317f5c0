// fv_nbr_colw: colocated writes of I and P frames and the run-done events (doc/nbr.rst,
//   colocated writes).
// Function: records handed over at the coding-final write-backs of I and P frames enter a
//   two-entry FIFO; COLW + 16 x (MBY x W + MBX) is formed in three registered stages,
//   issues the write request on client colw and then the record's beats (from a register);
//   the tags of writes whose responses are outstanding wait in an eight-entry FIFO and are
//   counted per tag. A
//   tag's run is done when its last MB has been handed over (B frames) or its last write has
//   been requested (I, P) and no write of the tag is outstanding.
// Latency: hand-off at edge t, write request valid from edge t + 5 when the writer is idle;
//   the done event one cycle after the condition holds.
// Handshakes: colw_mem_aw and colw_mem_w valid/ready (from registers), beats after the
//   request's transfer; mem_colw_b and nbr_sch_done are events.
// Reset: rst_n clears the FIFOs, the writer state, the counts and the done flags.
module fv_nbr_colw #(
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
  parameter integer FRAMES_IN_FLIGHT = 4
) (
  clk,
  rst_n,
  sch_ftab,
  str_cw_room,
  str_cw_valid,
  str_cw_mbh,
  str_cw_rec,
  colw_mem_aw_valid,
  colw_mem_aw_ready,
  colw_mem_aw_data,
  colw_mem_w_valid,
  colw_mem_w_ready,
  colw_mem_w_data,
  colw_mem_w_strb,
  colw_mem_w_last,
  mem_colw_b_valid,
  mem_colw_b_resp,
  nbr_sch_done_valid,
  nbr_sch_done_tag,
  cw_out_cnt
);

  // Configuration constants under their CFG_* names for the derived-value include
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

  localparam integer REC_B = 16;  // colocated record bytes
  localparam integer REC_BEATS = REC_B / FV_MEM_BEAT_B;  // 1 / 2
  localparam [31:0] REC_LEN_U = REC_BEATS - 1;
  localparam [FV_MEM_LEN_W-1:0] REC_LEN = REC_LEN_U[FV_MEM_LEN_W-1:0];  // burst length - 1
  localparam integer IDX_W = FV_MBX_W + FV_MBY_W + 1;  // MB index MBY x W + MBX
  localparam integer CNT_W = 4;  // outstanding writes per tag (at most 8)
  // Record FIFO entry: record, MBX, MBY, CH, TAG, RUN_LAST
  localparam integer RF_W = 128 + FV_MBX_W + FV_MBY_W + FV_CH_W + FV_TAG_W + 1;

  // Writer states
  localparam integer WS_W = 2;
  localparam [WS_W-1:0] WS_IDLE = 2'd0;  // waiting for an address
  localparam [WS_W-1:0] WS_AW = 2'd1;  // write request offered
  localparam [WS_W-1:0] WS_DATA = 2'd2;  // data beats offered

  // Elaboration-time parameter checks
  generate
    if ((REC_BEATS != 1) && (REC_BEATS != 2)) begin : g_bad_beats
      $error("fv_nbr_colw: a record must be one or two beats");
    end
  endgenerate

  // Clock and reset
  input wire clk;  // core clock
  input wire rst_n;  // core reset, active low, asynchronous
  // Frame-parameter table (sch)
  input wire [FV_TAG_N*FV_FTB_W-1:0] sch_ftab;  // entry t at [t * FV_FTB_W +: FV_FTB_W]
  // Hand-off at the coding-final write-backs (fv_nbr_store)
  output wire str_cw_room;  // the record FIFO has room
  input wire str_cw_valid;  // event: a coding-final write-back applied
  input wire [FV_MBH_W-1:0] str_cw_mbh;  // its MB header
  input wire [127:0] str_cw_rec;  // its colocated record
  // Client colw (mem)
  output wire colw_mem_aw_valid;  // write request offered
  input wire colw_mem_aw_ready;  // mem takes it
  output wire [FV_MRQ_W-1:0] colw_mem_aw_data;  // request record FV_MRQ
  output wire colw_mem_w_valid;  // data beat offered
  input wire colw_mem_w_ready;  // mem takes it
  output wire [FV_MEM_DATA_W-1:0] colw_mem_w_data;  // beat data
  output wire [FV_MEM_STRB_W-1:0] colw_mem_w_strb;  // byte strobes (all ones)
  output wire colw_mem_w_last;  // last beat
  input wire mem_colw_b_valid;  // event: write response
  input wire [FV_MRSP_W-1:0] mem_colw_b_resp;  // response code (not acted upon)
  // Run done (sch)
  output wire nbr_sch_done_valid;  // event
  output wire [FV_TAG_W-1:0] nbr_sch_done_tag;  // its tag
  // Outstanding writes per tag (bound checker)
  output wire [FV_TAG_N*CNT_W-1:0] cw_out_cnt;  // tag t at [t * CNT_W +: CNT_W]

  genvar gi;

  // ---------------------------------------------------------------- hand-off
  wire cw_ft_b = (str_cw_mbh[FV_MBH_FT_LSB+:FV_MBH_FT_W] == FV_FTYPE_B);
  wire cw_last = str_cw_mbh[FV_MBH_FLG_LSB+FV_MBF_RUN_LAST];
  wire [FV_TAG_W-1:0] cw_tag = str_cw_mbh[FV_MBH_TAG_LSB+:FV_MBH_TAG_W];
  wire rf_push = str_cw_valid && !cw_ft_b;
  wire b_last = str_cw_valid && cw_ft_b && cw_last;  // B-frame run end: no write

  wire [RF_W-1:0] rf_in = {
    cw_last,
    cw_tag,
    str_cw_mbh[FV_MBH_CH_LSB+:FV_MBH_CH_W],
    str_cw_mbh[FV_MBH_MBY_LSB+:FV_MBH_MBY_W],
    str_cw_mbh[FV_MBH_MBX_LSB+:FV_MBH_MBX_W],
    str_cw_rec
  };
  wire rf_out_valid;
  wire rf_pop;
  wire [RF_W-1:0] rf_out;
  wire [1:0] rf_level;

  fv_fifo_sync #(
    .WIDTH  (RF_W),
    .DEPTH  (2),
    .OUT_REG(0),
    .LEVEL_W(2)
  ) u_rec_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (rf_push),
    .in_ready (str_cw_room),
    .in_data  (rf_in),
    .out_valid(rf_out_valid),
    .out_ready(rf_pop),
    .out_data (rf_out),
    .level    (rf_level)
  );

  // Table entry of a tag (4:1 multiplexer)
  function [FV_FTB_W-1:0] ftb_of;
    input [FV_TAG_N*FV_FTB_W-1:0] tab;
    input [FV_TAG_W-1:0] tag;
    integer t;
    begin
      ftb_of = tab[0+:FV_FTB_W];
      for (t = 1; t < FV_TAG_N; t = t + 1) begin
        if (tag == t[FV_TAG_W-1:0]) begin
          ftb_of = tab[t*FV_FTB_W+:FV_FTB_W];
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------- address pipeline
  reg a0_v_q;  // stage 0: record, W product computed from it
  reg [RF_W-1:0] a0_q;
  reg a1_v_q;  // stage 1: row product
  reg [RF_W-1:0] a1_q;
  reg [IDX_W-1:0] a1_prod_q;
  reg a2_v_q;  // stage 2: MB index
  reg [RF_W-1:0] a2_q;
  reg [IDX_W-1:0] a2_idx_q;
  reg a3_v_q;  // stage 3: address ready for the writer
  reg [RF_W-1:0] a3_q;
  reg [FV_MEM_ADDR_W-1:0] a3_addr_q;
  reg [WS_W-1:0] ws_q;  // writer state

  wire [FV_MBY_W-1:0] a0_mby = a0_q[128+FV_MBX_W+:FV_MBY_W];
  wire [FV_TAG_W-1:0] a0_tag = a0_q[128+FV_MBX_W+FV_MBY_W+FV_CH_W+:FV_TAG_W];
  wire [FV_MBX_W-1:0] a1_mbx = a1_q[128+:FV_MBX_W];
  wire [FV_TAG_W-1:0] a2_tag_i = a2_q[128+FV_MBX_W+FV_MBY_W+FV_CH_W+:FV_TAG_W];
  wire [FV_FTB_W-1:0] a0_ent = ftb_of(sch_ftab, a0_tag);
  wire [FV_FTB_W-1:0] a2_ent = ftb_of(sch_ftab, a2_tag_i);
  wire [FV_MBX_W:0] a0_w = {1'b0, a0_ent[FV_FTB_MBWM1_LSB+:FV_FTB_MBWM1_W]} + 1'b1;
  wire [        IDX_W-1:0] a0_prod = {{(IDX_W - FV_MBY_W) {1'b0}}, a0_mby} *
    {{(IDX_W - FV_MBX_W - 1) {1'b0}}, a0_w};
  wire [IDX_W-1:0] a1_idx = a1_prod_q + {{(IDX_W - FV_MBX_W) {1'b0}}, a1_mbx};
  wire [FV_MEM_ADDR_W-1:0] a2_addr = a2_ent[FV_FTB_COLW_LSB+:FV_FTB_COLW_W] +
    {{(FV_MEM_ADDR_W - IDX_W - 4) {1'b0}}, a2_idx_q, 4'h0};

  wire tf_in_ready;  // outstanding-tag FIFO has room
  wire wr_take = a3_v_q && (ws_q == WS_IDLE) && tf_in_ready;
  wire a2_move = a2_v_q && (!a3_v_q || wr_take);
  wire a1_move = a1_v_q && (!a2_v_q || a2_move);
  wire a0_move = a0_v_q && (!a1_v_q || a1_move);
  assign rf_pop = rf_out_valid && (!a0_v_q || a0_move);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a0_v_q <= 1'b0;
      a1_v_q <= 1'b0;
      a2_v_q <= 1'b0;
      a3_v_q <= 1'b0;
    end else begin
      a0_v_q <= rf_pop || (a0_v_q && !a0_move);
      a1_v_q <= a0_move || (a1_v_q && !a1_move);
      a2_v_q <= a1_move || (a2_v_q && !a2_move);
      a3_v_q <= a2_move || (a3_v_q && !wr_take);
    end
  end

  always @(posedge clk) begin
    if (rf_pop) begin
      a0_q <= rf_out;
    end
  end

  always @(posedge clk) begin
    if (a0_move) begin
      a1_q      <= a0_q;
      a1_prod_q <= a0_prod;
    end
  end

  always @(posedge clk) begin
    if (a1_move) begin
      a2_q     <= a1_q;
      a2_idx_q <= a1_idx;
    end
  end

  always @(posedge clk) begin
    if (a2_move) begin
      a3_q      <= a2_q;
      a3_addr_q <= a2_addr;
    end
  end

  // ---------------------------------------------------------------- writer
  reg                  aw_valid_q;  // write request register valid
  reg  [ FV_MRQ_W-1:0] aw_data_q;  // write request
  reg                  w_valid_q;  // data beat register valid
  reg  [REC_BEATS-1:0] w_beat_q;  // one-hot beat in flight
  reg  [        127:0] w_rec_q;  // record being written
  reg                  w_tag_last_q;  // the record ends its run
  reg  [ FV_TAG_W-1:0] w_tag_q;  // its tag

  wire                 aw_fire = aw_valid_q && colw_mem_aw_ready;
  wire                 w_fire = w_valid_q && colw_mem_w_ready;
  wire                 w_end = w_fire && w_beat_q[REC_BEATS-1];
  wire [  FV_CH_W-1:0] a3_ch = a3_q[128+FV_MBX_W+FV_MBY_W+:FV_CH_W];
  wire [ FV_TAG_W-1:0] a3_tag = a3_q[128+FV_MBX_W+FV_MBY_W+FV_CH_W+:FV_TAG_W];
  wire                 a3_last = a3_q[RF_W-1];

  // Next writer state
  reg  [     WS_W-1:0] ws_nxt;
  always @(*) begin
    ws_nxt = ws_q;
    case (ws_q)
      WS_IDLE: if (wr_take) ws_nxt = WS_AW;
      WS_AW:   if (aw_fire) ws_nxt = WS_DATA;
      WS_DATA: if (w_end) ws_nxt = WS_IDLE;
      default: ws_nxt = WS_IDLE;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ws_q       <= WS_IDLE;
      aw_valid_q <= 1'b0;
      w_valid_q  <= 1'b0;
    end else begin
      ws_q       <= ws_nxt;
      aw_valid_q <= wr_take || (aw_valid_q && !aw_fire);
      w_valid_q  <= aw_fire || (w_valid_q && !w_end);
    end
  end

  always @(posedge clk) begin
    if (wr_take) begin
      aw_data_q    <= {FV_CLI_COLW, 1'b1, a3_tag, a3_ch, REC_LEN, a3_addr_q};
      w_rec_q      <= a3_q[127:0];
      w_tag_q      <= a3_tag;
      w_tag_last_q <= a3_last;
    end
  end

  assign colw_mem_aw_valid = aw_valid_q;
  assign colw_mem_aw_data  = aw_data_q;
  assign colw_mem_w_valid  = w_valid_q;
  assign colw_mem_w_strb   = {FV_MEM_STRB_W{1'b1}};
  assign colw_mem_w_last   = w_beat_q[REC_BEATS-1];

  // Beat position: the only beat, or beat 0 then beat 1
  generate
    if (REC_BEATS == 1) begin : g_beat1
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          w_beat_q <= 1'b0;
        end else if (aw_fire) begin
          w_beat_q <= 1'b1;
        end
      end
    end else begin : g_beat2
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          w_beat_q <= 2'b00;
        end else if (aw_fire) begin
          w_beat_q <= 2'b01;
        end else if (w_fire) begin
          w_beat_q <= 2'b10;
        end
      end
    end
  endgenerate

  // Beat data register: beat 0 loaded at the request's transfer, beat 1 at beat 0's
  reg [FV_MEM_DATA_W-1:0] w_data_q;
  generate
    if (REC_BEATS == 1) begin : g_one_beat
      always @(posedge clk) begin
        if (aw_fire) begin
          w_data_q <= w_rec_q;
        end
      end
    end else begin : g_two_beats
      always @(posedge clk) begin
        if (aw_fire) begin
          w_data_q <= w_rec_q[0+:FV_MEM_DATA_W];
        end else if (w_fire) begin
          w_data_q <= w_rec_q[FV_MEM_DATA_W+:FV_MEM_DATA_W];
        end
      end
    end
  endgenerate

  assign colw_mem_w_data = w_data_q;

  // ---------------------------------------------------------------- outstanding writes
  wire                tf_out_valid;
  wire [FV_TAG_W-1:0] tf_out_tag;
  wire [         3:0] tf_level;

  fv_fifo_sync #(
    .WIDTH  (FV_TAG_W),
    .DEPTH  (8),
    .OUT_REG(0),
    .LEVEL_W(4)
  ) u_tag_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (aw_fire),
    .in_ready (tf_in_ready),
    .in_data  (w_tag_q),
    .out_valid(tf_out_valid),
    .out_ready(mem_colw_b_valid),
    .out_data (tf_out_tag),
    .level    (tf_level)
  );

  reg [CNT_W-1:0] out_cnt_q[0:FV_TAG_N-1];  // outstanding writes per tag
  reg [FV_TAG_N-1:0] last_pend_q;  // the run's last MB seen, done not yet reported
  reg done_valid_q;  // done event
  reg [FV_TAG_W-1:0] done_tag_q;  // its tag
  wire [FV_TAG_N-1:0] done_cand;  // runs complete
  wire [FV_TAG_N-1:0] done_pick = done_cand & (~done_cand + 1'b1);  // lowest tag first

  generate
    for (gi = 0; gi < FV_TAG_N; gi = gi + 1) begin : g_tag
      wire inc = aw_fire && (w_tag_q == gi[FV_TAG_W-1:0]);
      wire dec = mem_colw_b_valid && (tf_out_tag == gi[FV_TAG_W-1:0]);
      wire set_ip = aw_fire && w_tag_last_q && (w_tag_q == gi[FV_TAG_W-1:0]);
      wire set_b = b_last && (cw_tag == gi[FV_TAG_W-1:0]);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          out_cnt_q[gi] <= {CNT_W{1'b0}};
        end else if (inc != dec) begin
          out_cnt_q[gi] <= inc ? (out_cnt_q[gi] + 1'b1) : (out_cnt_q[gi] - 1'b1);
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          last_pend_q[gi] <= 1'b0;
        end else if (set_ip || set_b) begin
          last_pend_q[gi] <= 1'b1;
        end else if (done_pick[gi]) begin
          last_pend_q[gi] <= 1'b0;
        end
      end

      assign done_cand[gi]               = last_pend_q[gi] && (out_cnt_q[gi] == {CNT_W{1'b0}});
      assign cw_out_cnt[gi*CNT_W+:CNT_W] = out_cnt_q[gi];
    end
  endgenerate

  // Encoder of the one-hot pick
  reg     [FV_TAG_W-1:0] pick_tag;
  integer                pi;
  always @(*) begin
    pick_tag = {FV_TAG_W{1'b0}};
    for (pi = 0; pi < FV_TAG_N; pi = pi + 1) begin
      if (done_pick[pi]) begin
        pick_tag = pi[FV_TAG_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_q <= 1'b0;
      done_tag_q   <= {FV_TAG_W{1'b0}};
    end else begin
      done_valid_q <= (done_cand != {FV_TAG_N{1'b0}});
      done_tag_q   <= pick_tag;
    end
  end

  assign nbr_sch_done_valid = done_valid_q;
  assign nbr_sch_done_tag   = done_tag_q;

  // Deliberately unread: FIFO status, the response code (aborted and failed writes count as
  // completed; mem reports errors to sch) and the table entries' other fields
  wire unused_colw = ^{rf_level, tf_level, tf_out_valid, mem_colw_b_resp, a0_ent, a2_ent,
                       a3_q[128+:FV_MBX_W+FV_MBY_W]};

endmodule
