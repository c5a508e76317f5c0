// fv_sch_dma: descriptor fetch, descriptor buffer and status write-back of the command
// processor, on the memory-port client desc (doc/interfaces.rst, memory-port client interface).
// Function: each channel holds at most one descriptor in hardware: the one at CH_DESC_TAIL.
//   When a channel is enabled, its buffer slot is empty and TAIL differs from HEAD, the fetch
//   arbiter (real-time channels first, round-robin inside a class) issues one 128-byte read of
//   descriptor TAIL; the beats are written into the descriptor buffer (fv_ram_1r1w, one slot
//   of FV_DSC_BYTES per channel) and the slot becomes full; the deadline word is captured for
//   the scheduler. Up to four descriptor reads are outstanding (returned in order). A frame's
//   completion record (dma_st_*) is written as the 32-byte status area of descriptor TAIL; on
//   its write response TAIL advances, the slot empties, CH_STATUS.LAST_* and CH_DL_MISS update
//   and the FRAME_DONE or FRAME_ERR and DESC_EMPTY causes are raised (dma_ev_*).
//   dma_fetch_open marks the channels whose tail read is needed or in flight.
// Latency: slot empty to read request 2 cycles; last read beat to slot full 1 cycle; status
//   record to AW request 1 cycle; write response to TAIL 1 cycle, causes 1 cycle later.
// Handshakes: memory-port streams and the status record stream are valid/ready with
//   registered valid and payload; r_ready is always high (the buffer takes every beat).
module fv_sch_dma #(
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
  sch_reg_en,
  sch_reg_soft_rst,
  sch_reg_ch_en,
  sch_reg_class,
  sch_reg_desc_base,
  sch_reg_desc_size,
  sch_reg_desc_size_wr,
  sch_reg_desc_head,
  dma_slot_clr,
  desc_mem_ar_valid,
  desc_mem_ar_ready,
  desc_mem_ar_data,
  mem_desc_r_valid,
  mem_desc_r_ready,
  mem_desc_r_data,
  mem_desc_r_last,
  mem_desc_r_resp,
  desc_mem_aw_valid,
  desc_mem_aw_ready,
  desc_mem_aw_data,
  desc_mem_w_valid,
  desc_mem_w_ready,
  desc_mem_w_data,
  desc_mem_w_strb,
  desc_mem_w_last,
  mem_desc_b_valid,
  mem_desc_b_resp,
  dma_slot_full,
  dma_slot_err,
  dma_slot_resp,
  dma_slot_dl,
  dma_rd_en,
  dma_rd_ch,
  dma_rd_beat,
  dma_rd_data,
  dma_st_valid,
  dma_st_ready,
  dma_st_data,
  dma_st_pend,
  dma_fetch_open,
  sch_stat_tail,
  sch_stat_desc_empty,
  sch_stat_last_status,
  sch_stat_last_desc,
  sch_stat_dl_miss,
  dma_idle,
  dma_ev_valid,
  dma_ev_ch,
  dma_ev_cause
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
  `include "fv_fmt.vh"

  // Completion record layout (fv_sch_ret and fv_sch_start build it)
  localparam integer ST_CH_LSB = 0;
  localparam integer ST_CODE_LSB = ST_CH_LSB + FV_CH_W;  // FV_ST_*
  localparam integer ST_CLI_LSB = ST_CODE_LSB + 8;  // bus error client
  localparam integer ST_RESP_LSB = ST_CLI_LSB + 4;  // bus error response
  localparam integer ST_WR_LSB = ST_RESP_LSB + 2;  // bus error on a write
  localparam integer ST_EADDR_LSB = ST_WR_LSB + 1;  // bus error address
  localparam integer ST_BYTES_LSB = ST_EADDR_LSB + FV_MEM_ADDR_W;  // BYTE_COUNT
  localparam integer ST_SLICES_LSB = ST_BYTES_LSB + 32;  // SLICES
  localparam integer ST_TSTART_LSB = ST_SLICES_LSB + 16;  // T_START
  localparam integer ST_TEND_LSB = ST_TSTART_LSB + 32;  // T_END
  localparam integer ST_REND_LSB = ST_TEND_LSB + 32;  // RING_END
  localparam integer ST_LATE_LSB = ST_REND_LSB + FV_RING_W;  // real-time deadline missed
  localparam integer ST_W = ST_LATE_LSB + 1;

  localparam integer BEAT_B = FV_MEM_BEAT_B;  // bytes per beat (16 / 8)
  localparam integer DSC_BEATS = FV_DSC_BYTES / BEAT_B;  // beats per descriptor
  localparam integer DSC_BW = $clog2(DSC_BEATS);
  localparam integer ST_BEATS = FV_DSC_STATUS_BYTES / BEAT_B;  // status burst beats
  localparam integer ST_BW = $clog2(ST_BEATS);
  localparam [FV_MEM_ADDR_W-1:0] ST_OFS = {
    {(FV_MEM_ADDR_W - 32) {1'b0}}, FV_DSC_STATUS_OFS
  };  // status area offset
  localparam integer RAM_DEPTH = NUM_CH * DSC_BEATS;
  localparam integer RAM_AW = (NUM_CH > 1) ? FV_CH_W + DSC_BW : DSC_BW;  // clog2(RAM_DEPTH)
  localparam integer NA = (NUM_CH < 2) ? 2 : NUM_CH;  // arbiter width
  localparam integer RQ_DEPTH = 4;  // descriptor reads open
  localparam integer DL_BEAT = FV_DSC_DEADLINE_OFS / BEAT_B;  // beat holding DEADLINE
  localparam integer DL_WORD = (FV_DSC_DEADLINE_OFS % BEAT_B) / 4;
  localparam [1:0] WS_IDLE = 2'd0;  // status write states
  localparam [1:0] WS_AW = 2'd1;
  localparam [1:0] WS_W = 2'd2;
  localparam [1:0] WS_B = 2'd3;

  // Clock and reset
  input wire clk;  // core clock
  input wire rst_n;  // core reset, active low
  // Register copies
  input wire sch_reg_en;  // CTRL.EN
  input wire sch_reg_soft_rst;  // CTRL.SOFT_RST pending
  input wire [NUM_CH-1:0] sch_reg_ch_en;  // CH_CTRL.EN
  input wire [NUM_CH-1:0] sch_reg_class;  // CH_CLASS.CLASS
  input wire [NUM_CH*FV_MEM_ADDR_W-1:0] sch_reg_desc_base;  // descriptor ring base
  input wire [NUM_CH*16-1:0] sch_reg_desc_size;  // CH_DESC_SIZE.ENTRIES
  input wire [NUM_CH-1:0] sch_reg_desc_size_wr;  // pulse: size written
  input wire [NUM_CH*16-1:0] sch_reg_desc_head;  // CH_DESC_HEAD
  input wire [NUM_CH-1:0] dma_slot_clr;  // level: drop a slot no frame uses
  // Memory port, client desc: read
  output wire desc_mem_ar_valid;  // read request
  input wire desc_mem_ar_ready;
  output wire [FV_MRQ_W-1:0] desc_mem_ar_data;
  input wire mem_desc_r_valid;  // read data beat
  output wire mem_desc_r_ready;
  input wire [FV_MEM_DATA_W-1:0] mem_desc_r_data;
  input wire mem_desc_r_last;
  input wire [FV_MRSP_W-1:0] mem_desc_r_resp;
  // Memory port, client desc: write
  output wire desc_mem_aw_valid;  // write request
  input wire desc_mem_aw_ready;
  output wire [FV_MRQ_W-1:0] desc_mem_aw_data;
  output wire desc_mem_w_valid;  // write data beat
  input wire desc_mem_w_ready;
  output wire [FV_MEM_DATA_W-1:0] desc_mem_w_data;
  output wire [FV_MEM_STRB_W-1:0] desc_mem_w_strb;
  output wire desc_mem_w_last;
  input wire mem_desc_b_valid;  // write response
  input wire [FV_MRSP_W-1:0] mem_desc_b_resp;
  // Descriptor slots (to the arbiter and the frame start engine)
  output wire [NUM_CH-1:0] dma_slot_full;  // slot holds descriptor TAIL
  output wire [NUM_CH-1:0] dma_slot_err;  // its read had a bus error
  output wire [NUM_CH*FV_MRSP_W-1:0] dma_slot_resp;  // the error response
  output wire [NUM_CH*32-1:0] dma_slot_dl;  // its DEADLINE word
  input wire dma_rd_en;  // buffer read strobe
  input wire [FV_CH_W-1:0] dma_rd_ch;  // slot
  input wire [DSC_BW-1:0] dma_rd_beat;  // beat in the slot
  output wire [FV_MEM_DATA_W-1:0] dma_rd_data;  // beat, one cycle later
  // Completion records (status write-back requests)
  input wire dma_st_valid;
  output wire dma_st_ready;
  input wire [ST_W-1:0] dma_st_data;
  output wire [NUM_CH-1:0] dma_st_pend;  // status queued or in flight
  output wire [NUM_CH-1:0] dma_fetch_open;  // doorbell seen: tail read needed or in flight
  // Core-domain register values
  output wire [NUM_CH*16-1:0] sch_stat_tail;  // CH_DESC_TAIL
  output wire [NUM_CH-1:0] sch_stat_desc_empty;  // TAIL equals HEAD
  output wire [NUM_CH*8-1:0] sch_stat_last_status;  // CH_STATUS.LAST_STATUS
  output wire [NUM_CH*16-1:0] sch_stat_last_desc;  // CH_STATUS.LAST_DESC
  output wire [NUM_CH*16-1:0] sch_stat_dl_miss;  // CH_DL_MISS
  output wire dma_idle;  // no read or write open
  // Interrupt causes
  output wire dma_ev_valid;  // causes of one channel
  output wire [FV_CH_W-1:0] dma_ev_ch;
  output wire [5:0] dma_ev_cause;

  generate
    if (ST_BEATS < 2) begin : g_bad_cfg
      $error("fv_sch_dma: the status area must take at least two beats");
      fv_sch_dma_illegal_parameter u_stop ();
    end
  endgenerate

  // ---- Per-channel state -------------------------------------------------------------------
  reg [NUM_CH-1:0] dma_full_q;  // slot holds descriptor TAIL
  reg [NUM_CH-1:0] dma_pend_q;  // read of descriptor TAIL requested, not returned
  reg [NUM_CH-1:0] dma_err_q;  // slot read returned an error response
  reg [NUM_CH*2-1:0] dma_resp_q;  // that response
  reg [NUM_CH*32-1:0] dma_dl_q;  // DEADLINE word of the slot
  reg [NUM_CH*16-1:0] dma_tail_q;  // CH_DESC_TAIL
  reg [NUM_CH*8-1:0] dma_lst_q;  // LAST_STATUS
  reg [NUM_CH*16-1:0] dma_lsd_q;  // LAST_DESC
  reg [NUM_CH*16-1:0] dma_miss_q;  // CH_DL_MISS
  reg [NUM_CH-1:0] dma_stp_q;  // status queued or in flight
  reg [NUM_CH-1:0] dma_en_d_q;  // CH_CTRL.EN of the previous cycle
  // Array views of the flattened vectors (element e of V_v is V[e * W +: W]): a variable
  // index selects an element without index arithmetic.
  wire [FV_MEM_ADDR_W-1:0] sch_reg_desc_base_v[0:NUM_CH-1];
  wire [16-1:0] dma_tail_q_v[0:NUM_CH-1];
  wire [16-1:0] sch_reg_desc_size_v[0:NUM_CH-1];
  wire [16-1:0] sch_reg_desc_head_v[0:NUM_CH-1];
  genvar gv;
  generate
    for (gv = 0; gv < NUM_CH; gv = gv + 1) begin : g_view0
      assign sch_reg_desc_base_v[gv] = sch_reg_desc_base[gv*FV_MEM_ADDR_W +: FV_MEM_ADDR_W];
      assign dma_tail_q_v[gv]        = dma_tail_q[gv*16 +: 16];
      assign sch_reg_desc_size_v[gv] = sch_reg_desc_size[gv*16 +: 16];
      assign sch_reg_desc_head_v[gv] = sch_reg_desc_head[gv*16 +: 16];
    end
  endgenerate

  // ---- Fetch arbitration -------------------------------------------------------------------
  wire    [  NUM_CH-1:0] fch_need;  // channel needs its tail descriptor
  wire    [  NUM_CH-1:0] fch_rt_need;  // the real-time ones
  wire    [      NA-1:0] fch_req;  // arbiter requests
  wire    [      NA-1:0] fch_gnt;  // arbiter grant
  wire                   fch_take;  // a request is latched into the AR register
  reg                    ar_valid_q;  // AR register
  reg     [FV_MRQ_W-1:0] ar_data_q;
  reg     [ FV_CH_W-1:0] fch_ch;  // granted channel (encoded)
  wire                   rq_in_ready;  // open-read FIFO has room
  wire                   rq_out_valid;  // oldest open read
  wire    [ FV_CH_W-1:0] rq_out_ch;  // its channel
  wire    [         2:0] rq_level;  // open reads
  reg     [  DSC_BW-1:0] rd_beat_q;  // beat counter of the returning burst
  reg                    rd_err_q;  // error seen on an earlier beat of the burst
  reg     [         1:0] rd_resp_q;
  wire                   rd_beat;  // a read beat is taken
  wire                   rd_bad;  // this beat carries an error response
  integer                i1;  // loop index of one always block
  integer                i8;  // loop index of one always block
  integer                i9;  // loop index of one always block

  genvar gc;
  generate
    for (gc = 0; gc < NUM_CH; gc = gc + 1) begin : g_need
      assign fch_need[gc] = sch_reg_en && !sch_reg_soft_rst && sch_reg_ch_en[gc] &&
                            !dma_full_q[gc] && !dma_pend_q[gc] && !dma_stp_q[gc] &&
                            (dma_tail_q[gc*16 +: 16] != sch_reg_desc_head[gc*16 +: 16]);
      assign fch_rt_need[gc] = fch_need[gc] && sch_reg_class[gc];
    end
    if (NA > NUM_CH) begin : g_pad
      assign fch_req = {
        {(NA - NUM_CH) {1'b0}}, ((fch_rt_need != {NUM_CH{1'b0}}) ? fch_rt_need : fch_need)
      };
    end else begin : g_nopad
      assign fch_req = (fch_rt_need != {NUM_CH{1'b0}}) ? fch_rt_need : fch_need;
    end
  endgenerate

  fv_arb_rr #(
    .N(NA)
  ) u_fetch_arb (
    .clk     (clk),
    .rst_n   (rst_n),
    .arb_req (fch_req),
    .arb_gnt (fch_gnt),
    .arb_take(fch_take),
    .arb_lock(1'b0)
  );

  always @(*) begin
    fch_ch = {FV_CH_W{1'b0}};
    for (i1 = 0; i1 < NUM_CH; i1 = i1 + 1) begin
      if (fch_gnt[i1]) begin
        fch_ch = i1[FV_CH_W-1:0];
      end
    end
  end

  assign fch_take = !ar_valid_q && rq_in_ready && (fch_gnt != {NA{1'b0}});

  // AR register: address = base + 128 * TAIL, one burst of DSC_BEATS beats.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
    end else if (fch_take) begin
      ar_valid_q <= 1'b1;
    end else if (desc_mem_ar_ready) begin
      ar_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (fch_take) begin
      ar_data_q <= {FV_MRQ_W{1'b0}};
      ar_data_q[FV_MRQ_ADDR_LSB +: FV_MRQ_ADDR_W] <=
          sch_reg_desc_base_v[fch_ch] +
          {{(FV_MEM_ADDR_W - 16 - FV_DSC_LOG2) {1'b0}}, dma_tail_q_v[fch_ch],
           {FV_DSC_LOG2{1'b0}}};
      ar_data_q[FV_MRQ_LEN_LSB +: FV_MRQ_LEN_W] <= DSC_BEATS[FV_MRQ_LEN_W-1:0] - 1'b1;
      ar_data_q[FV_MRQ_CH_LSB +: FV_MRQ_CH_W] <= fch_ch;
      ar_data_q[FV_MRQ_CLI_LSB +: FV_MRQ_CLI_W] <= FV_CLI_DESC;
    end
  end

  assign desc_mem_ar_valid = ar_valid_q;
  assign desc_mem_ar_data  = ar_data_q;

  // Channels of the open reads, in request order (reads return in order per client).
  fv_fifo_sync #(
    .WIDTH  (FV_CH_W),
    .DEPTH  (RQ_DEPTH),
    .OUT_REG(0),
    .LEVEL_W(3)
  ) u_rd_order (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (fch_take),
    .in_ready (rq_in_ready),
    .in_data  (fch_ch),
    .out_valid(rq_out_valid),
    .out_ready(rd_beat && mem_desc_r_last),
    .out_data (rq_out_ch),
    .level    (rq_level)
  );

  // ---- Read data into the descriptor buffer ------------------------------------------------
  assign mem_desc_r_ready = 1'b1;
  assign rd_beat = mem_desc_r_valid;
  assign rd_bad = (mem_desc_r_resp == FV_MRSP_SLVERR) || (mem_desc_r_resp == FV_MRSP_DECERR);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_beat_q <= {DSC_BW{1'b0}};
      rd_err_q  <= 1'b0;
      rd_resp_q <= 2'd0;
    end else if (rd_beat) begin
      rd_beat_q <= mem_desc_r_last ? {DSC_BW{1'b0}} : rd_beat_q + 1'b1;
      rd_err_q  <= mem_desc_r_last ? 1'b0 : (rd_err_q || rd_bad);
      if (rd_bad && !rd_err_q) begin
        rd_resp_q <= mem_desc_r_resp;
      end
    end
  end

  // Slot c, beat b at {c, b}; with one channel the channel bit is dropped.
  wire [FV_CH_W+DSC_BW-1:0] ram_wa = {rq_out_ch, rd_beat_q};
  wire [FV_CH_W+DSC_BW-1:0] ram_ra = {dma_rd_ch, dma_rd_beat};

  fv_ram_1r1w #(
    .WIDTH (FV_MEM_DATA_W),
    .DEPTH (RAM_DEPTH),
    .ADDR_W(RAM_AW)
  ) u_dsc_buf (
    .clk    (clk),
    .wr_en  (rd_beat),
    .wr_addr(ram_wa[RAM_AW-1:0]),
    .wr_data(mem_desc_r_data),
    .rd_en  (dma_rd_en),
    .rd_addr(ram_ra[RAM_AW-1:0]),
    .rd_data(dma_rd_data)
  );

  // ---- Status write-back -------------------------------------------------------------------
  wire st_out_valid;  // oldest completion record
  wire [ST_W-1:0] st_out;
  wire [3:0] st_level;  // records queued
  reg [1:0] ws_state_q;  // WS_*
  reg [ST_BW-1:0] ws_beat_q;  // status beat being sent
  reg [FV_MRQ_W-1:0] aw_data_q;
  reg [255:0] ws_area;  // the 32-byte status area
  wire [FV_MEM_DATA_W-1:0] ws_wdata;  // beat ws_beat_q of it
  wire [FV_MEM_DATA_W-1:0] ws_beat_v[0:ST_BEATS-1];  // beats of the status area
  wire [FV_CH_W-1:0] ws_ch;  // channel of the record being written
  wire ws_done;  // write response of the status burst
  wire ws_ok;  // record status OK or SKIPPED_LATE
  wire ws_err;  // record status is an error other than ABORTED
  wire [7:0] ws_code;
  wire [15:0] ws_tail;  // TAIL of the channel being written
  wire [15:0] ws_tail_nx;  // TAIL + 1 modulo the ring size

  fv_fifo_sync #(
    .WIDTH  (ST_W),
    .DEPTH  (8),
    .OUT_REG(0),
    .LEVEL_W(4)
  ) u_st_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (dma_st_valid),
    .in_ready (dma_st_ready),
    .in_data  (dma_st_data),
    .out_valid(st_out_valid),
    .out_ready(ws_done),
    .out_data (st_out),
    .level    (st_level)
  );

  assign ws_ch      = st_out[ST_CH_LSB +: FV_CH_W];
  assign ws_code    = st_out[ST_CODE_LSB +: 8];
  assign ws_tail    = dma_tail_q_v[ws_ch];
  assign ws_tail_nx = ((ws_tail + 16'd1) >= sch_reg_desc_size_v[ws_ch]) ? 16'd0 : ws_tail + 16'd1;
  assign ws_done    = (ws_state_q == WS_B) && mem_desc_b_valid;
  assign ws_ok      = (ws_code == FV_ST_OK) || (ws_code == FV_ST_SKIPPED_LATE);
  assign ws_err     = !ws_ok && (ws_code != FV_ST_ABORTED);

  // Status area words (doc/formats.rst, status area)
  always @(*) begin
    ws_area                         = 256'd0;
    ws_area[FV_DSC_CODE_LSB +: 8]   = ws_code;
    ws_area[FV_DSC_CLIENT_LSB +: 4] = st_out[ST_CLI_LSB +: 4];
    ws_area[FV_DSC_RESP_LSB +: 2]   = st_out[ST_RESP_LSB +: 2];
    ws_area[FV_DSC_WRITE_BIT]       = st_out[ST_WR_LSB];
    ws_area[FV_DSC_ERR_HI_LSB +: 8] = st_out[ST_EADDR_LSB + 32 +: 8];
    ws_area[FV_DSC_DONE_BIT]        = 1'b1;
    ws_area[32 +: 32]               = st_out[ST_EADDR_LSB +: 32];
    ws_area[64 +: 32]               = st_out[ST_BYTES_LSB +: 32];
    ws_area[96 +: 16]               = st_out[ST_SLICES_LSB +: 16];
    ws_area[112 +: 16]              = ws_tail;
    ws_area[128 +: 32]              = st_out[ST_TSTART_LSB +: 32];
    ws_area[160 +: 32]              = st_out[ST_TEND_LSB +: 32];
    ws_area[192 +: FV_RING_W]       = st_out[ST_REND_LSB +: FV_RING_W];
  end

  generate
    for (gc = 0; gc < ST_BEATS; gc = gc + 1) begin : g_beat
      assign ws_beat_v[gc] = ws_area[gc*FV_MEM_DATA_W +: FV_MEM_DATA_W];
    end
  endgenerate
  assign ws_wdata = ws_beat_v[ws_beat_q];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ws_state_q <= WS_IDLE;
      ws_beat_q  <= {ST_BW{1'b0}};
    end else begin
      case (ws_state_q)
        WS_IDLE: begin
          if (st_out_valid) begin
            ws_state_q <= WS_AW;
          end
        end
        WS_AW: begin
          if (desc_mem_aw_ready) begin
            ws_state_q <= WS_W;
            ws_beat_q  <= {ST_BW{1'b0}};
          end
        end
        WS_W: begin
          if (desc_mem_w_ready) begin
            ws_beat_q <= ws_beat_q + 1'b1;
            if (ws_beat_q == ST_BEATS[ST_BW-1:0] - 1'b1) begin
              ws_state_q <= WS_B;
            end
          end
        end
        default: begin
          if (mem_desc_b_valid) begin
            ws_state_q <= WS_IDLE;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if ((ws_state_q == WS_IDLE) && st_out_valid) begin
      aw_data_q <= {FV_MRQ_W{1'b0}};
      aw_data_q[FV_MRQ_ADDR_LSB +: FV_MRQ_ADDR_W] <=
          sch_reg_desc_base_v[ws_ch] +
          {{(FV_MEM_ADDR_W - 16 - FV_DSC_LOG2) {1'b0}}, ws_tail, {FV_DSC_LOG2{1'b0}}} +
          ST_OFS;
      aw_data_q[FV_MRQ_LEN_LSB +: FV_MRQ_LEN_W] <= ST_BEATS[FV_MRQ_LEN_W-1:0] - 1'b1;
      aw_data_q[FV_MRQ_CH_LSB +: FV_MRQ_CH_W] <= ws_ch;
      aw_data_q[FV_MRQ_CLI_LSB +: FV_MRQ_CLI_W] <= FV_CLI_DESC;
    end
  end

  assign desc_mem_aw_valid = (ws_state_q == WS_AW);
  assign desc_mem_aw_data  = aw_data_q;
  assign desc_mem_w_valid  = (ws_state_q == WS_W);
  assign desc_mem_w_data   = ws_wdata;
  assign desc_mem_w_strb   = {FV_MEM_STRB_W{1'b1}};
  assign desc_mem_w_last   = (ws_beat_q == ST_BEATS[ST_BW-1:0] - 1'b1);

  // ---- Per-channel registers ---------------------------------------------------------------
  // Next state of the per-channel registers (slot, tail, last status, deadline misses)
  reg [   NUM_CH-1:0] dma_full_q_nx;
  reg [   NUM_CH-1:0] dma_pend_q_nx;
  reg [   NUM_CH-1:0] dma_err_q_nx;
  reg [ NUM_CH*2-1:0] dma_resp_q_nx;
  reg [NUM_CH*16-1:0] dma_tail_q_nx;
  reg [ NUM_CH*8-1:0] dma_lst_q_nx;
  reg [NUM_CH*16-1:0] dma_lsd_q_nx;
  reg [NUM_CH*16-1:0] dma_miss_q_nx;
  reg [   NUM_CH-1:0] dma_stp_q_nx;
  reg [   NUM_CH-1:0] dma_en_d_q_nx;
  always @(*) begin
    dma_full_q_nx = dma_full_q;
    dma_pend_q_nx = dma_pend_q;
    dma_err_q_nx  = dma_err_q;
    dma_resp_q_nx = dma_resp_q;
    dma_tail_q_nx = dma_tail_q;
    dma_lst_q_nx  = dma_lst_q;
    dma_lsd_q_nx  = dma_lsd_q;
    dma_miss_q_nx = dma_miss_q;
    dma_stp_q_nx  = dma_stp_q;
    dma_en_d_q_nx = dma_en_d_q;
    dma_en_d_q_nx = sch_reg_ch_en;
    for (i8 = 0; i8 < NUM_CH; i8 = i8 + 1) begin
      if (fch_take && (fch_ch == i8[FV_CH_W-1:0])) begin
        dma_pend_q_nx[i8] = 1'b1;
      end
      if (rd_beat && mem_desc_r_last && (rq_out_ch == i8[FV_CH_W-1:0])) begin
        dma_pend_q_nx[i8]        = 1'b0;
        dma_full_q_nx[i8]        = 1'b1;
        dma_err_q_nx[i8]         = rd_err_q || rd_bad;
        dma_resp_q_nx[i8*2 +: 2] = rd_err_q ? rd_resp_q : mem_desc_r_resp;
      end
      if (dma_st_valid && dma_st_ready && (dma_st_data[ST_CH_LSB +: FV_CH_W] ==
                                           i8[FV_CH_W-1:0])) begin
        dma_stp_q_nx[i8] = 1'b1;
      end
      if (ws_done && (ws_ch == i8[FV_CH_W-1:0])) begin
        dma_stp_q_nx[i8]           = 1'b0;
        dma_full_q_nx[i8]          = 1'b0;
        dma_tail_q_nx[i8*16 +: 16] = ws_tail_nx;
        dma_lst_q_nx[i8*8 +: 8]    = ws_code;
        dma_lsd_q_nx[i8*16 +: 16]  = ws_tail;
        if (st_out[ST_LATE_LSB] && (dma_miss_q[i8*16 +: 16] != 16'hFFFF)) begin
          dma_miss_q_nx[i8*16 +: 16] = dma_miss_q[i8*16 +: 16] + 16'd1;
        end
      end
      if (sch_reg_desc_size_wr[i8]) begin
        dma_tail_q_nx[i8*16 +: 16] = 16'd0;
      end
      if (dma_slot_clr[i8] && !dma_pend_q[i8]) begin
        dma_full_q_nx[i8] = 1'b0;
      end
      if (sch_reg_ch_en[i8] && !dma_en_d_q[i8]) begin
        dma_miss_q_nx[i8*16 +: 16] = 16'd0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_full_q <= {NUM_CH{1'b0}};
      dma_pend_q <= {NUM_CH{1'b0}};
      dma_err_q  <= {NUM_CH{1'b0}};
      dma_resp_q <= {(NUM_CH * 2) {1'b0}};
      dma_tail_q <= {(NUM_CH * 16) {1'b0}};
      dma_lst_q  <= {(NUM_CH * 8) {1'b0}};
      dma_lsd_q  <= {(NUM_CH * 16) {1'b0}};
      dma_miss_q <= {(NUM_CH * 16) {1'b0}};
      dma_stp_q  <= {NUM_CH{1'b0}};
      dma_en_d_q <= {NUM_CH{1'b0}};
    end else begin
      dma_full_q <= dma_full_q_nx;
      dma_pend_q <= dma_pend_q_nx;
      dma_err_q  <= dma_err_q_nx;
      dma_resp_q <= dma_resp_q_nx;
      dma_tail_q <= dma_tail_q_nx;
      dma_lst_q  <= dma_lst_q_nx;
      dma_lsd_q  <= dma_lsd_q_nx;
      dma_miss_q <= dma_miss_q_nx;
      dma_stp_q  <= dma_stp_q_nx;
      dma_en_d_q <= dma_en_d_q_nx;
    end
  end

  // Fetch open per channel (registered): the tail descriptor is needed or its read is in
  // flight, so a descriptor will arrive in the slot without further doorbells.
  reg [NUM_CH-1:0] dma_fopen_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_fopen_q <= {NUM_CH{1'b0}};
    end else begin
      dma_fopen_q <= fch_need | dma_pend_q;
    end
  end

  // DEADLINE word capture (datapath register, written with the beat that holds it)
  always @(posedge clk) begin
    if (rd_beat && (rd_beat_q == DL_BEAT[DSC_BW-1:0])) begin
      for (i9 = 0; i9 < NUM_CH; i9 = i9 + 1) begin
        if (rq_out_ch == i9[FV_CH_W-1:0]) begin
          dma_dl_q[i9*32 +: 32] <= mem_desc_r_data[DL_WORD*32 +: 32];
        end
      end
    end
  end

  // ---- Causes: FRAME_DONE / FRAME_ERR and DESC_EMPTY, one cycle after TAIL moved -----------
  reg               ev_valid_q;
  reg [FV_CH_W-1:0] ev_ch_q;
  reg [        5:0] ev_cause_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_valid_q <= 1'b0;
      ev_ch_q    <= {FV_CH_W{1'b0}};
      ev_cause_q <= 6'd0;
    end else begin
      ev_valid_q <= ws_done;
      if (ws_done) begin
        ev_ch_q    <= ws_ch;
        ev_cause_q <= {(ws_tail_nx == sch_reg_desc_head_v[ws_ch]), 2'b00, ws_err, ws_ok, 1'b0};
      end
    end
  end

  assign dma_ev_valid = ev_valid_q;
  assign dma_ev_ch    = ev_ch_q;
  assign dma_ev_cause = ev_cause_q;

  // ---- Outputs -----------------------------------------------------------------------------
  generate
    for (gc = 0; gc < NUM_CH; gc = gc + 1) begin : g_out
      assign sch_stat_desc_empty[gc] = (dma_tail_q[gc*16 +: 16] == sch_reg_desc_head[gc*16 +: 16]);
    end
  endgenerate

  assign dma_slot_full = dma_full_q;
  assign dma_slot_err = dma_err_q;
  assign dma_slot_resp = dma_resp_q;
  assign dma_slot_dl = dma_dl_q;
  assign dma_st_pend = dma_stp_q;
  assign dma_fetch_open = dma_fopen_q;
  assign sch_stat_tail = dma_tail_q;
  assign sch_stat_last_status = dma_lst_q;
  assign sch_stat_last_desc = dma_lsd_q;
  assign sch_stat_dl_miss = dma_miss_q;
  assign dma_idle = !ar_valid_q && !rq_out_valid && (ws_state_q == WS_IDLE) && !st_out_valid;

  wire dma_unused = ^{mem_desc_b_resp, rq_level, st_level, ram_wa, ram_ra};

endmodule
