// fv_dbf: deblocking filter unit (stage 7, doc/dbf.rst): boundary strength, the standard's
//   edge order, disable_deblocking_filter_idc 0, 1, 2, the left and top neighbor state, the
//   reconstructed tile writes and the save and restore of a preempted frame.
// Function: per MB in coding order: MB parameters (fv_dbf_mbp), restore the line buffer
//   (first MB of a resumed run with DIDC 0, after every earlier save write has its response),
//   load the MB, its left neighbor (pending RAM, per group row) and its top neighbor (line
//   buffer) into fv_dbf_filt, filter, then write back: the left MB's tile (rows 0..11 and
//   CbCr 0..5 when its bottom rows wait for the MB below, else whole), the top MB's bottom
//   rows, the MB into the pending RAM and, at a row end, the MB's own tile; held bottom rows
//   go to the line buffer. At the last MB of a run that does not end a DIDC 0 frame, save it.
// Latency: 123 to 128 cycles per MB, header to header, without back-pressure (doc/dbf.rst).
// Handshakes: tq_dbf_* ping-pong handoff (buffer here; one half owned at a time, released
//   after the load); clients RECW and DBSV as doc/interfaces.rst; dbf_sch_done event.
// Reset: rst_n resets control (states, counters, valids, halves); datapath registers load
//   with enables.
module fv_dbf #(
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
  // tq to dbf handoff
  tq_dbf_wr_en,
  tq_dbf_wr_half,
  tq_dbf_wr_addr,
  tq_dbf_wr_data,
  tq_dbf_hdr_valid,
  tq_dbf_hdr_ready,
  tq_dbf_hdr_data,
  tq_dbf_rel,
  // Frame-parameter table
  sch_ftab,
  sch_ftab_vld,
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
  // Client dbsv
  dbsv_mem_ar_valid,
  dbsv_mem_ar_ready,
  dbsv_mem_ar_data,
  mem_dbsv_r_valid,
  mem_dbsv_r_ready,
  mem_dbsv_r_data,
  mem_dbsv_r_last,
  mem_dbsv_r_resp,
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

  // Clock and reset
  input wire clk;  // clock
  input wire rst_n;  // reset, active low, async
  // tq to dbf handoff (buffer instanced here)
  input wire tq_dbf_wr_en;  // buffer write strobe
  input wire tq_dbf_wr_half;  // half written
  input wire [FV_TDB_AW-1:0] tq_dbf_wr_addr;  // word, FV_TDB map
  input wire [FV_BUF_W-1:0] tq_dbf_wr_data;  // 16 reconstructed bytes
  input wire tq_dbf_hdr_valid;  // header offered
  output wire tq_dbf_hdr_ready;  // dbf takes the header
  input wire [FV_TDH_W-1:0] tq_dbf_hdr_data;  // FV_TDH record
  output wire tq_dbf_rel;  // pulse: oldest half released
  // Frame-parameter table
  input wire [FV_TAG_N*FV_FTB_W-1:0] sch_ftab;  // entries by tag
  input wire [FV_TAG_N-1:0] sch_ftab_vld;  // entry valid bits
  // Client recw (W)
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
  // Client dbsv (R, W)
  output wire dbsv_mem_ar_valid;  // read request valid
  input wire dbsv_mem_ar_ready;  // read request ready
  output wire [FV_MRQ_W-1:0] dbsv_mem_ar_data;  // read request record (FV_MRQ)
  input wire mem_dbsv_r_valid;  // read beat valid
  output wire mem_dbsv_r_ready;  // read beat ready
  input wire [FV_MEM_DATA_W-1:0] mem_dbsv_r_data;  // read data
  input wire mem_dbsv_r_last;  // last beat of the burst
  input wire [FV_MRSP_W-1:0] mem_dbsv_r_resp;  // response (FV_MRSP_*)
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
  output wire dbf_sch_done_valid;  // event: all tile and save writes of the run answered
  output wire [FV_TAG_W-1:0] dbf_sch_done_tag;  // tag of the run

  // ---------------------------------------------------------------- parameters
  generate
    if (FV_CFG_ERR != 0) begin : g_bad_cfg
      $error("fv_dbf: configuration check failed (FV_CFG_ERR)");
    end
    if ((P_SR_X < 1) || (P_SR_Y < 1) || (B_SR_X < 1) || (B_SR_Y < 1)) begin : g_bad_sr
      $error("fv_dbf: search ranges must be positive");
    end
  endgenerate

  localparam integer WPB = 128 / FV_MEM_DATA_W;  // memory beats per 16-byte word (1 or 2)
  localparam integer LB_DEPTH = FV_MAX_MBW * 8;  // line buffer: 8 words per MB column
  localparam integer LB_AW = $clog2(LB_DEPTH);
  localparam integer DBJ_LEN_LSB = FV_MEM_ADDR_W;  // job record of fv_dbf_mem
  localparam integer DBJ_SV_LSB = DBJ_LEN_LSB + FV_MEM_LEN_W;
  localparam integer DBJ_CH_LSB = DBJ_SV_LSB + 1;
  localparam integer DBJ_TAG_LSB = DBJ_CH_LSB + FV_CH_W;
  localparam integer DBJ_FIN_LSB = DBJ_TAG_LSB + FV_TAG_W;
  localparam integer DBJ_W = DBJ_FIN_LSB + 1;
  localparam integer MOT_W = 58;  // motion record (doc/formats.rst, save area)
  localparam integer XW = FV_MBX_W;
  localparam integer AW = FV_MEM_ADDR_W;

  // burst lengths (beats - 1)
  localparam integer LEN_Y_UP_I = 12 * WPB - 1;
  localparam [FV_MEM_LEN_W-1:0] LEN_Y_UP = LEN_Y_UP_I[FV_MEM_LEN_W-1:0];  // luma rows 0..11
  localparam integer LEN_Y_ALL_I = 16 * WPB - 1;
  localparam [FV_MEM_LEN_W-1:0] LEN_Y_ALL = LEN_Y_ALL_I[FV_MEM_LEN_W-1:0];  // whole luma tile
  localparam integer LEN_Y_LO_I = 4 * WPB - 1;
  localparam [FV_MEM_LEN_W-1:0] LEN_Y_LO = LEN_Y_LO_I[FV_MEM_LEN_W-1:0];  // luma rows 12..15
  localparam integer LEN_C_UP_I = 6 * WPB - 1;
  localparam [FV_MEM_LEN_W-1:0] LEN_C_UP = LEN_C_UP_I[FV_MEM_LEN_W-1:0];  // CbCr rows 0..5
  localparam integer LEN_C_ALL_I = 8 * WPB - 1;
  localparam [FV_MEM_LEN_W-1:0] LEN_C_ALL = LEN_C_ALL_I[FV_MEM_LEN_W-1:0];  // whole CbCr tile
  localparam integer LEN_C_LO_I = 2 * WPB - 1;
  localparam [FV_MEM_LEN_W-1:0] LEN_C_LO = LEN_C_LO_I[FV_MEM_LEN_W-1:0];  // CbCr rows 6..7
  localparam integer LEN_SV_I = 8 * WPB - 1;
  localparam [FV_MEM_LEN_W-1:0] LEN_SV = LEN_SV_I[FV_MEM_LEN_W-1:0];  // save record, 128 bytes

  // pass lengths in words (the counter dbf_cnt_q counts the words of a pass)
  localparam [5:0] N_MBW = 6'd24;  // words of an MB (FV_TDB map)
  localparam [5:0] N_PDW = 6'd26;  // words of a pending MB: the MB and its two data words
  localparam [5:0] N_TOPW = 6'd6;  // bottom rows of the top MB: luma 12..15, CbCr 6, 7
  localparam [5:0] N_LBW = 6'd7;  // line-buffer words of a column: the rows and the data word
  localparam [5:0] N_SVW = 6'd8;  // words of a save record
  localparam [5:0] PREP_LAST = 6'd3;  // last prepare cycle
  localparam [5:0] LOAD_LAST = 6'd27;  // last load cycle: the filter starts

  // ---------------------------------------------------------------- states
  localparam [3:0] S_IDLE = 4'd0;  // wait for a header
  localparam [3:0] S_PREP = 4'd1;  // table fields, flags, MB address (three cycles)
  localparam [3:0] S_REST = 4'd2;  // restore the line buffer from the save area
  localparam [3:0] S_LOAD = 4'd3;  // load MB, left and top into the filter
  localparam [3:0] S_FILT = 4'd4;  // filtering
  localparam [3:0] S_WB1 = 4'd5;  // left MB out, MB into the pending RAM
  localparam [3:0] S_WB2 = 4'd6;  // top MB bottom rows out
  localparam [3:0] S_WB3 = 4'd7;  // last MB of a row: the MB's own parts out
  localparam [3:0] S_SAVE = 4'd8;  // save the line buffer
  localparam [3:0] S_FIN = 4'd9;  // run-end marker

  reg  [ 3:0] dbf_st_q;
  reg  [ 5:0] dbf_cnt_q;  // word counter of the current state
  reg  [XW:0] dbf_col_q;  // column counter of restore and save
  reg         dbf_jobs_q;  // the state's jobs are queued
  reg         dbf_rh_q;  // read half of the input buffer
  reg         dbf_rel_q;  // release pulse

  // ---------------------------------------------------------------- MB parameters
  wire        dbf_hdr_fire = tq_dbf_hdr_valid && tq_dbf_hdr_ready;
  assign tq_dbf_hdr_ready = (dbf_st_q == S_IDLE);

  wire [FV_TAG_W-1:0] dbf_tag;
  wire [      XW-1:0] dbf_x;
  wire [         1:0] dbf_grow;
  wire [         5:0] dbf_qp;
  wire                dbf_intra;
  wire [        15:0] dbf_nz;
  wire [ 4*MOT_W-1:0] dbf_mot;
  wire [       127:0] dbf_bot_info;
  wire [       127:0] dbf_rgt_info;
  wire [        XW:0] dbf_w;
  wire [      AW-1:0] dbf_dbsv;
  wire [         3:0] dbf_aoff;
  wire [         3:0] dbf_boff;
  wire [         4:0] dbf_cqpo;
  wire [ FV_CH_W-1:0] dbf_ch;
  wire                dbf_sameref;
  wire                dbf_xz;
  wire                dbf_rowl;
  wire                dbf_fl;
  wire                dbf_ft;
  wire                dbf_fi;
  wire                dbf_hold;
  wire                dbf_run_last;
  wire                dbf_save;
  wire                dbf_rest;
  wire [      AW-1:0] dbf_ay_q;
  wire [      AW-1:0] dbf_ac_q;
  wire [      AW-1:0] dbf_ayl_q;
  wire [      AW-1:0] dbf_acl_q;
  wire [      AW-1:0] dbf_ayt_q;
  wire [      AW-1:0] dbf_act_q;

  fv_dbf_mbp #(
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
  ) u_mbp (
    .clk         (clk),
    .dbf_hdr_ld  (dbf_hdr_fire),
    .dbf_hdr_data(tq_dbf_hdr_data),
    .sch_ftab    (sch_ftab),
    .dbf_prep    (dbf_st_q == S_PREP),
    .dbf_prep0   ((dbf_st_q == S_PREP) && (dbf_cnt_q == 6'd0)),
    .dbf_tag     (dbf_tag),
    .dbf_x       (dbf_x),
    .dbf_grow    (dbf_grow),
    .dbf_qp      (dbf_qp),
    .dbf_intra   (dbf_intra),
    .dbf_nz      (dbf_nz),
    .dbf_mot     (dbf_mot),
    .dbf_bot_info(dbf_bot_info),
    .dbf_rgt_info(dbf_rgt_info),
    .dbf_w       (dbf_w),
    .dbf_dbsv    (dbf_dbsv),
    .dbf_aoff    (dbf_aoff),
    .dbf_boff    (dbf_boff),
    .dbf_cqpo    (dbf_cqpo),
    .dbf_ch      (dbf_ch),
    .dbf_sameref (dbf_sameref),
    .dbf_xz      (dbf_xz),
    .dbf_rowl    (dbf_rowl),
    .dbf_fl      (dbf_fl),
    .dbf_ft      (dbf_ft),
    .dbf_fi      (dbf_fi),
    .dbf_hold    (dbf_hold),
    .dbf_run_last(dbf_run_last),
    .dbf_save    (dbf_save),
    .dbf_rest    (dbf_rest),
    .dbf_ay_q    (dbf_ay_q),
    .dbf_ac_q    (dbf_ac_q),
    .dbf_ayl_q   (dbf_ayl_q),
    .dbf_acl_q   (dbf_acl_q),
    .dbf_ayt_q   (dbf_ayt_q),
    .dbf_act_q   (dbf_act_q)
  );
  // ---------------------------------------------------------------- RAMs
  // input buffer: half h, word j at 32 h + j
  wire         dbf_ib_rd = (dbf_st_q == S_LOAD) && (dbf_cnt_q < N_MBW);
  wire [127:0] dbf_ib_q;

  fv_ram_1r1w #(
    .WIDTH (128),
    .DEPTH (64),
    .ADDR_W(6)
  ) u_ibuf (
    .clk    (clk),
    .wr_en  (tq_dbf_wr_en),
    .wr_addr({tq_dbf_wr_half, tq_dbf_wr_addr}),
    .wr_data(tq_dbf_wr_data),
    .rd_en  (dbf_ib_rd),
    .rd_addr({dbf_rh_q, dbf_cnt_q[4:0]}),
    .rd_data(dbf_ib_q)
  );

  // pending RAM: group row r, word j at 32 r + j (words 0..23 FV_TDB map, 24 bottom data
  // word, 25 right data word)
  reg          dbf_pd_rd;
  reg  [  4:0] dbf_pd_raddr;
  reg          dbf_pd_we;
  reg  [  4:0] dbf_pd_waddr;
  reg  [127:0] dbf_pd_wdata;
  wire [127:0] dbf_pd_q;

  fv_ram_1r1w #(
    .WIDTH (128),
    .DEPTH (128),
    .ADDR_W(7)
  ) u_pend (
    .clk    (clk),
    .wr_en  (dbf_pd_we),
    .wr_addr({dbf_grow, dbf_pd_waddr}),
    .wr_data(dbf_pd_wdata),
    .rd_en  (dbf_pd_rd),
    .rd_addr({dbf_grow, dbf_pd_raddr}),
    .rd_data(dbf_pd_q)
  );

  // line buffer: MB column x, word w at 8 x + w (the save-area record layout). The write port
  // is registered (the write lands one edge after the state that makes it), so that the
  // address and data that fan out to every macro of the array leave flip-flops; a read of a
  // word comes at least two edges after the edge that writes it (doc/dbf.rst, line buffer).
  reg              dbf_lb_rd;
  reg  [LB_AW-1:0] dbf_lb_raddr;
  reg              dbf_lb_we;
  reg  [LB_AW-1:0] dbf_lb_waddr;
  reg  [    127:0] dbf_lb_wdata;
  reg              dbf_lb_we_q;
  reg  [LB_AW-1:0] dbf_lb_waddr_q;
  reg  [    127:0] dbf_lb_wdata_q;
  wire [    127:0] dbf_lb_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) dbf_lb_we_q <= 1'b0;
    else dbf_lb_we_q <= dbf_lb_we;
  end

  always @(posedge clk) begin
    if (dbf_lb_we) begin
      dbf_lb_waddr_q <= dbf_lb_waddr;
      dbf_lb_wdata_q <= dbf_lb_wdata;
    end
  end

  fv_ram_1r1w #(
    .WIDTH (128),
    .DEPTH (LB_DEPTH),
    .ADDR_W(LB_AW)
  ) u_line (
    .clk    (clk),
    .wr_en  (dbf_lb_we_q),
    .wr_addr(dbf_lb_waddr_q),
    .wr_data(dbf_lb_wdata_q),
    .rd_en  (dbf_lb_rd),
    .rd_addr(dbf_lb_raddr),
    .rd_data(dbf_lb_q)
  );

  // line buffer address of column x, word w
  function automatic [LB_AW-1:0] lb_addr;
    input [XW-1:0] x;
    input [2:0] w;
    begin
      lb_addr = {x, w};
    end
  endfunction

  // ---------------------------------------------------------------- filter
  reg          dbf_ld_cur_en;
  reg          dbf_ld_left_en;
  reg          dbf_ld_top_en;
  reg  [  4:0] dbf_ld_row;  // word index of the loads (the word read in the previous cycle)
  reg  [127:0] dbf_linfo_q;  // right data word of the left MB
  reg  [127:0] dbf_tinfo_q;  // bottom data word of the top MB
  wire         dbf_fstart = (dbf_st_q == S_LOAD) && (dbf_cnt_q == LOAD_LAST);
  wire         dbf_fbusy;
  wire         dbf_fdone;
  reg  [  4:0] dbf_rd_cur_row;
  reg  [  4:0] dbf_rd_left_row;
  reg  [  2:0] dbf_rd_top_row;
  wire [127:0] dbf_rd_cur;
  wire [127:0] dbf_rd_left;
  wire [127:0] dbf_rd_top;

  fv_dbf_filt u_filt (
    .clk             (clk),
    .rst_n           (rst_n),
    .dbk_ld_cur_en   (dbf_ld_cur_en),
    .dbk_ld_cur_row  (dbf_ld_row),
    .dbk_ld_cur_data (dbf_ib_q),
    .dbk_ld_left_en  (dbf_ld_left_en),
    .dbk_ld_left_row (dbf_ld_row),
    .dbk_ld_left_data(dbf_pd_q),
    .dbk_ld_top_en   (dbf_ld_top_en),
    .dbk_ld_top_row  (dbf_ld_row[2:0]),
    .dbk_ld_top_data (dbf_lb_q),
    .dbk_fl          (dbf_fl),
    .dbk_ft          (dbf_ft),
    .dbk_fi          (dbf_fi),
    .dbk_qp_cur      (dbf_qp),
    .dbk_qp_left     (dbf_linfo_q[5:0]),
    .dbk_qp_top      (dbf_tinfo_q[5:0]),
    .dbk_cqpo        (dbf_cqpo),
    .dbk_aoff        (dbf_aoff),
    .dbk_boff        (dbf_boff),
    .dbk_intra_cur   (dbf_intra),
    .dbk_intra_left  (dbf_linfo_q[6]),
    .dbk_intra_top   (dbf_tinfo_q[6]),
    .dbk_nz_cur      (dbf_nz),
    .dbk_nz_left     (dbf_linfo_q[10:7]),
    .dbk_nz_top      (dbf_tinfo_q[10:7]),
    .dbk_mot_cur     (dbf_mot),
    .dbk_mot_left    (dbf_linfo_q[126:11]),
    .dbk_mot_top     (dbf_tinfo_q[126:11]),
    .dbk_sameref     (dbf_sameref),
    .dbk_start       (dbf_fstart),
    .dbk_busy        (dbf_fbusy),
    .dbk_done        (dbf_fdone),
    .dbk_rd_cur_row  (dbf_rd_cur_row),
    .dbk_rd_cur_data (dbf_rd_cur),
    .dbk_rd_left_row (dbf_rd_left_row),
    .dbk_rd_left_data(dbf_rd_left),
    .dbk_rd_top_row  (dbf_rd_top_row),
    .dbk_rd_top_data (dbf_rd_top)
  );

  // ---------------------------------------------------------------- write engine
  reg              dbf_jb_valid;
  reg  [DBJ_W-1:0] dbf_jb_data;
  wire             dbf_jb_ready;
  wire [      3:0] dbf_jb_level;
  reg              dbf_wd_valid;
  reg  [    127:0] dbf_wd_data;
  wire             dbf_wd_ready;
  wire [      6:0] dbf_wd_level;
  wire             dbf_sv_idle;  // save writes all answered

  fv_dbf_mem #(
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
  ) u_mem (
    .clk               (clk),
    .rst_n             (rst_n),
    .dbm_jb_valid      (dbf_jb_valid),
    .dbm_jb_ready      (dbf_jb_ready),
    .dbm_jb_data       (dbf_jb_data),
    .dbm_jb_level      (dbf_jb_level),
    .dbm_wd_valid      (dbf_wd_valid),
    .dbm_wd_ready      (dbf_wd_ready),
    .dbm_wd_data       (dbf_wd_data),
    .dbm_wd_level      (dbf_wd_level),
    .dbm_sv_idle       (dbf_sv_idle),
    .recw_mem_aw_valid (recw_mem_aw_valid),
    .recw_mem_aw_ready (recw_mem_aw_ready),
    .recw_mem_aw_data  (recw_mem_aw_data),
    .recw_mem_w_valid  (recw_mem_w_valid),
    .recw_mem_w_ready  (recw_mem_w_ready),
    .recw_mem_w_data   (recw_mem_w_data),
    .recw_mem_w_strb   (recw_mem_w_strb),
    .recw_mem_w_last   (recw_mem_w_last),
    .mem_recw_b_valid  (mem_recw_b_valid),
    .mem_recw_b_resp   (mem_recw_b_resp),
    .dbsv_mem_aw_valid (dbsv_mem_aw_valid),
    .dbsv_mem_aw_ready (dbsv_mem_aw_ready),
    .dbsv_mem_aw_data  (dbsv_mem_aw_data),
    .dbsv_mem_w_valid  (dbsv_mem_w_valid),
    .dbsv_mem_w_ready  (dbsv_mem_w_ready),
    .dbsv_mem_w_data   (dbsv_mem_w_data),
    .dbsv_mem_w_strb   (dbsv_mem_w_strb),
    .dbsv_mem_w_last   (dbsv_mem_w_last),
    .mem_dbsv_b_valid  (mem_dbsv_b_valid),
    .mem_dbsv_b_resp   (mem_dbsv_b_resp),
    .dbf_sch_done_valid(dbf_sch_done_valid),
    .dbf_sch_done_tag  (dbf_sch_done_tag)
  );

  // job record
  function automatic [DBJ_W-1:0] job;
    input [AW-1:0] addr;
    input [FV_MEM_LEN_W-1:0] len;
    input sv;
    input [FV_CH_W-1:0] ch;
    input [FV_TAG_W-1:0] tag;
    input fin;
    begin
      job = {fin, tag, ch, sv, len, addr};
    end
  endfunction

  // room for a pass: its words (at most 24) and its jobs (at most 2)
  wire          dbf_room = (dbf_wd_level <= 7'd40) && (dbf_jb_level <= 4'd6);

  // ---------------------------------------------------------------- pass word index
  // A pass reads word j of a RAM in cycle j and uses it (and the filter's read ports) in
  // cycle j + 1: dbf_j_q is the word in use, dbf_jv_q marks a word in use.
  reg  [   4:0] dbf_j_q;
  reg           dbf_jv_q;
  reg  [   3:0] dbf_ret_q;  // pass after S_JOBS
  reg  [AW-1:0] dbf_sva_q;  // save or restore address of the column
  reg  [XW+3:0] dbf_rw_q;  // restore: words written to the line buffer
  reg           dbf_rsub_q;  // restore, 64-bit beats: high half next
  reg  [  63:0] dbf_rlo_q;  // restore, 64-bit beats: low half of the word
  reg           dbf_ar_valid_q;  // restore read request pending
  reg           dbf_rgo_q;  // restore requests started (after the save writes' responses)
  reg           dbf_cap_l_q;  // capture the left data word in this cycle
  reg           dbf_cap_t_q;  // capture the top data word in this cycle

  wire [  XW:0] dbf_xm1 = {1'b0, dbf_x} - {{XW{1'b0}}, 1'b1};
  wire          dbf_ar_fire = dbf_ar_valid_q && dbsv_mem_ar_ready;
  wire          dbf_r_fire = mem_dbsv_r_valid && mem_dbsv_r_ready;
  wire          dbf_rest_done = (dbf_rw_q == {dbf_w, 3'd0});
  assign mem_dbsv_r_ready = (dbf_st_q == S_REST);

  // jobs of the pass in dbf_ret_q: count and records
  reg [      1:0] dbf_nj;
  reg [DBJ_W-1:0] dbf_job_a;
  reg [DBJ_W-1:0] dbf_job_b;
  always @(*) begin
    dbf_nj    = 2'd0;
    dbf_job_a = job(dbf_ay_q, LEN_Y_UP, 1'b0, dbf_ch, dbf_tag, 1'b0);
    dbf_job_b = job(dbf_ac_q, LEN_C_UP, 1'b0, dbf_ch, dbf_tag, 1'b0);
    case (dbf_ret_q)
      S_WB1: begin
        dbf_nj    = dbf_xz ? 2'd0 : 2'd2;
        dbf_job_a = job(dbf_ayl_q, dbf_hold ? LEN_Y_UP : LEN_Y_ALL, 1'b0, dbf_ch, dbf_tag, 1'b0);
        dbf_job_b = job(dbf_acl_q, dbf_hold ? LEN_C_UP : LEN_C_ALL, 1'b0, dbf_ch, dbf_tag, 1'b0);
      end
      S_WB2: begin
        dbf_nj    = dbf_ft ? 2'd2 : 2'd0;
        dbf_job_a = job(dbf_ayt_q, LEN_Y_LO, 1'b0, dbf_ch, dbf_tag, 1'b0);
        dbf_job_b = job(dbf_act_q, LEN_C_LO, 1'b0, dbf_ch, dbf_tag, 1'b0);
      end
      S_WB3: begin
        dbf_nj    = dbf_rowl ? 2'd2 : 2'd0;
        dbf_job_a = job(dbf_ay_q, dbf_hold ? LEN_Y_UP : LEN_Y_ALL, 1'b0, dbf_ch, dbf_tag, 1'b0);
        dbf_job_b = job(dbf_ac_q, dbf_hold ? LEN_C_UP : LEN_C_ALL, 1'b0, dbf_ch, dbf_tag, 1'b0);
      end
      S_SAVE: begin
        dbf_nj    = 2'd1;
        dbf_job_a = job(dbf_sva_q, LEN_SV, 1'b1, dbf_ch, dbf_tag, 1'b0);
      end
      S_FIN: begin
        dbf_nj    = 2'd1;
        dbf_job_a = job({AW{1'b0}}, {FV_MEM_LEN_W{1'b0}}, 1'b0, dbf_ch, dbf_tag, 1'b1);
      end
      default: dbf_nj = 2'd0;
    endcase
  end

  localparam [3:0] S_JOBS = 4'd10;  // queue the jobs of the next pass

  // ---------------------------------------------------------------- state machine
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dbf_st_q       <= S_IDLE;
      dbf_cnt_q      <= 6'd0;
      dbf_col_q      <= {(XW + 1) {1'b0}};
      dbf_ret_q      <= S_IDLE;
      dbf_rh_q       <= 1'b0;
      dbf_rel_q      <= 1'b0;
      dbf_j_q        <= 5'd0;
      dbf_jv_q       <= 1'b0;
      dbf_rw_q       <= {(XW + 4) {1'b0}};
      dbf_rsub_q     <= 1'b0;
      dbf_ar_valid_q <= 1'b0;
      dbf_rgo_q      <= 1'b0;
      dbf_cap_l_q    <= 1'b0;
      dbf_cap_t_q    <= 1'b0;
      dbf_jobs_q     <= 1'b0;
    end else begin
      dbf_rel_q   <= 1'b0;
      dbf_jv_q    <= 1'b0;
      dbf_cap_l_q <= 1'b0;
      dbf_cap_t_q <= 1'b0;
      dbf_j_q     <= dbf_cnt_q[4:0];
      case (dbf_st_q)
        S_IDLE: begin
          if (dbf_hdr_fire) begin
            dbf_st_q  <= S_PREP;
            dbf_cnt_q <= 6'd0;
          end
        end
        S_PREP: begin
          dbf_cnt_q <= dbf_cnt_q + 6'd1;
          if (dbf_cnt_q == PREP_LAST) begin
            dbf_cnt_q <= 6'd0;
            if (dbf_rest) begin
              dbf_st_q   <= S_REST;
              dbf_col_q  <= {(XW + 1) {1'b0}};
              dbf_rw_q   <= {(XW + 4) {1'b0}};
              dbf_rsub_q <= 1'b0;
              dbf_rgo_q  <= 1'b0;
            end else begin
              dbf_st_q <= S_LOAD;
            end
          end
        end
        S_REST: begin
          // the first request waits until every earlier save write has its response
          if (!dbf_rgo_q && dbf_sv_idle) begin
            dbf_rgo_q      <= 1'b1;
            dbf_ar_valid_q <= 1'b1;
          end
          if (dbf_ar_fire) begin
            dbf_col_q      <= dbf_col_q + {{XW{1'b0}}, 1'b1};
            dbf_ar_valid_q <= (dbf_col_q + {{XW{1'b0}}, 1'b1}) != dbf_w;
          end
          if (dbf_r_fire) begin
            dbf_rsub_q <= (WPB == 1) ? 1'b0 : !dbf_rsub_q;
            if ((WPB == 1) || dbf_rsub_q) dbf_rw_q <= dbf_rw_q + {{(XW + 3) {1'b0}}, 1'b1};
          end
          if (dbf_rest_done) begin
            dbf_st_q  <= S_LOAD;
            dbf_cnt_q <= 6'd0;
          end
        end
        S_LOAD: begin
          dbf_cnt_q   <= dbf_cnt_q + 6'd1;
          dbf_cap_l_q <= !dbf_xz && (dbf_cnt_q == N_PDW - 6'd1);
          dbf_cap_t_q <= dbf_ft && (dbf_cnt_q == N_TOPW);
          if (dbf_cnt_q == N_MBW) begin
            dbf_rel_q <= 1'b1;
            dbf_rh_q  <= !dbf_rh_q;
          end
          if (dbf_cnt_q == LOAD_LAST) begin
            dbf_st_q  <= S_FILT;
            dbf_cnt_q <= 6'd0;
          end
        end
        S_FILT: begin
          if (dbf_fdone) begin
            dbf_st_q   <= S_JOBS;
            dbf_ret_q  <= S_WB1;
            dbf_jobs_q <= 1'b0;
          end
        end
        S_JOBS: begin
          // cycle 0: wait for room, queue job a; cycle 1: queue job b
          if (!dbf_jobs_q) begin
            if (dbf_room) begin
              dbf_jobs_q <= 1'b1;
              if (dbf_nj != 2'd2) begin
                dbf_st_q  <= (dbf_ret_q == S_FIN) ? S_IDLE : dbf_ret_q;
                dbf_cnt_q <= 6'd0;
              end
            end
          end else begin
            dbf_st_q  <= dbf_ret_q;
            dbf_cnt_q <= 6'd0;
          end
        end
        S_WB1: begin
          dbf_cnt_q <= dbf_cnt_q + 6'd1;
          dbf_jv_q  <= (dbf_cnt_q < N_PDW);
          if (dbf_cnt_q == N_PDW) begin
            dbf_st_q   <= S_JOBS;
            dbf_ret_q  <= S_WB2;
            dbf_jobs_q <= 1'b0;
          end
        end
        S_WB2: begin
          dbf_cnt_q <= dbf_cnt_q + 6'd1;
          if (!dbf_ft || (dbf_cnt_q == N_TOPW - 6'd1)) begin
            dbf_st_q   <= S_JOBS;
            dbf_ret_q  <= S_WB3;
            dbf_jobs_q <= 1'b0;
          end
        end
        S_WB3: begin
          dbf_cnt_q <= dbf_cnt_q + 6'd1;
          if (!dbf_rowl || (dbf_cnt_q == N_MBW)) begin
            dbf_jobs_q <= 1'b0;
            dbf_col_q  <= {(XW + 1) {1'b0}};
            if (!dbf_run_last) dbf_st_q <= S_IDLE;
            else begin
              dbf_st_q  <= S_JOBS;
              dbf_ret_q <= dbf_save ? S_SAVE : S_FIN;
            end
          end
        end
        S_SAVE: begin
          dbf_cnt_q <= dbf_cnt_q + 6'd1;
          dbf_jv_q  <= (dbf_cnt_q < N_SVW);
          if (dbf_cnt_q == N_SVW) begin
            dbf_st_q   <= S_JOBS;
            dbf_jobs_q <= 1'b0;
            dbf_col_q  <= dbf_col_q + {{XW{1'b0}}, 1'b1};
            if ((dbf_col_q + {{XW{1'b0}}, 1'b1}) == dbf_w) dbf_ret_q <= S_FIN;
          end
        end
        default: dbf_st_q <= S_IDLE;
      endcase
    end
  end

  assign tq_dbf_rel = dbf_rel_q;

  // save and restore addresses: DBSV + 128 x, stepped per column
  always @(posedge clk) begin
    if ((dbf_st_q == S_PREP) || ((dbf_st_q == S_WB3) && dbf_save)) dbf_sva_q <= dbf_dbsv;
    else if (dbf_ar_fire || ((dbf_st_q == S_SAVE) && (dbf_cnt_q == N_SVW))) begin
      dbf_sva_q <= dbf_sva_q + {{(AW - 8) {1'b0}}, 8'd128};
    end
  end

  // restore, 64-bit beats: the low half waits for the high half
  always @(posedge clk) begin
    if (dbf_r_fire && !dbf_rsub_q) dbf_rlo_q <= mem_dbsv_r_data[63:0];
  end
  wire [127:0] dbf_rword;  // restored word
  generate
    if (WPB == 1) begin : g_rw128
      assign dbf_rword = mem_dbsv_r_data;
      wire dbf_rlo_unused = &{1'b0, dbf_rlo_q};  // 128-bit beats need no assembly
    end else begin : g_rw64
      assign dbf_rword = {mem_dbsv_r_data, dbf_rlo_q};
    end
  endgenerate

  // data words of the neighbors
  always @(posedge clk) begin
    if ((dbf_st_q == S_PREP) && dbf_xz) dbf_linfo_q <= 128'd0;
    else if (dbf_cap_l_q) dbf_linfo_q <= dbf_pd_q;
    if ((dbf_st_q == S_PREP) && !dbf_ft) dbf_tinfo_q <= 128'd0;
    else if (dbf_cap_t_q) dbf_tinfo_q <= dbf_lb_q;
  end

  // ---------------------------------------------------------------- RAM and port control
  // word of the pass: the RAM word in use (WB1) or the counter (WB3, no RAM read)
  wire [4:0] dbf_wj = (dbf_st_q == S_WB3) ? dbf_cnt_q[4:0] : dbf_j_q;
  // bottom rows (luma 12..15, CbCr 6..7) and their word in the line-buffer record
  wire dbf_lower = ((dbf_wj >= 5'd12) && (dbf_wj < 5'd16)) || (dbf_wj >= 5'd22);
  wire [2:0] dbf_lw = (dbf_wj < 5'd16) ? (dbf_wj[2:0] - 3'd4) : (dbf_wj[2:0] - 3'd2);
  wire [127:0] dbf_merged = (dbf_j_q < 5'd16) ? {dbf_rd_left[127:96], dbf_pd_q[95:0]} :
    {dbf_rd_left[127:64], dbf_pd_q[63:0]};

  always @(*) begin
    dbf_pd_rd       = 1'b0;
    dbf_pd_raddr    = dbf_cnt_q[4:0];
    dbf_pd_we       = 1'b0;
    dbf_pd_waddr    = dbf_j_q;
    dbf_pd_wdata    = dbf_rd_cur;
    dbf_lb_rd       = 1'b0;
    dbf_lb_raddr    = lb_addr(dbf_x, dbf_cnt_q[2:0]);
    dbf_lb_we       = 1'b0;
    dbf_lb_waddr    = lb_addr(dbf_xm1[XW-1:0], dbf_lw);
    dbf_lb_wdata    = dbf_merged;
    dbf_ld_cur_en   = 1'b0;
    dbf_ld_left_en  = 1'b0;
    dbf_ld_top_en   = 1'b0;
    dbf_ld_row      = dbf_j_q;
    dbf_rd_cur_row  = dbf_j_q;
    dbf_rd_left_row = dbf_j_q;
    dbf_rd_top_row  = dbf_cnt_q[2:0];
    dbf_wd_valid    = 1'b0;
    dbf_wd_data     = dbf_merged;
    dbf_jb_valid    = 1'b0;
    dbf_jb_data     = dbf_job_a;
    case (dbf_st_q)
      S_REST: begin
        dbf_lb_we    = dbf_r_fire && ((WPB == 1) || dbf_rsub_q);
        dbf_lb_waddr = dbf_rw_q[LB_AW-1:0];
        dbf_lb_wdata = dbf_rword;
      end
      S_LOAD: begin
        dbf_pd_rd      = !dbf_xz && (dbf_cnt_q < N_PDW);
        dbf_lb_rd      = dbf_ft && (dbf_cnt_q < N_LBW);
        dbf_ld_cur_en  = (dbf_cnt_q >= 6'd1) && (dbf_cnt_q <= N_MBW);
        dbf_ld_left_en = !dbf_xz && (dbf_cnt_q >= 6'd1) && (dbf_cnt_q <= N_MBW);
        dbf_ld_top_en  = dbf_ft && (dbf_cnt_q >= 6'd1) && (dbf_cnt_q <= N_TOPW);
      end
      S_JOBS: begin
        dbf_jb_valid = (!dbf_jobs_q && dbf_room && (dbf_nj != 2'd0)) ||
          (dbf_jobs_q && (dbf_nj == 2'd2));
        dbf_jb_data = dbf_jobs_q ? dbf_job_b : dbf_job_a;
      end
      S_WB1: begin
        dbf_pd_rd = !dbf_xz && (dbf_cnt_q < N_PDW - 6'd1);
        dbf_pd_we = dbf_jv_q;
        dbf_pd_wdata = (dbf_j_q == 5'd24) ? dbf_bot_info :
          ((dbf_j_q == 5'd25) ? dbf_rgt_info : dbf_rd_cur);
        if (dbf_jv_q && !dbf_xz && (dbf_j_q < 5'd24)) begin
          dbf_wd_valid = !dbf_lower || !dbf_hold;
          dbf_lb_we    = dbf_lower && dbf_hold;
        end
        if (dbf_jv_q && !dbf_xz && (dbf_j_q == 5'd24) && dbf_hold) begin
          dbf_lb_we    = 1'b1;
          dbf_lb_waddr = lb_addr(dbf_xm1[XW-1:0], 3'd6);
          dbf_lb_wdata = dbf_pd_q;
        end
      end
      S_WB2: begin
        dbf_wd_valid = dbf_ft;
        dbf_wd_data  = dbf_rd_top;
      end
      S_WB3: begin
        dbf_rd_cur_row = dbf_cnt_q[4:0];
        dbf_wd_data    = dbf_rd_cur;
        dbf_lb_waddr   = lb_addr(dbf_x, dbf_lw);
        dbf_lb_wdata   = dbf_rd_cur;
        if (dbf_rowl && (dbf_cnt_q < N_MBW)) begin
          dbf_wd_valid = !dbf_lower || !dbf_hold;
          dbf_lb_we    = dbf_lower && dbf_hold;
        end
        if (dbf_rowl && (dbf_cnt_q == N_MBW) && dbf_hold) begin
          dbf_lb_we    = 1'b1;
          dbf_lb_waddr = lb_addr(dbf_x, 3'd6);
          dbf_lb_wdata = dbf_bot_info;
        end
      end
      S_SAVE: begin
        dbf_lb_rd    = (dbf_cnt_q < N_LBW);
        dbf_lb_raddr = lb_addr(dbf_col_q[XW-1:0], dbf_cnt_q[2:0]);
        dbf_wd_valid = dbf_jv_q;
        dbf_wd_data  = (dbf_j_q == 5'd7) ? 128'd0 : dbf_lb_q;
      end
      default: dbf_wd_valid = 1'b0;
    endcase
  end

  // restore read requests
  assign dbsv_mem_ar_valid                                = dbf_ar_valid_q;
  assign dbsv_mem_ar_data[FV_MRQ_ADDR_LSB+:FV_MRQ_ADDR_W] = dbf_sva_q;
  assign dbsv_mem_ar_data[FV_MRQ_LEN_LSB+:FV_MRQ_LEN_W]   = LEN_SV;
  assign dbsv_mem_ar_data[FV_MRQ_CH_LSB+:FV_MRQ_CH_W]     = dbf_ch;
  assign dbsv_mem_ar_data[FV_MRQ_TAG_LSB+:FV_MRQ_TAG_W]   = dbf_tag;
  assign dbsv_mem_ar_data[FV_MRQ_TAGV_LSB]                = 1'b1;
  assign dbsv_mem_ar_data[FV_MRQ_CLI_LSB+:FV_MRQ_CLI_W]   = FV_CLI_DBSV;

  // inputs not used: the table's valid bits (an MB's entry is valid while it is in flight),
  // read response codes and last flags (mem reports errors; beats are counted), filter busy,
  // header fields other than the ones above
  wire dbf_unused = &{1'b0, sch_ftab_vld, mem_dbsv_r_last, mem_dbsv_r_resp, dbf_fbusy,
                      dbf_wd_ready, dbf_jb_ready, mem_dbsv_r_data,
                      dbf_linfo_q[127], dbf_tinfo_q[127], dbf_rd_left[63:0], dbf_xm1[XW],
                      CFG_FME_EN[0]};

endmodule
