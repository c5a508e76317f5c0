// fv_dbf_mem: write engine of the deblocking filter: tile and save-area bursts on clients
//   RECW and DBSV, write-response tracking per frame tag and the run-done report.
// Function: the producer pushes burst jobs (DBJ_* record, the same layout in fv_dbf: address,
//   beats, client, channel, tag, run-end marker) and, in the same order, the 16-byte words of
//   each burst into a 64-word queue (a RAM read ahead into a two-entry FIFO). The engine takes
//   one job at a time: write request, then LEN + 1 beats (a word is one beat at 128 bits, two
//   beats low half first at 64 bits), then the next job.
//   Each write request counts for its tag until its response, its tag held in a 16-entry FIFO
//   per client that the response pops; a request is offered only while that FIFO has room. A
//   run-end marker arms its tag, and dbf_sch_done pulses once for an armed tag whose count is
//   zero. dbm_sv_idle: no job queued or in progress and every DBSV write answered.
// Latency: a job is requested in the cycle after it reaches the job queue head (while its tag
//   FIFO has room); one beat per cycle while words are available and w_ready is high; the
//   done event follows the last response by two cycles.
// Handshakes: push sides are valid/ready (fv_fifo_sync); memory-port client streams as
//   doc/interfaces.rst (request before data, valid and data held until ready).
// Reset: rst_n resets the queues, the engine state, the counters and the armed flags.
module fv_dbf_mem #(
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
  // Clock and reset
  clk,
  rst_n,
  // Job and word queues
  dbm_jb_valid,
  dbm_jb_ready,
  dbm_jb_data,
  dbm_jb_level,
  dbm_wd_valid,
  dbm_wd_ready,
  dbm_wd_data,
  dbm_wd_level,
  dbm_sv_idle,
  // Client recw
  recw_mem_aw_valid,
  recw_mem_aw_ready,
  recw_mem_aw_data,
  recw_mem_w_valid,
  recw_mem_w_ready,
  recw_mem_w_data,
  recw_mem_w_strb,
  recw_mem_w_last,
  mem_recw_b_valid,
  mem_recw_b_resp,
  // Client dbsv, write side
  dbsv_mem_aw_valid,
  dbsv_mem_aw_ready,
  dbsv_mem_aw_data,
  dbsv_mem_w_valid,
  dbsv_mem_w_ready,
  dbsv_mem_w_data,
  dbsv_mem_w_strb,
  dbsv_mem_w_last,
  mem_dbsv_b_valid,
  mem_dbsv_b_resp,
  // Run done
  dbf_sch_done_valid,
  dbf_sch_done_tag
);

  localparam integer CFG_NUM_CH = NUM_CH;
  localparam integer CFG_MAX_WIDTH = MAX_WIDTH;
  localparam integer CFG_MAX_HEIGHT = MAX_HEIGHT;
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

  // Job record FV_DBJ: ADDR, LEN (beats - 1), DBSV (1: client DBSV, 0: RECW), CH, TAG, FIN
  localparam integer DBJ_LEN_LSB = FV_MEM_ADDR_W;
  localparam integer DBJ_SV_LSB = DBJ_LEN_LSB + FV_MEM_LEN_W;
  localparam integer DBJ_CH_LSB = DBJ_SV_LSB + 1;
  localparam integer DBJ_TAG_LSB = DBJ_CH_LSB + FV_CH_W;
  localparam integer DBJ_FIN_LSB = DBJ_TAG_LSB + FV_TAG_W;
  localparam integer DBJ_W = DBJ_FIN_LSB + 1;
  localparam integer WPB = 128 / FV_MEM_DATA_W;  // beats per queue word (1 or 2)
  localparam integer CNT_W = 6;  // outstanding writes per tag, 0..32

  generate
    if ((AXI_DATA_W != 128) && (AXI_DATA_W != 64)) begin : g_bad_data_w
      $error("fv_dbf_mem: AXI_DATA_W must be 64 or 128");
    end
  endgenerate

  // Clock and reset
  input wire clk;  // clock
  input wire rst_n;  // reset, active low, async
  // Job and word queues
  input wire dbm_jb_valid;  // job offered
  output wire dbm_jb_ready;  // job queue has room
  input wire [DBJ_W-1:0] dbm_jb_data;  // job record
  output wire [3:0] dbm_jb_level;  // jobs queued, 0..8
  input wire dbm_wd_valid;  // word offered
  output wire dbm_wd_ready;  // word queue has room
  input wire [127:0] dbm_wd_data;  // 16 bytes, byte 0 at [7:0]
  output wire [6:0] dbm_wd_level;  // words queued, 0..65
  output wire dbm_sv_idle;  // no job queued or in progress, no DBSV write unanswered
  // Client recw
  output wire recw_mem_aw_valid;  // write request valid
  input wire recw_mem_aw_ready;  // write request ready
  output wire [FV_MRQ_W-1:0] recw_mem_aw_data;  // write request record (FV_MRQ)
  output wire recw_mem_w_valid;  // write beat valid
  input wire recw_mem_w_ready;  // write beat ready
  output wire [FV_MEM_DATA_W-1:0] recw_mem_w_data;  // write data
  output wire [FV_MEM_STRB_W-1:0] recw_mem_w_strb;  // byte strobes
  output wire recw_mem_w_last;  // last beat of the burst
  input wire mem_recw_b_valid;  // event: write response
  input wire [FV_MRSP_W-1:0] mem_recw_b_resp;  // response (FV_MRSP_*)
  // Client dbsv, write side
  output wire dbsv_mem_aw_valid;  // write request valid
  input wire dbsv_mem_aw_ready;  // write request ready
  output wire [FV_MRQ_W-1:0] dbsv_mem_aw_data;  // write request record (FV_MRQ)
  output wire dbsv_mem_w_valid;  // write beat valid
  input wire dbsv_mem_w_ready;  // write beat ready
  output wire [FV_MEM_DATA_W-1:0] dbsv_mem_w_data;  // write data
  output wire [FV_MEM_STRB_W-1:0] dbsv_mem_w_strb;  // byte strobes
  output wire dbsv_mem_w_last;  // last beat of the burst
  input wire mem_dbsv_b_valid;  // event: write response
  input wire [FV_MRSP_W-1:0] mem_dbsv_b_resp;  // response (FV_MRSP_*)
  // Run done
  output wire dbf_sch_done_valid;  // event: all writes of the run have their responses
  output wire [FV_TAG_W-1:0] dbf_sch_done_tag;  // tag of the run

  // ---------------------------------------------------------------- queues
  wire             dbm_jq_valid;
  wire             dbm_jq_pop;
  wire [DBJ_W-1:0] dbm_jq_data;
  wire             dbm_wq_valid;
  wire             dbm_wq_pop;
  wire [    127:0] dbm_wq_data;

  fv_fifo_sync #(
    .WIDTH  (DBJ_W),
    .DEPTH  (8),
    .OUT_REG(0),
    .LEVEL_W(4)
  ) u_jq (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (dbm_jb_valid),
    .in_ready (dbm_jb_ready),
    .in_data  (dbm_jb_data),
    .out_valid(dbm_jq_valid),
    .out_ready(dbm_jq_pop),
    .out_data (dbm_jq_data),
    .level    (dbm_jb_level)
  );

  // Word queue: 64 words in a RAM (fv_ram_1r1w: an array this size is a macro, not flip-flops),
  // read ahead into a two-entry output FIFO so that the engine sees a registered word.
  localparam integer WQ_DEPTH = 64;
  localparam [6:0] WQ_FULL = WQ_DEPTH[6:0];

  reg [6:0] dbm_wq_wp;  // write pointer, one bit more than the address
  reg [6:0] dbm_wq_rp;  // read pointer
  reg dbm_wq_rd_q;  // a RAM read is in flight (data in the next cycle)
  wire [6:0] dbm_wq_cnt = dbm_wq_wp - dbm_wq_rp;  // words in the RAM not yet read
  wire [1:0] dbm_pf_level;  // words in the output FIFO
  wire dbm_pf_in_ready;
  wire [127:0] dbm_wq_ram_q;
  wire dbm_wq_push = dbm_wd_valid && dbm_wd_ready;
  // Read ahead while the output FIFO, with the read in flight, has room
  wire dbm_wq_rd = (dbm_wq_cnt != 7'd0) && (({1'b0, dbm_pf_level} + {2'b00, dbm_wq_rd_q}) < 3'd2);

  assign dbm_wd_ready = (dbm_wq_cnt != WQ_FULL);
  assign dbm_wd_level = dbm_wq_cnt + {5'd0, dbm_pf_level} + {6'd0, dbm_wq_rd_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dbm_wq_wp   <= 7'd0;
      dbm_wq_rp   <= 7'd0;
      dbm_wq_rd_q <= 1'b0;
    end else begin
      if (dbm_wq_push) dbm_wq_wp <= dbm_wq_wp + 7'd1;
      if (dbm_wq_rd) dbm_wq_rp <= dbm_wq_rp + 7'd1;
      dbm_wq_rd_q <= dbm_wq_rd;
    end
  end

  fv_ram_1r1w #(
    .WIDTH (128),
    .DEPTH (WQ_DEPTH),
    .ADDR_W(6)
  ) u_wq_ram (
    .clk    (clk),
    .wr_en  (dbm_wq_push),
    .wr_addr(dbm_wq_wp[5:0]),
    .wr_data(dbm_wd_data),
    .rd_en  (dbm_wq_rd),
    .rd_addr(dbm_wq_rp[5:0]),
    .rd_data(dbm_wq_ram_q)
  );

  fv_fifo_sync #(
    .WIDTH  (128),
    .DEPTH  (2),
    .OUT_REG(0),
    .LEVEL_W(2)
  ) u_wq (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (dbm_wq_rd_q),
    .in_ready (dbm_pf_in_ready),
    .in_data  (dbm_wq_ram_q),
    .out_valid(dbm_wq_valid),
    .out_ready(dbm_wq_pop),
    .out_data (dbm_wq_data),
    .level    (dbm_pf_level)
  );

  // ---------------------------------------------------------------- burst engine
  wire                dbm_rt_valid;
  wire [FV_TAG_W-1:0] dbm_rt_tag;
  wire                dbm_st_valid;
  wire [FV_TAG_W-1:0] dbm_st_tag;
  wire                dbm_rt_in_ready;
  wire                dbm_st_in_ready;
  wire [         4:0] dbm_rt_level;
  wire [         4:0] dbm_st_level;

  localparam [1:0] E_IDLE = 2'd0;
  localparam [1:0] E_AW = 2'd1;
  localparam [1:0] E_W = 2'd2;

  reg [1:0] dbm_st_q;
  reg [DBJ_W-1:0] dbm_job_q;  // job being issued
  reg [FV_MEM_LEN_W-1:0] dbm_beat_q;  // beat of the burst
  reg dbm_sub_q;  // 64-bit beats: high half of the word next

  wire dbm_sv = dbm_job_q[DBJ_SV_LSB];
  wire [FV_MEM_LEN_W-1:0] dbm_len = dbm_job_q[DBJ_LEN_LSB+:FV_MEM_LEN_W];
  wire [FV_TAG_W-1:0] dbm_tag = dbm_job_q[DBJ_TAG_LSB+:FV_TAG_W];
  wire dbm_jq_fin = dbm_jq_data[DBJ_FIN_LSB];
  wire [FV_TAG_W-1:0] dbm_jq_tag = dbm_jq_data[DBJ_TAG_LSB+:FV_TAG_W];

  // A request is offered only while its client's tag FIFO has room: that FIFO fills only
  // through this client's own requests, so room cannot vanish while the request waits for
  // aw_ready, and the memory port lets a client have more requests without a response (local
  // bursts of an aborted frame behind late AXI responses) than the FIFO holds.
  wire dbm_tag_room = dbm_sv ? dbm_st_in_ready : dbm_rt_in_ready;
  wire dbm_aw_valid = (dbm_st_q == E_AW) && dbm_tag_room;
  wire dbm_aw_fire = dbm_aw_valid && (dbm_sv ? dbsv_mem_aw_ready : recw_mem_aw_ready);
  wire dbm_w_valid = (dbm_st_q == E_W) && dbm_wq_valid;
  wire dbm_w_fire = dbm_w_valid && (dbm_sv ? dbsv_mem_w_ready : recw_mem_w_ready);
  wire dbm_w_last = (dbm_beat_q == dbm_len);
  wire dbm_word_end = (WPB == 1) || dbm_sub_q;

  assign dbm_jq_pop = (dbm_st_q == E_IDLE) && dbm_jq_valid;
  assign dbm_wq_pop = dbm_w_fire && dbm_word_end;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dbm_st_q   <= E_IDLE;
      dbm_beat_q <= {FV_MEM_LEN_W{1'b0}};
      dbm_sub_q  <= 1'b0;
    end else begin
      case (dbm_st_q)
        E_IDLE:  if (dbm_jq_valid && !dbm_jq_fin) dbm_st_q <= E_AW;
        E_AW: begin
          if (dbm_aw_fire) dbm_st_q <= E_W;
          dbm_beat_q <= {FV_MEM_LEN_W{1'b0}};
          dbm_sub_q  <= 1'b0;
        end
        E_W: begin
          if (dbm_w_fire) begin
            dbm_beat_q <= dbm_beat_q + {{(FV_MEM_LEN_W - 1) {1'b0}}, 1'b1};
            dbm_sub_q  <= (WPB == 1) ? 1'b0 : !dbm_sub_q;
            if (dbm_w_last) dbm_st_q <= E_IDLE;
          end
        end
        default: dbm_st_q <= E_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (dbm_jq_pop) dbm_job_q <= dbm_jq_data;
  end

  // request record
  wire [FV_MRQ_W-1:0] dbm_mrq;
  assign dbm_mrq[FV_MRQ_ADDR_LSB+:FV_MRQ_ADDR_W] = dbm_job_q[0+:FV_MEM_ADDR_W];
  assign dbm_mrq[FV_MRQ_LEN_LSB+:FV_MRQ_LEN_W]   = dbm_len;
  assign dbm_mrq[FV_MRQ_CH_LSB+:FV_MRQ_CH_W]     = dbm_job_q[DBJ_CH_LSB+:FV_CH_W];
  assign dbm_mrq[FV_MRQ_TAG_LSB+:FV_MRQ_TAG_W]   = dbm_tag;
  assign dbm_mrq[FV_MRQ_TAGV_LSB]                = 1'b1;
  assign dbm_mrq[FV_MRQ_CLI_LSB+:FV_MRQ_CLI_W]   = dbm_sv ? FV_CLI_DBSV : FV_CLI_RECW;

  wire [FV_MEM_DATA_W-1:0] dbm_beat_data;
  generate
    if (WPB == 1) begin : g_w128
      assign dbm_beat_data = dbm_wq_data[FV_MEM_DATA_W-1:0];
    end else begin : g_w64
      assign dbm_beat_data = dbm_sub_q ? dbm_wq_data[127-:FV_MEM_DATA_W] :
        dbm_wq_data[FV_MEM_DATA_W-1:0];
    end
  endgenerate

  assign recw_mem_aw_valid = dbm_aw_valid && !dbm_sv;
  assign recw_mem_aw_data  = dbm_mrq;
  assign recw_mem_w_valid  = dbm_w_valid && !dbm_sv;
  assign recw_mem_w_data   = dbm_beat_data;
  assign recw_mem_w_strb   = {FV_MEM_STRB_W{1'b1}};
  assign recw_mem_w_last   = dbm_w_last;
  assign dbsv_mem_aw_valid = dbm_aw_valid && dbm_sv;
  assign dbsv_mem_aw_data  = dbm_mrq;
  assign dbsv_mem_w_valid  = dbm_w_valid && dbm_sv;
  assign dbsv_mem_w_data   = dbm_beat_data;
  assign dbsv_mem_w_strb   = {FV_MEM_STRB_W{1'b1}};
  assign dbsv_mem_w_last   = dbm_w_last;

  // ---------------------------------------------------------------- responses per tag
  // tags of outstanding requests, per client in request order (responses return in order)
  fv_fifo_sync #(
    .WIDTH  (FV_TAG_W),
    .DEPTH  (16),
    .OUT_REG(0),
    .LEVEL_W(5)
  ) u_rec_tags (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (dbm_aw_fire && !dbm_sv),
    .in_ready (dbm_rt_in_ready),
    .in_data  (dbm_tag),
    .out_valid(dbm_rt_valid),
    .out_ready(mem_recw_b_valid),
    .out_data (dbm_rt_tag),
    .level    (dbm_rt_level)
  );

  fv_fifo_sync #(
    .WIDTH  (FV_TAG_W),
    .DEPTH  (16),
    .OUT_REG(0),
    .LEVEL_W(5)
  ) u_sv_tags (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (dbm_aw_fire && dbm_sv),
    .in_ready (dbm_st_in_ready),
    .in_data  (dbm_tag),
    .out_valid(dbm_st_valid),
    .out_ready(mem_dbsv_b_valid),
    .out_data (dbm_st_tag),
    .level    (dbm_st_level)
  );

  reg     [FV_TAG_N*CNT_W-1:0] dbm_cnt_q;  // outstanding writes per tag
  reg     [      FV_TAG_N-1:0] dbm_fin_q;  // run-end marker taken, done not yet reported
  reg                          dbm_done_q;
  reg     [      FV_TAG_W-1:0] dbm_done_tag_q;

  // one done report per cycle: the lowest armed tag with no outstanding write
  reg                          dbm_dn;
  reg     [      FV_TAG_W-1:0] dbm_dn_tag;
  integer                      t;
  always @(*) begin
    dbm_dn     = 1'b0;
    dbm_dn_tag = {FV_TAG_W{1'b0}};
    for (t = FV_TAG_N - 1; t >= 0; t = t - 1) begin
      if (dbm_fin_q[t] && (dbm_cnt_q[t*CNT_W+:CNT_W] == {CNT_W{1'b0}})) begin
        dbm_dn     = 1'b1;
        dbm_dn_tag = t[FV_TAG_W-1:0];
      end
    end
  end

  // per-tag outstanding-write counters and run-end flags
  genvar gt;
  generate
    for (gt = 0; gt < FV_TAG_N; gt = gt + 1) begin : g_tag
      wire dbm_inc = dbm_aw_fire && (dbm_tag == gt[FV_TAG_W-1:0]);
      wire dbm_dec_rec = mem_recw_b_valid && (dbm_rt_tag == gt[FV_TAG_W-1:0]);
      wire dbm_dec_sv = mem_dbsv_b_valid && (dbm_st_tag == gt[FV_TAG_W-1:0]);
      wire dbm_arm = dbm_jq_pop && dbm_jq_fin && (dbm_jq_tag == gt[FV_TAG_W-1:0]);
      wire dbm_clr = dbm_dn && (dbm_dn_tag == gt[FV_TAG_W-1:0]);
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          dbm_cnt_q[gt*CNT_W+:CNT_W] <= {CNT_W{1'b0}};
          dbm_fin_q[gt]              <= 1'b0;
        end else begin
          dbm_cnt_q[gt*CNT_W+:CNT_W] <= dbm_cnt_q[gt*CNT_W+:CNT_W] +
            {{(CNT_W - 1) {1'b0}}, dbm_inc} - {{(CNT_W - 1) {1'b0}}, dbm_dec_rec} -
            {{(CNT_W - 1) {1'b0}}, dbm_dec_sv};
          if (dbm_arm) dbm_fin_q[gt] <= 1'b1;
          else if (dbm_clr) dbm_fin_q[gt] <= 1'b0;
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dbm_done_q     <= 1'b0;
      dbm_done_tag_q <= {FV_TAG_W{1'b0}};
    end else begin
      dbm_done_q     <= dbm_dn;
      dbm_done_tag_q <= dbm_dn_tag;
    end
  end

  // restore ordering: the save area is read only after every save write has its response
  assign dbm_sv_idle        = !dbm_jq_valid && (dbm_st_q == E_IDLE) && (dbm_st_level == 5'd0);

  assign dbf_sch_done_valid = dbm_done_q;
  assign dbf_sch_done_tag   = dbm_done_tag_q;

  // response codes are reported to sch by mem; the engine only counts responses
  wire dbm_unused = &{1'b0, dbm_pf_in_ready, mem_recw_b_resp, mem_dbsv_b_resp, dbm_rt_valid,
                      dbm_st_valid, dbm_rt_level,
                      P_SR_X[0], P_SR_Y[0], B_SR_X[0], B_SR_Y[0], CFG_FME_EN[0]};

endmodule
