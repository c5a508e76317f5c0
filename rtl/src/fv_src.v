// fv_src: source fetch and subsampler, stage 1 of the MB pipeline (doc/src.rst).
// Function: accepts sch's MB commands in coding order into FV_SRC_SLOTS source slots, sets up
//   the MB's plane addresses from the frame-parameter table entry of its tag (fv_src_setup),
//   issues its row reads on the src memory-port client (fv_src_req), assembles the returned
//   rows with crop and edge replication into the slot RAM in the FV_SRCW layout (fv_src_asm),
//   computes the 16 subsampled pixels (fv_src_sub) and offers the MB to ime once its slot is
//   complete; rfn reads the slot and releases it.
// Latency: command to first read request 6 cycles; last read beat of the MB to src_ime_mb_valid
//   6 cycles; slot read data 1 cycle after src_rfn_rd_en (FV_SRC_RD_LAT).
// Handshakes: sch_src_mbc, src_mem_ar, src_ime_mb valid/ready streams (doc/interfaces.rst,
//   conventions); mem_src_r valid/ready; src_rfn_rel an event, releases in coding order.
// Reset: rst_n resets control (slot counters, FIFO pointers, valids, engine state); datapath
//   registers load with enables. Parameters are the configuration (CFG_* names without prefix).
module fv_src #(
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
  sch_ftab_vld,
  sch_src_mbc_valid,
  sch_src_mbc_ready,
  sch_src_mbc_data,
  src_sch_room2,
  src_mem_ar_valid,
  src_mem_ar_ready,
  src_mem_ar_data,
  mem_src_r_valid,
  mem_src_r_ready,
  mem_src_r_data,
  mem_src_r_last,
  mem_src_r_resp,
  src_ime_mb_valid,
  src_ime_mb_ready,
  src_ime_mb_data,
  src_rfn_rd_en,
  src_rfn_rd_slot,
  src_rfn_rd_addr,
  src_rfn_rd_data,
  src_rfn_rel_valid,
  src_rfn_rel_slot
);

  // Configuration constants under their CFG_* names for the derived-value include; src reads
  // the size, channel, tag and AXI values only.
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

  // Clock and reset
  input wire clk;  // core clock
  input wire rst_n;  // core reset, active low, asynchronous
  // Frame-parameter table (sch registers)
  input wire [FV_TAG_N*FV_FTB_W-1:0] sch_ftab;  // entry t at [t * FV_FTB_W +: FV_FTB_W]
  input wire [FV_TAG_N-1:0] sch_ftab_vld;  // entry valid (checked by the bound checker)
  // MB commands (sch)
  input wire sch_src_mbc_valid;  // MB command offered
  output wire sch_src_mbc_ready;  // src takes it
  input wire [FV_MBH_W-1:0] sch_src_mbc_data;  // MB header (FV_MBH)
  output wire src_sch_room2;  // two MB commands in a row would be taken at once (level)
  // Memory-port client src: read requests and data
  output wire src_mem_ar_valid;  // read request offered
  input wire src_mem_ar_ready;  // read request taken
  output wire [FV_MRQ_W-1:0] src_mem_ar_data;  // request record (FV_MRQ)
  input wire mem_src_r_valid;  // read beat offered
  output wire mem_src_r_ready;  // read beat taken
  input wire [FV_MEM_DATA_W-1:0] mem_src_r_data;  // read data
  input wire mem_src_r_last;  // last beat of the burst (checked by the bound checker)
  input wire [FV_MRSP_W-1:0] mem_src_r_resp;  // response (data of DROP is zero, used as is)
  // Subsampled MB to ime
  output wire src_ime_mb_valid;  // MB offered (slot complete)
  input wire src_ime_mb_ready;  // ime takes it
  output wire [FV_SUBMB_W-1:0] src_ime_mb_data;  // record (FV_SUBMB)
  // Slot reads and release (rfn)
  input wire src_rfn_rd_en;  // slot read strobe
  input wire [FV_SRC_SLOT_W-1:0] src_rfn_rd_slot;  // slot
  input wire [FV_SRCW_AW-1:0] src_rfn_rd_addr;  // word in FV_SRCW layout (0..23)
  output wire [FV_BUF_W-1:0] src_rfn_rd_data;  // word, one cycle after rd_en
  input wire src_rfn_rel_valid;  // event: rfn has copied the oldest slot
  input wire [FV_SRC_SLOT_W-1:0] src_rfn_rel_slot;  // its slot (checked by the bound checker)

  localparam integer SLOT_CNT_W = FV_SRC_SLOT_W + 1;  // slots in use, 0..FV_SRC_SLOTS
  localparam [SLOT_CNT_W-1:0] SLOTS = FV_SRC_SLOTS[SLOT_CNT_W-1:0];
  localparam integer RR_W = FV_SRC_SLOT_W + 19;  // row record (fv_src_req layout)
  localparam integer RAM_AW = FV_SRC_SLOT_W + 5;  // slot RAM: {slot, word}
  localparam integer HDR_W = FV_MBH_W + FV_SRC_SLOT_W;  // header FIFO entry
  localparam integer SUB_W = FV_SUBMB_SUB_N * FV_SUBMB_SUB_W;  // subsampled pixels

  // Elaboration-time parameter checks
  generate
    if ((AXI_DATA_W != 64) && (AXI_DATA_W != 128)) begin : g_bad_data_w
      $error("fv_src: AXI_DATA_W must be 64 or 128");
      fv_src_illegal_parameter u_stop ();
    end
    if ((FV_SRC_SLOTS != 8) || (FV_SRCW_AW != 5) || (FV_BUF_W != 128)) begin : g_bad_slots
      $error("fv_src: the slot RAM layout needs 8 slots of 32 words of 128 bits");
      fv_src_illegal_parameter u_stop ();
    end
    if ((FV_MRQ_LEN_W < 2) || (FV_STRIDE_W < FV_MBX_W + 4) || (FV_STRIDE_W < FV_MBY_W + 4))
    begin : g_bad_fields
      $error("fv_src: field widths too small for the set-up arithmetic");
      fv_src_illegal_parameter u_stop ();
    end
  endgenerate

  // ---------------------------------------------------------------- command acceptance
  wire    [FV_TAG_W-1:0] src_tag_s0 = sch_src_mbc_data[FV_MBH_TAG_LSB+:FV_MBH_TAG_W];
  wire    [ FV_CH_W-1:0] src_ch_s0 = sch_src_mbc_data[FV_MBH_CH_LSB+:FV_MBH_CH_W];
  wire    [FV_MBX_W-1:0] src_mbx_s0 = sch_src_mbc_data[FV_MBH_MBX_LSB+:FV_MBH_MBX_W];
  wire    [FV_MBY_W-1:0] src_mby_s0 = sch_src_mbc_data[FV_MBH_MBY_LSB+:FV_MBH_MBY_W];
  reg     [FV_FTB_W-1:0] src_ftb_s0;  // frame-table entry of the command's tag

  integer                kt;
  always @* begin
    src_ftb_s0 = {FV_FTB_W{1'b0}};
    for (kt = 0; kt < FV_TAG_N; kt = kt + 1) begin
      if (src_tag_s0 == kt[FV_TAG_W-1:0]) src_ftb_s0 = sch_ftab[kt*FV_FTB_W+:FV_FTB_W];
    end
  end

  reg  [   SLOT_CNT_W-1:0] src_used;  // slots in use
  reg  [FV_SRC_SLOT_W-1:0] src_wslot;  // next slot to take
  wire                     src_su_ready;  // set-up free
  wire                     src_hdr_in_ready;
  wire                     src_accept;
  wire                     src_rq_busy;  // the request engine issues a job

  assign sch_src_mbc_ready = (src_used < SLOTS) && src_su_ready && src_hdr_in_ready;
  assign src_accept = sch_src_mbc_valid && sch_src_mbc_ready;

  // Two commands in a row are accepted without waiting for a slot release or for the request
  // engine: two slots free, set-up free and the request engine idle, so the first command's
  // job is taken at once and the set-up is free again 7 cycles after its acceptance. sch holds
  // a continuing best-effort group's last MB for it so that the next group's first MB does not
  // wait a whole MB fetch behind it.
  assign src_sch_room2     = (src_used < (SLOTS - 1'b1)) && src_su_ready && src_hdr_in_ready &&
                             !src_rq_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      src_used  <= {SLOT_CNT_W{1'b0}};
      src_wslot <= {FV_SRC_SLOT_W{1'b0}};
    end else begin
      if (src_accept) src_wslot <= src_wslot + 1'b1;
      if (src_accept && !src_rfn_rel_valid) src_used <= src_used + 1'b1;
      else if (!src_accept && src_rfn_rel_valid) src_used <= src_used - 1'b1;
    end
  end

  // The MB's slot, channel and tag travel with the set-up
  reg [FV_SRC_SLOT_W-1:0] src_slot_su;
  reg [      FV_CH_W-1:0] src_ch_su;
  reg [     FV_TAG_W-1:0] src_tag_su;

  always @(posedge clk) begin
    if (src_accept) begin
      src_slot_su <= src_wslot;
      src_ch_su   <= src_ch_s0;
      src_tag_su  <= src_tag_s0;
    end
  end

  // ---------------------------------------------------------------- header FIFO
  wire             src_hdr_out_valid;
  wire [HDR_W-1:0] src_hdr_out_data;
  wire [      3:0] src_hdr_level;

  fv_fifo_sync #(
    .WIDTH  (HDR_W),
    .DEPTH  (FV_SRC_SLOTS),
    .OUT_REG(1),
    .LEVEL_W(4)
  ) u_hdr_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (src_accept),
    .in_ready (src_hdr_in_ready),
    .in_data  ({src_wslot, sch_src_mbc_data}),
    .out_valid(src_hdr_out_valid),
    .out_ready(src_ime_mb_valid && src_ime_mb_ready),
    .out_data (src_hdr_out_data),
    .level    (src_hdr_level)
  );

  // ---------------------------------------------------------------- set-up
  wire                       src_job_valid;
  wire                       src_job_take;
  wire                       src_job_i420;
  wire [3*FV_MEM_ADDR_W-1:0] src_job_addr;
  wire [            3*4-1:0] src_job_off;
  wire [            3*5-1:0] src_job_nb;
  wire [            3*2-1:0] src_job_cnt;
  wire [            3*5-1:0] src_job_rows;
  wire [  3*FV_STRIDE_W-1:0] src_job_str;

  fv_src_setup #(
    .ADDR_W (FV_MEM_ADDR_W),
    .BEAT_B (FV_MEM_BEAT_B),
    .MBX_W  (FV_MBX_W),
    .MBY_W  (FV_MBY_W),
    .CROPW_W(FV_CROPW_W),
    .CROPH_W(FV_CROPH_W),
    .STR_W  (FV_STRIDE_W)
  ) u_setup (
    .clk      (clk),
    .rst_n    (rst_n),
    .start    (src_accept),
    .in_ready (src_su_ready),
    .mbx      (src_mbx_s0),
    .mby      (src_mby_s0),
    .crop_x   (src_ftb_s0[FV_FTB_CROPX_LSB+:FV_FTB_CROPX_W]),
    .crop_y   (src_ftb_s0[FV_FTB_CROPY_LSB+:FV_FTB_CROPY_W]),
    .crop_w   (src_ftb_s0[FV_FTB_CROPW_LSB+:FV_FTB_CROPW_W]),
    .crop_h   (src_ftb_s0[FV_FTB_CROPH_LSB+:FV_FTB_CROPH_W]),
    .str_y    (src_ftb_s0[FV_FTB_SSTRY_LSB+:FV_FTB_SSTRY_W]),
    .str_c    (src_ftb_s0[FV_FTB_SSTRC_LSB+:FV_FTB_SSTRC_W]),
    .base_y   (src_ftb_s0[FV_FTB_SRCY_LSB+:FV_FTB_SRCY_W]),
    .base_u   (src_ftb_s0[FV_FTB_SRCU_LSB+:FV_FTB_SRCU_W]),
    .base_v   (src_ftb_s0[FV_FTB_SRCV_LSB+:FV_FTB_SRCV_W]),
    .i420     (src_ftb_s0[FV_FTB_SFMT_LSB+:FV_FTB_SFMT_W] == FV_SFMT_I420),
    .job_valid(src_job_valid),
    .job_take (src_job_take),
    .job_i420 (src_job_i420),
    .job_addr (src_job_addr),
    .job_off  (src_job_off),
    .job_nb   (src_job_nb),
    .job_cnt  (src_job_cnt),
    .job_rows (src_job_rows),
    .job_str  (src_job_str)
  );

  // ---------------------------------------------------------------- row requests
  wire                     src_rr_push;
  wire                     src_rr_in_ready;
  wire [         RR_W-1:0] src_rr_in_data;
  wire [FV_MEM_ADDR_W-1:0] src_ar_addr;
  wire [ FV_MEM_LEN_W-1:0] src_ar_len;
  wire [      FV_CH_W-1:0] src_ar_ch;
  wire [     FV_TAG_W-1:0] src_ar_tag;

  fv_src_req #(
    .ADDR_W(FV_MEM_ADDR_W),
    .BEAT_B(FV_MEM_BEAT_B),
    .LEN_W (FV_MEM_LEN_W),
    .STR_W (FV_STRIDE_W),
    .CH_W  (FV_CH_W),
    .TAG_W (FV_TAG_W),
    .SLOT_W(FV_SRC_SLOT_W),
    .RR_W  (RR_W)
  ) u_req (
    .clk      (clk),
    .rst_n    (rst_n),
    .job_valid(src_job_valid),
    .job_take (src_job_take),
    .busy     (src_rq_busy),
    .job_i420 (src_job_i420),
    .job_addr (src_job_addr),
    .job_off  (src_job_off),
    .job_nb   (src_job_nb),
    .job_cnt  (src_job_cnt),
    .job_rows (src_job_rows),
    .job_str  (src_job_str),
    .job_slot (src_slot_su),
    .job_ch   (src_ch_su),
    .job_tag  (src_tag_su),
    .ar_valid (src_mem_ar_valid),
    .ar_ready (src_mem_ar_ready),
    .ar_addr  (src_ar_addr),
    .ar_len   (src_ar_len),
    .ar_ch    (src_ar_ch),
    .ar_tag   (src_ar_tag),
    .rr_valid (src_rr_push),
    .rr_ready (src_rr_in_ready),
    .rr_data  (src_rr_in_data)
  );

  assign src_mem_ar_data = {FV_CLI_SRC, 1'b1, src_ar_tag, src_ar_ch, src_ar_len, src_ar_addr};

  // ---------------------------------------------------------------- row records
  wire            src_rr_out_valid;
  wire [RR_W-1:0] src_rr_out_data;
  wire            src_rr_pop;
  wire [     5:0] src_rr_level;

  fv_fifo_sync #(
    .WIDTH  (RR_W),
    .DEPTH  (32),
    .OUT_REG(1),
    .LEVEL_W(6)
  ) u_rr_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (src_rr_push),
    .in_ready (src_rr_in_ready),
    .in_data  (src_rr_in_data),
    .out_valid(src_rr_out_valid),
    .out_ready(src_rr_pop),
    .out_data (src_rr_out_data),
    .level    (src_rr_level)
  );

  // ---------------------------------------------------------------- assembly, slot RAM
  wire                     src_wr_en;
  wire [       RAM_AW-1:0] src_wr_addr;
  wire [     FV_BUF_W-1:0] src_wr_data;
  wire                     src_luma_valid;
  wire [              3:0] src_luma_row;
  wire                     src_mb_done;
  wire [FV_SRC_SLOT_W-1:0] src_mb_slot;

  fv_src_asm #(
    .BEAT_B(FV_MEM_BEAT_B),
    .SLOT_W(FV_SRC_SLOT_W),
    .RR_W  (RR_W),
    .RAM_AW(RAM_AW)
  ) u_asm (
    .clk       (clk),
    .rst_n     (rst_n),
    .r_valid   (mem_src_r_valid),
    .r_ready   (mem_src_r_ready),
    .r_data    (mem_src_r_data),
    .rr_valid  (src_rr_out_valid),
    .rr_data   (src_rr_out_data),
    .rr_pop    (src_rr_pop),
    .wr_en     (src_wr_en),
    .wr_addr   (src_wr_addr),
    .wr_data   (src_wr_data),
    .luma_valid(src_luma_valid),
    .luma_row  (src_luma_row),
    .mb_done   (src_mb_done),
    .mb_slot   (src_mb_slot)
  );

  fv_ram_1r1w #(
    .WIDTH (FV_BUF_W),
    .DEPTH (1 << RAM_AW),
    .ADDR_W(RAM_AW)
  ) u_slot_ram (
    .clk    (clk),
    .wr_en  (src_wr_en),
    .wr_addr(src_wr_addr),
    .wr_data(src_wr_data),
    .rd_en  (src_rfn_rd_en),
    .rd_addr({src_rfn_rd_slot, src_rfn_rd_addr}),
    .rd_data(src_rfn_rd_data)
  );

  // ---------------------------------------------------------------- subsampling and output
  wire [SUB_W-1:0] src_sub;
  wire             src_sub_in_ready;
  wire             src_sub_out_valid;
  wire [SUB_W-1:0] src_sub_out_data;
  wire [      3:0] src_sub_level;

  fv_src_sub #(
    .SUBPIX_W(FV_SUBMB_SUB_W)
  ) u_sub (
    .clk       (clk),
    .luma_valid(src_luma_valid),
    .luma_row  (src_luma_row),
    .luma_data (src_wr_data),
    .sub       (src_sub)
  );

  // The MB's last word is written in the cycle of mb_done; its subsampled pixels are complete
  // since its luma row 15, at least eight writes earlier.
  fv_fifo_sync #(
    .WIDTH  (SUB_W),
    .DEPTH  (FV_SRC_SLOTS),
    .OUT_REG(1),
    .LEVEL_W(4)
  ) u_sub_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (src_mb_done),
    .in_ready (src_sub_in_ready),
    .in_data  (src_sub),
    .out_valid(src_sub_out_valid),
    .out_ready(src_ime_mb_valid && src_ime_mb_ready),
    .out_data (src_sub_out_data),
    .level    (src_sub_level)
  );

  assign src_ime_mb_valid = src_sub_out_valid;
  assign src_ime_mb_data  = {src_sub_out_data, src_hdr_out_data};

  wire src_unused = &{
    1'b0,
    src_ftb_s0,
    sch_ftab_vld,
    mem_src_r_last,
    mem_src_r_resp,
    src_rfn_rel_slot,
    src_hdr_out_valid,
    src_hdr_level,
    src_rr_level,
    src_sub_in_ready,
    src_sub_level,
    src_mb_slot
  };

endmodule
