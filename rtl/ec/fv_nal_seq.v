// fv_nal_seq: slice sequencer of the NAL packer: row queues, channel choice, ring-space
//   admission, slice order, row join control, slot release.
// Function: row-done records (vlc_nal_row) are stored by channel and staging slot; each
//   channel's rows are packed in slot order (the dispatch order, so raster order per slice).
//   A channel whose next row starts a slice is chosen round-robin and admitted when its ring
//   has room for the slice's byte bound (doc/ec.rst, NAL packer: admission), so a slice once
//   started never waits for ring space and a full ring holds only its own channel. A started
//   slice: SPS and PPS (frame's first slice, FTB HDR), slice header (fv_nal_hdr), per row a
//   join job (fv_nal_join) with ue(pend + LEAD) and se(ROW_QP - qp_prev), all-skipped rows
//   added to pend, then the slice-end job; the sequencer waits for the slice-done report.
//   Rows of aborted frames (or overflowed rows) are discarded; a slice with one is dropped.
//   After a drop the channel's next queued row is served before the channel choice.
// Latency: a row record to its choice 1 cycle, to admission 9 cycles; per row 4 cycles of
//   record read and job issue.
// Handshakes: vlc_nal_row is always ready; valid/ready on jobs, header requests, ring slice
//   start, direct slice-done request; events: slot free, ring stall, slice done (sd_done).
module fv_nal_seq #(
  parameter integer NUM_CH           = 8,     // channels
  parameter integer MAX_WIDTH        = 4096,  // coded width limit, luma pixels
  parameter integer MAX_HEIGHT       = 2304,  // coded height limit, luma pixels
  parameter integer AXI_DATA_W       = 128,   // AXI data width, bits
  parameter integer AXI_ADDR_W       = 40,    // AXI address width, bits
  parameter integer FRAMES_IN_FLIGHT = 4      // frame tags
) (
  clk,
  rst_n,
  sch_ftab,
  sch_abort,
  sch_reg_ch_en,
  sch_reg_stg_cnt,
  sch_reg_bs_base,
  sch_reg_bs_size,
  sch_reg_bs_rd_ptr,
  sch_reg_bs_size_wr,
  vlc_nal_row_valid,
  vlc_nal_row_ready,
  vlc_nal_row_data,
  jb_valid,
  jb_ready,
  jb_end,
  jb_addr,
  jb_body,
  jb_nbits,
  jb_carr,
  jb_qpdp,
  jb_pcmn,
  jb_lead_on,
  jb_lead_v,
  jb_dqp,
  jb_ch,
  jb_tag,
  jn_free_valid,
  jn_err_valid,
  hdr_rq_valid,
  hdr_rq_ready,
  hdr_rq_kind,
  hdr_rq_level,
  hdr_rq_wm1,
  hdr_rq_hm1,
  hdr_rq_cropw,
  hdr_rq_croph,
  hdr_rq_cqpo,
  hdr_rq_first_mb,
  hdr_rq_ftype,
  hdr_rq_idr,
  hdr_rq_fnum,
  hdr_rq_idr_id,
  hdr_rq_poc,
  hdr_rq_qp,
  hdr_rq_didc,
  hdr_rq_alpha,
  hdr_rq_beta,
  hdr_idle,
  ph_hdr,
  ring_st_valid,
  ring_st_ready,
  ring_st_ch,
  ring_st_ftag,
  ring_st_base,
  ring_st_size,
  ring_drop,
  sl_ch,
  sl_tag,
  sl_ofs,
  sl_k,
  sl_stab,
  sl_stabn,
  sl_didx,
  sl_qp,
  sl_sps,
  sl_last,
  sl_rlast,
  sl_fmb,
  sl_mbs,
  ring_st_sps,
  dr_valid,
  dr_ready,
  dr_ch,
  dr_tag,
  dr_wptr,
  sd_done_valid,
  sd_done_wptr,
  sd_done_drop,
  nal_sch_free_valid,
  nal_sch_free_ch,
  nal_sch_free_slot,
  nal_sch_stall_valid,
  nal_sch_stall_ch
);

  /* verilator lint_off UNUSEDPARAM */  // waiver: the include scheme maps every CFG_* name
  localparam integer CFG_NUM_CH = NUM_CH;
  localparam integer CFG_MAX_WIDTH = MAX_WIDTH;
  localparam integer CFG_MAX_HEIGHT = MAX_HEIGHT;
  localparam integer CFG_P_SR_X = 16;
  localparam integer CFG_P_SR_Y = 8;
  localparam integer CFG_B_SR_X = 8;
  localparam integer CFG_B_SR_Y = 4;
  localparam integer CFG_IME_CAND = 4;
  localparam integer CFG_RFC_BANKS = 4;
  localparam integer CFG_BELT_BYTES = 8192;
  localparam integer CFG_P_BELT_ROWS = 64;
  localparam integer CFG_P_BELT_COLS = 64;
  localparam integer CFG_B_BELT_ROWS = 32;
  localparam integer CFG_B_BELT_COLS = 64;
  localparam integer CFG_GROUP_ROWS = 4;
  localparam integer CFG_GROUP_SKEW = 2;
  localparam integer CFG_ROWS_IN_TURN = 0;
  localparam integer CFG_AXI_DATA_W = AXI_DATA_W;
  localparam integer CFG_AXI_ADDR_W = AXI_ADDR_W;
  localparam integer CFG_AXI_ID_W = 4;
  localparam integer CFG_MAX_RD_OUT = 4;
  localparam integer CFG_MAX_WR_OUT = 4;
  localparam integer CFG_FRAMES_IN_FLIGHT = FRAMES_IN_FLIGHT;
  /* verilator lint_on UNUSEDPARAM */
  `include "fv_cfg_derived.vh"
  `include "fv_defs.vh"
  `include "fv_if.vh"

  localparam integer RQ_AW = FV_CH_W + FV_STG_SLOT_W;  // row queue address {channel, slot}
  localparam integer RQ_D = NUM_CH << FV_STG_SLOT_W;
  localparam integer NW = 30;  // byte bound arithmetic
  localparam [NW-1:0] HDR_B = 30'd192;  // bound of SPS, PPS and slice header bytes

  // Record layout in the row queue RAM, field layout RQ_*
  localparam integer RQ_TAG = 0;
  localparam integer RQ_MBY = RQ_TAG + FV_TAG_W;
  localparam integer RQ_NBITS = RQ_MBY + FV_MBY_W;
  localparam integer RQ_LEAD = RQ_NBITS + FV_ROW_BITS_W;
  localparam integer RQ_TRAIL = RQ_LEAD + FV_MBCNT_W;
  localparam integer RQ_CARR = RQ_TRAIL + FV_MBCNT_W;
  localparam integer RQ_QPDP = RQ_CARR + 1;
  localparam integer RQ_PCMN = RQ_QPDP + FV_ROW_BITS_W;
  localparam integer RQ_QP = RQ_PCMN + FV_MBCNT_W;
  localparam integer RQ_FLG = RQ_QP + FV_QP_W;
  localparam integer RQ_W = RQ_FLG + FV_RWF_N;

  generate
    if ((NUM_CH < 1) || (NUM_CH > 8) || (FV_MBCNT_W > 15)) begin : g_bad_cfg
      $error("fv_nal_seq: NUM_CH must be 1 to 8 and rows at most 32,767 MBs wide");
    end
  endgenerate

  // Clock and reset
  input wire clk;  // core clock
  input wire rst_n;  // reset, active low, asynchronous
  // Frame-parameter table, abort
  input wire [FV_TAG_N*FV_FTB_W-1:0] sch_ftab;  // entries by frame tag
  input wire [FV_TAG_N-1:0] sch_abort;  // frame of tag t aborted
  // Register copies
  input wire [NUM_CH-1:0] sch_reg_ch_en;  // CH_CTRL.EN (rise: slot counter 0)
  input wire [NUM_CH*5-1:0] sch_reg_stg_cnt;  // CH_STG_SLOT_CNT.COUNT (4..16)
  input wire [NUM_CH*FV_MEM_ADDR_W-1:0] sch_reg_bs_base;  // CH_BS_BASE, byte address
  input wire [NUM_CH*FV_RING_W-1:0] sch_reg_bs_size;  // CH_BS_SIZE, bytes
  input wire [NUM_CH*FV_RING_W-1:0] sch_reg_bs_rd_ptr;  // CH_BS_RD_PTR
  input wire [NUM_CH-1:0] sch_reg_bs_size_wr;  // pulse: CH_BS_SIZE written (W := 0)
  // Row done
  input wire vlc_nal_row_valid;  // row record offered
  output wire vlc_nal_row_ready;  // record taken (always)
  input wire [FV_ROWR_W-1:0] vlc_nal_row_data;  // FV_ROWR record
  // Join jobs (fv_nal_join)
  output reg jb_valid;  // job offered
  input wire jb_ready;  // job taken
  output reg jb_end;  // slice-end job
  output reg [FV_MEM_ADDR_W-1:0] jb_addr;  // slot base address
  output reg [11:0] jb_body;  // body offset in the slot
  output reg [FV_ROW_BITS_W-1:0] jb_nbits;  // body bits
  output reg jb_carr;  // insert mb_qp_delta
  output reg [FV_ROW_BITS_W-1:0] jb_qpdp;  // its body bit offset
  output reg [FV_MBCNT_W-1:0] jb_pcmn;  // I_PCM points
  output reg jb_lead_on;  // emit ue(jb_lead_v) first
  output reg [14:0] jb_lead_v;  // mb_skip_run
  output reg [5:0] jb_dqp;  // mb_qp_delta
  output reg [FV_CH_W-1:0] jb_ch;  // channel
  output reg [FV_TAG_W-1:0] jb_tag;  // frame tag
  input wire jn_free_valid;  // event: the job's row is read
  input wire jn_err_valid;  // event: a read of the job failed
  // Header requests (fv_nal_hdr)
  output reg hdr_rq_valid;  // request offered
  input wire hdr_rq_ready;  // request taken
  output reg [1:0] hdr_rq_kind;  // 0 SPS, 1 PPS, 2 slice
  output wire [7:0] hdr_rq_level;  // level_idc
  output wire [7:0] hdr_rq_wm1;  // pic_width_in_mbs_minus1
  output wire [7:0] hdr_rq_hm1;  // pic_height_in_map_units_minus1
  output wire [12:0] hdr_rq_cropw;  // visible width
  output wire [11:0] hdr_rq_croph;  // visible height
  output wire [4:0] hdr_rq_cqpo;  // chroma_qp_index_offset
  output wire [15:0] hdr_rq_first_mb;  // first_mb_in_slice
  output wire [1:0] hdr_rq_ftype;  // frame type
  output wire hdr_rq_idr;  // IDR picture
  output wire [7:0] hdr_rq_fnum;  // frame_num
  output wire [15:0] hdr_rq_idr_id;  // idr_pic_id
  output wire [7:0] hdr_rq_poc;  // pic_order_cnt_lsb
  output wire [5:0] hdr_rq_qp;  // slice QP
  output wire [1:0] hdr_rq_didc;  // disable_deblocking_filter_idc
  output wire [3:0] hdr_rq_alpha;  // slice_alpha_c0_offset_div2
  output wire [3:0] hdr_rq_beta;  // slice_beta_offset_div2
  input wire hdr_idle;  // fv_nal_hdr holds no request and no pair
  output reg ph_hdr;  // pair source: 1 fv_nal_hdr, 0 fv_nal_join
  // Ring writer slice start (fv_nal_ring)
  output reg ring_st_valid;  // slice offered
  input wire ring_st_ready;  // slice taken
  output reg [FV_CH_W-1:0] ring_st_ch;  // channel
  output reg [FV_TAG_W-1:0] ring_st_ftag;  // frame tag
  output reg [FV_MEM_ADDR_W-1:0] ring_st_base;  // CH_BS_BASE
  output reg [FV_RING_W-1:0] ring_st_size;  // CH_BS_SIZE
  output reg ring_st_sps;  // the slice carries SPS and PPS (three NAL units)
  output wire ring_drop;  // level: discard the slice in progress
  // Slice-done stage (fv_nal_stab)
  output wire [FV_CH_W-1:0] sl_ch;  // slice in progress: channel
  output reg [FV_TAG_W-1:0] sl_tag;  // frame tag
  output reg [FV_RING_W-1:0] sl_ofs;  // ring offset of its first byte
  output reg [15:0] sl_k;  // slice index in the frame
  output reg [FV_MEM_ADDR_W-1:0] sl_stab;  // slice table base
  output reg [15:0] sl_stabn;  // slice table entries
  output reg [15:0] sl_didx;  // descriptor ring index
  output reg [FV_QP_W-1:0] sl_qp;  // slice QP
  output reg sl_sps;  // SPS and PPS precede the slice
  output reg sl_last;  // last slice of the frame
  output reg sl_rlast;  // last slice of the run
  output reg [15:0] sl_fmb;  // first_mb_in_slice
  output reg [15:0] sl_mbs;  // MBs in the slice
  output reg dr_valid;  // direct report: discarded run end (ABT, RLAST)
  input wire dr_ready;  // report taken
  output wire [FV_CH_W-1:0] dr_ch;  // channel
  output wire [FV_TAG_W-1:0] dr_tag;  // frame tag
  output wire [FV_RING_W-1:0] dr_wptr;  // ring offset W (unchanged)
  input wire sd_done_valid;  // event: the slice's report has been taken by sch
  input wire [FV_RING_W-1:0] sd_done_wptr;  // ring offset after the slice
  input wire sd_done_drop;  // the slice was dropped
  // Slot release and ring stall (to sch)
  output reg nal_sch_free_valid;  // event: staging slot freed
  output reg [FV_CH_W-1:0] nal_sch_free_ch;  // its channel
  output reg [FV_STG_SLOT_W-1:0] nal_sch_free_slot;  // the slot
  output reg nal_sch_stall_valid;  // event: the channel waits for ring space
  output reg [FV_CH_W-1:0] nal_sch_stall_ch;  // that channel

  // Sequencer states
  localparam [4:0] Q_IDLE = 5'd0;  // choose a channel whose next row starts a slice
  localparam [4:0] Q_RD = 5'd1;  // read the row record
  localparam [4:0] Q_RDW = 5'd2;  // record out of the RAM
  localparam [4:0] Q_F = 5'd3;  // frame parameters of the row's tag
  localparam [4:0] Q_CHK1 = 5'd4;  // admission: byte bounds, free space
  localparam [4:0] Q_CHK2 = 5'd5;
  localparam [4:0] Q_CHK3 = 5'd6;
  localparam [4:0] Q_CHK4 = 5'd7;
  localparam [4:0] Q_CHK5 = 5'd8;
  localparam [4:0] Q_START = 5'd9;  // ring slice start
  localparam [4:0] Q_HSPS = 5'd10;  // header requests
  localparam [4:0] Q_HPPS = 5'd11;
  localparam [4:0] Q_HSL = 5'd12;
  localparam [4:0] Q_ROW = 5'd13;  // join, skip or discard the row
  localparam [4:0] Q_NEXT = 5'd14;  // wait for the slice's next row
  localparam [4:0] Q_END = 5'd15;  // slice-end job
  localparam [4:0] Q_WAIT = 5'd16;  // wait for the slice-done report
  localparam [4:0] Q_DISC = 5'd17;  // discard a row outside a slice
  localparam [4:0] Q_DR = 5'd18;  // direct report of a discarded run end
  localparam [4:0] Q_ADR = 5'd19;  // slot address, body offset
  localparam [4:0] Q_JOB = 5'd20;  // row job offered
  localparam [4:0] Q_ENDW = 5'd21;  // slice-end job offered
  localparam [4:0] Q_STAY = 5'd22;  // after a drop: the channel's next row if it is queued
  localparam [1:0] HK_SPS = 2'd0;
  localparam [1:0] HK_PPS = 2'd1;
  localparam [1:0] HK_SLICE = 2'd2;

  reg [4:0] st;

  // ---------------------------------------------------------------------------------------
  // Per-channel state
  // ---------------------------------------------------------------------------------------
  reg [FV_STG_SLOT_W-1:0] stg_rd[0:NUM_CH-1];  // next slot to pack (context STG_RD)
  reg [15:0] sidx[0:NUM_CH-1];  // next slice index of the frame (context SLICE_IDX)
  reg [FV_RING_W-1:0] wp[0:NUM_CH-1];  // ring offset W (context PK_WP)
  reg [NUM_CH-1:0] stall_rep;  // stall reported for the waiting slice
  reg [NUM_CH-1:0] en_q;  // CH_CTRL.EN, previous cycle
  reg [RQ_D-1:0] rq_vld;  // row queue entry holds a record
  wire [NUM_CH-1:0] en_rise = sch_reg_ch_en & ~en_q;
  wire [NUM_CH-1:0] head_vld;
  wire [4:0] cnt_v[0:NUM_CH-1];
  wire [FV_MEM_ADDR_W-1:0] base_v[0:NUM_CH-1];
  wire [FV_RING_W-1:0] size_v[0:NUM_CH-1];
  wire [FV_RING_W-1:0] rdp_v[0:NUM_CH-1];

  genvar gc;
  generate
    for (gc = 0; gc < NUM_CH; gc = gc + 1) begin : g_ch
      wire [RQ_AW-1:0] head_a = {gc[FV_CH_W-1:0], stg_rd[gc]};
      assign head_vld[gc] = rq_vld[head_a] && !en_rise[gc];
      assign cnt_v[gc]    = sch_reg_stg_cnt[gc*5+:5];
      assign base_v[gc]   = sch_reg_bs_base[gc*FV_MEM_ADDR_W+:FV_MEM_ADDR_W];
      assign size_v[gc]   = sch_reg_bs_size[gc*FV_RING_W+:FV_RING_W];
      assign rdp_v[gc]    = sch_reg_bs_rd_ptr[gc*FV_RING_W+:FV_RING_W];
    end
  endgenerate

  // Channel choice: round-robin over channels whose next row is queued
  wire    [ NUM_CH-1:0] gnt;
  wire                  gnt_take = (st == Q_IDLE) && (gnt != {NUM_CH{1'b0}});
  reg     [FV_CH_W-1:0] gnt_ch;
  integer               gi;
  always @(*) begin
    gnt_ch = {FV_CH_W{1'b0}};
    for (gi = 0; gi < NUM_CH; gi = gi + 1) begin
      if (gnt[gi]) gnt_ch = gnt_ch | gi[FV_CH_W-1:0];
    end
  end

  generate
    if (NUM_CH > 1) begin : g_arb
      fv_arb_rr #(
        .N(NUM_CH)
      ) u_arb (
        .clk     (clk),
        .rst_n   (rst_n),
        .arb_req (head_vld & {NUM_CH{st == Q_IDLE}}),
        .arb_gnt (gnt),
        .arb_take(gnt_take),
        .arb_lock(1'b0)
      );
    end else begin : g_one
      assign gnt = head_vld & {NUM_CH{st == Q_IDLE}};
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // Row queue: one RAM word per channel and slot
  // ---------------------------------------------------------------------------------------
  wire [FV_CH_W-1:0] in_ch = vlc_nal_row_data[FV_ROWR_CH_LSB+:FV_ROWR_CH_W];
  wire [FV_STG_SLOT_W-1:0] in_stg = vlc_nal_row_data[FV_ROWR_STG_LSB+:FV_ROWR_STG_W];
  wire [RQ_AW-1:0] in_a = {in_ch, in_stg};
  wire [RQ_W-1:0] in_rec = {
    vlc_nal_row_data[FV_ROWR_FLG_LSB+:FV_ROWR_FLG_W],
    vlc_nal_row_data[FV_ROWR_QP_LSB+:FV_ROWR_QP_W],
    vlc_nal_row_data[FV_ROWR_PCMN_LSB+:FV_ROWR_PCMN_W],
    vlc_nal_row_data[FV_ROWR_QPDP_LSB+:FV_ROWR_QPDP_W],
    vlc_nal_row_data[FV_ROWR_CARR_LSB+:FV_ROWR_CARR_W],
    vlc_nal_row_data[FV_ROWR_TRAIL_LSB+:FV_ROWR_TRAIL_W],
    vlc_nal_row_data[FV_ROWR_LEAD_LSB+:FV_ROWR_LEAD_W],
    vlc_nal_row_data[FV_ROWR_NBITS_LSB+:FV_ROWR_NBITS_W],
    vlc_nal_row_data[FV_ROWR_MBY_LSB+:FV_ROWR_MBY_W],
    vlc_nal_row_data[FV_ROWR_TAG_LSB+:FV_ROWR_TAG_W]
  };
  wire row_in = vlc_nal_row_valid;
  assign vlc_nal_row_ready = 1'b1;

  reg  [FV_CH_W-1:0] ch_q;  // channel being served
  wire [  RQ_AW-1:0] rd_a = {ch_q, stg_rd[ch_q]};
  wire [   RQ_W-1:0] rq_rd;
  wire               row_done;  // the row at stg_rd[ch_q] leaves the queue

  fv_ram_1r1w #(
    .WIDTH (RQ_W),
    .DEPTH (RQ_D),
    .ADDR_W(RQ_AW)
  ) u_rq (
    .clk    (clk),
    .wr_en  (row_in),
    .wr_addr(in_a),
    .wr_data(in_rec),
    .rd_en  (st == Q_RD),
    .rd_addr(rd_a),
    .rd_data(rq_rd)
  );

  // Queue entry set by a record, cleared when its row leaves or the channel is enabled
  wire [RQ_D-1:0] rq_one = {{(RQ_D - 1) {1'b0}}, 1'b1};
  wire [RQ_D-1:0] rq_set = row_in ? (rq_one << in_a) : {RQ_D{1'b0}};
  wire [RQ_D-1:0] rq_clr = row_done ? (rq_one << rd_a) : {RQ_D{1'b0}};
  wire [RQ_D-1:0] rq_en_clr;
  generate
    for (gc = 0; gc < NUM_CH; gc = gc + 1) begin : g_en_clr
      assign rq_en_clr[gc*(1<<FV_STG_SLOT_W)+:(1<<FV_STG_SLOT_W)] = {(1 << FV_STG_SLOT_W) {
        en_rise[gc]
      }};
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_vld <= {RQ_D{1'b0}};
      en_q   <= {NUM_CH{1'b0}};
    end else begin
      en_q   <= sch_reg_ch_en;
      rq_vld <= (rq_vld | rq_set) & ~rq_clr & ~rq_en_clr;
    end
  end

  // Row fields (registered out of the RAM)
  reg [     FV_TAG_W-1:0] r_tag;
  reg [     FV_MBY_W-1:0] r_mby;
  reg [FV_ROW_BITS_W-1:0] r_nbits;
  reg [   FV_MBCNT_W-1:0] r_lead;
  reg [   FV_MBCNT_W-1:0] r_trail;
  reg                     r_carr;
  reg [FV_ROW_BITS_W-1:0] r_qpdp;
  reg [   FV_MBCNT_W-1:0] r_pcmn;
  reg [      FV_QP_W-1:0] r_qp;
  reg [     FV_RWF_N-1:0] r_flg;
  reg [FV_STG_SLOT_W-1:0] r_slot;

  always @(posedge clk) begin
    if (st == Q_RDW) begin
      {r_flg, r_qp, r_pcmn, r_qpdp, r_carr, r_trail, r_lead, r_nbits, r_mby, r_tag} <= rq_rd;
      r_slot                                                                        <= stg_rd[ch_q];
    end
  end

  // Frame parameters of the row's tag
  wire [FV_FTB_W-1:0] ftb_v[0:FV_TAG_N-1];
  genvar gt;
  generate
    for (gt = 0; gt < FV_TAG_N; gt = gt + 1) begin : g_ftb
      assign ftb_v[gt] = sch_ftab[gt*FV_FTB_W+:FV_FTB_W];
    end
  endgenerate
  wire [     FV_FTB_W-1:0] ftb = ftb_v[r_tag];
  reg  [   FV_FTYPE_W-1:0] f_ft;
  reg                      f_idr;
  reg                      f_hdr;
  reg  [     FV_MBX_W-1:0] f_wm1;
  reg  [     FV_MBY_W-1:0] f_hm1;
  reg  [   FV_CROPW_W-1:0] f_cropw;
  reg  [   FV_CROPH_W-1:0] f_croph;
  reg  [              4:0] f_cqpo;
  reg  [              7:0] f_fnum;
  reg  [              7:0] f_poc;
  reg  [             15:0] f_idrid;
  reg  [              7:0] f_level;
  reg  [FV_MEM_ADDR_W-1:0] f_stgb;
  reg  [  FV_STG_SZ_W-1:0] f_stgsz;
  reg  [     FV_SLH_W-1:0] f_slh;
  reg  [              1:0] f_didc;
  reg  [              3:0] f_alpha;
  reg  [              3:0] f_beta;
  reg  [FV_MEM_ADDR_W-1:0] f_stab;
  reg  [             15:0] f_stabn;
  reg  [             15:0] f_didx;
  reg                      f_abt;  // the row's frame is aborted or the row overflowed

  always @(posedge clk) begin
    if (st == Q_F) begin
      f_ft    <= ftb[FV_FTB_FT_LSB+:FV_FTB_FT_W];
      f_idr   <= ftb[FV_FTB_IDR_LSB+:FV_FTB_IDR_W];
      f_hdr   <= ftb[FV_FTB_HDR_LSB+:FV_FTB_HDR_W];
      f_wm1   <= ftb[FV_FTB_MBWM1_LSB+:FV_FTB_MBWM1_W];
      f_hm1   <= ftb[FV_FTB_MBHM1_LSB+:FV_FTB_MBHM1_W];
      f_cropw <= ftb[FV_FTB_CROPW_LSB+:FV_FTB_CROPW_W];
      f_croph <= ftb[FV_FTB_CROPH_LSB+:FV_FTB_CROPH_W];
      f_cqpo  <= ftb[FV_FTB_CQPO_LSB+:FV_FTB_CQPO_W];
      f_fnum  <= ftb[FV_FTB_FNUM_LSB+:FV_FTB_FNUM_W];
      f_poc   <= ftb[FV_FTB_POC_LSB+:FV_FTB_POC_W];
      f_idrid <= ftb[FV_FTB_IDRID_LSB+:FV_FTB_IDRID_W];
      f_level <= ftb[FV_FTB_LEVEL_LSB+:FV_FTB_LEVEL_W];
      f_stgb  <= ftb[FV_FTB_STGB_LSB+:FV_FTB_STGB_W];
      f_stgsz <= ftb[FV_FTB_STGSZ_LSB+:FV_FTB_STGSZ_W];
      f_slh   <= ftb[FV_FTB_SLH_LSB+:FV_FTB_SLH_W];
      f_didc  <= ftb[FV_FTB_DIDC_LSB+:FV_FTB_DIDC_W];
      f_alpha <= ftb[FV_FTB_DALPHA_LSB+:FV_FTB_DALPHA_W];
      f_beta  <= ftb[FV_FTB_DBETA_LSB+:FV_FTB_DBETA_W];
      f_stab  <= ftb[FV_FTB_STAB_LSB+:FV_FTB_STAB_W];
      f_stabn <= ftb[FV_FTB_STABN_LSB+:FV_FTB_STABN_W];
      f_didx  <= ftb[FV_FTB_DIDX_LSB+:FV_FTB_DIDX_W];
      f_abt   <= sch_abort[r_tag] || r_flg[FV_RWF_OVF];
    end
  end

  wire [FV_MBCNT_W:0] wmb_x = {{(FV_MBCNT_W + 1 - FV_MBX_W) {1'b0}}, f_wm1} + 1'b1;
  wire [FV_MBCNT_W-1:0] f_wmb = wmb_x[FV_MBCNT_W-1:0];  // W_mb
  wire f_pb = (f_ft != FV_FTYPE_I);
  wire r_allskip = (r_lead >= f_wmb);
  wire r_slc_end = r_flg[FV_RWF_SLC_LAST] || r_flg[FV_RWF_RUN_LAST] || r_flg[FV_RWF_FRM_LAST];

  // ---------------------------------------------------------------------------------------
  // Admission: the slice's byte bound against the ring's free space
  // ---------------------------------------------------------------------------------------
  reg [NW-1:0] c_in_b;  // first row's input bytes bound
  reg [NW-1:0] c_slot_b;  // one further row's input bytes bound (slot size)
  reg [FV_RING_W-1:0] c_free_raw;  // RD_PTR - W - 1
  reg c_rd_gt;  // RD_PTR > W
  reg [NW-1:0] c_out_b;
  reg [NW-1:0] c_slot_o;
  reg [FV_RING_W-1:0] c_free;  // (RD_PTR - W - 1) mod S
  reg [NW-1:0] c_need_a;
  reg [NW-1:0] c_grp3;
  reg [NW-1:0] c_need;
  reg [FV_RING_W-1:0] c_smax;  // S - 1, the free space of an empty ring
  reg [15:0] c_fmb;  // first_mb_in_slice
  wire [15:0] fmb_mul = {{(16 - FV_MBY_W) {1'b0}}, r_mby} * {{(16 - FV_MBCNT_W) {1'b0}}, f_wmb};
  wire c_ok;

  always @(posedge clk) begin
    if (st == Q_CHK1) begin
      c_in_b <= (({{(NW - FV_ROW_BITS_W) {1'b0}}, r_nbits} +
                  {{(NW - FV_MBCNT_W - 3) {1'b0}}, r_pcmn, 3'd0} + 30'd64) >> 3) + 30'd1;
      c_slot_b <= {{(NW - FV_STG_SZ_W) {1'b0}}, f_stgsz} +
          {{(NW - FV_MBCNT_W) {1'b0}}, f_wmb} + 30'd8;
      c_free_raw <= rdp_v[ch_q] - wp[ch_q] - 1'b1;
      c_rd_gt <= (rdp_v[ch_q] > wp[ch_q]);
      c_fmb <= fmb_mul;
    end
    if (st == Q_CHK2) begin
      c_out_b  <= c_in_b + (c_in_b >> 1) + 30'd5;
      c_slot_o <= c_slot_b + (c_slot_b >> 1) + 30'd5;
      c_free   <= c_rd_gt ? c_free_raw : (c_free_raw + size_v[ch_q]);
    end
    if (st == Q_CHK3) begin
      c_need_a <= HDR_B + c_out_b;
      c_grp3   <= c_slot_o + {c_slot_o[NW-2:0], 1'b0};
      c_smax   <= size_v[ch_q] - 1'b1;
    end
    if (st == Q_CHK4) begin
      c_need <= c_need_a + ((f_slh == FV_SLH_GROUP) ? c_grp3 : {NW{1'b0}});
    end
  end

  // A frame slice waits for an empty ring; an empty ring admits any slice
  assign c_ok = (c_free == c_smax) ||
      ((f_slh != FV_SLH_FRAME) && (c_need <= {{(NW - FV_RING_W) {1'b0}}, c_free}));

  // ---------------------------------------------------------------------------------------
  // Slice in progress
  // ---------------------------------------------------------------------------------------
  reg sl_open;  // a slice is started on channel ch_q
  reg sl_drop;  // a row of the slice was discarded or a read failed
  reg [15:0] sl_pend;  // pending skip run (pend)
  reg [FV_QP_W-1:0] sl_qpp;  // qp_prev
  reg sl_pb;
  reg [FV_MEM_ADDR_W-1:0] a_soff;  // slot x STGSZ
  wire [FV_STG_SZ_W+FV_STG_SLOT_W-1:0] slot_mul = {{FV_STG_SZ_W{1'b0}}, r_slot} *
      {{FV_STG_SLOT_W{1'b0}}, f_stgsz};
  reg [11:0] a_body;  // body offset 32 + 16 ceil(W_mb / 4)
  wire [11:0] body_w3 = {{(12 - FV_MBCNT_W) {1'b0}}, f_wmb} + 12'd3;
  wire [9:0] body_q = body_w3[11:2];  // ceil(W_mb / 4)

  wire r_gone = f_abt || sl_drop;  // the row is discarded
  wire row_quick = (st == Q_ROW) && (r_gone || r_allskip);  // no job for the row
  // Slots are freed in slot order: a row without a job waits for the joiner's free of the
  // row before it (sch assigns slots cyclically by count)
  reg jf_pend;  // a row job's slot is not freed yet
  wire free_now = (row_quick || (st == Q_DISC)) && !jn_free_valid && !jf_pend;
  wire job_take = (st == Q_JOB) && jb_ready;
  assign row_done = free_now || job_take;
  wire [       15:0] lead_sum = sl_pend + {{(16 - FV_MBCNT_W) {1'b0}}, r_lead};
  wire [FV_QP_W-1:0] dqp = r_qp - sl_qpp;
  wire               r_frm0 = (r_mby == {FV_MBY_W{1'b0}});  // the frame's first slice
  wire               hdr_st = (st == Q_START) || (st == Q_HSPS) || (st == Q_HPPS) || (st == Q_HSL);

  // Sequencer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st <= Q_IDLE;
    end else begin
      case (st)
        Q_IDLE:  if (gnt_take) st <= Q_RD;
        Q_RD:    st <= Q_RDW;
        Q_RDW:   st <= Q_F;
        Q_F:     st <= Q_ADR;
        Q_ADR:   st <= sl_open ? Q_ROW : (f_abt || !r_flg[FV_RWF_SLC_ROW0]) ? Q_DISC : Q_CHK1;
        Q_CHK1:  st <= Q_CHK2;
        Q_CHK2:  st <= Q_CHK3;
        Q_CHK3:  st <= Q_CHK4;
        Q_CHK4:  st <= Q_CHK5;
        Q_CHK5:  st <= c_ok ? Q_START : Q_IDLE;
        Q_START: if (ring_st_ready) st <= (f_hdr && r_frm0) ? Q_HSPS : Q_HSL;
        Q_HSPS:  if (hdr_rq_ready) st <= Q_HPPS;
        Q_HPPS:  if (hdr_rq_ready) st <= Q_HSL;
        Q_HSL:   if (hdr_rq_ready) st <= Q_ROW;
        Q_ROW: begin
          if (!row_quick) st <= Q_JOB;
          else if (free_now) st <= r_slc_end ? Q_END : Q_NEXT;
        end
        Q_JOB:   if (jb_ready) st <= r_slc_end ? Q_END : Q_NEXT;
        Q_NEXT:  if (head_vld[ch_q]) st <= Q_RD;
        Q_END:   st <= Q_ENDW;
        Q_ENDW:  if (jb_ready) st <= Q_WAIT;
        // After a dropped slice or a discarded row of an aborted frame the channel is served
        // again while its next row is queued, so an aborted run's rows are discarded and its
        // run end reported before another channel's slice starts
        Q_WAIT:  if (sd_done_valid) st <= sd_done_drop ? Q_STAY : Q_IDLE;
        Q_DISC: begin
          if (free_now) st <= r_flg[FV_RWF_RUN_LAST] ? Q_DR : f_abt ? Q_STAY : Q_IDLE;
        end
        Q_STAY:  st <= head_vld[ch_q] ? Q_RD : Q_IDLE;
        Q_DR:    if (dr_ready) st <= Q_IDLE;
        default: st <= Q_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (gnt_take) ch_q <= gnt_ch;
    if (st == Q_ADR) begin
      a_soff <= {{(FV_MEM_ADDR_W - FV_STG_SZ_W - FV_STG_SLOT_W) {1'b0}}, slot_mul};
      a_body <= 12'd32 + {body_q[7:0], 4'd0};
    end
  end

  // Slice state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sl_open <= 1'b0;
      ph_hdr  <= 1'b0;
    end else begin
      if ((st == Q_START) && ring_st_ready) begin
        sl_open <= 1'b1;
        ph_hdr  <= 1'b1;
      end else if ((st == Q_WAIT) && sd_done_valid) begin
        sl_open <= 1'b0;
      end
      // Header pairs done: the joiner's pairs follow
      if (ph_hdr && !hdr_st && hdr_idle) ph_hdr <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if ((st == Q_START) && ring_st_ready) begin
      sl_tag   <= r_tag;
      sl_pend  <= 16'd0;
      sl_qpp   <= r_qp;
      sl_ofs   <= wp[ch_q];
      sl_k     <= r_frm0 ? 16'd0 : sidx[ch_q];
      sl_stab  <= f_stab;
      sl_stabn <= f_stabn;
      sl_didx  <= f_didx;
      sl_qp    <= r_qp;
      sl_sps   <= f_hdr && r_frm0;
      sl_last  <= 1'b0;
      sl_rlast <= 1'b0;
      sl_fmb   <= c_fmb;
      sl_mbs   <= 16'd0;
      sl_pb    <= f_pb;
    end
    if (row_quick && free_now && !r_gone) sl_pend <= lead_sum;
    if (job_take) begin
      sl_pend <= {{(16 - FV_MBCNT_W) {1'b0}}, r_trail};
      if (r_carr) sl_qpp <= r_qp;
    end
    if (((st == Q_ROW) || (st == Q_JOB)) && row_done) begin
      sl_mbs   <= sl_mbs + {{(16 - FV_MBCNT_W) {1'b0}}, f_wmb};
      sl_last  <= r_flg[FV_RWF_FRM_LAST];
      sl_rlast <= r_flg[FV_RWF_RUN_LAST];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) jf_pend <= 1'b0;
    else if (job_take && !jb_end) jf_pend <= 1'b1;
    else if (jn_free_valid) jf_pend <= 1'b0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) sl_drop <= 1'b0;
    else if ((st == Q_START) && ring_st_ready) sl_drop <= 1'b0;
    else if (((st == Q_ROW) && f_abt) || (sl_open && jn_err_valid)) sl_drop <= 1'b1;
  end

  assign ring_drop = sl_open && (sl_drop || sch_abort[sl_tag]);

  assign sl_ch     = ch_q;
  assign dr_ch     = ch_q;
  assign dr_tag    = r_tag;
  assign dr_wptr   = wp[ch_q];

  // Per-channel slot counters, slice indices, ring offsets, stall flags
  integer pc;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_rep <= {NUM_CH{1'b0}};
      for (pc = 0; pc < NUM_CH; pc = pc + 1) begin
        stg_rd[pc] <= {FV_STG_SLOT_W{1'b0}};
        sidx[pc]   <= 16'd0;
        wp[pc]     <= {FV_RING_W{1'b0}};
      end
    end else begin
      for (pc = 0; pc < NUM_CH; pc = pc + 1) begin
        if (en_rise[pc]) begin
          stg_rd[pc] <= {FV_STG_SLOT_W{1'b0}};
        end else if (row_done && (ch_q == pc[FV_CH_W-1:0])) begin
          stg_rd[pc] <= (({1'b0, stg_rd[pc]} + 5'd1) >= cnt_v[pc]) ? {FV_STG_SLOT_W{1'b0}} :
              (stg_rd[pc] + 1'b1);
        end
        if (sch_reg_bs_size_wr[pc]) begin
          wp[pc] <= {FV_RING_W{1'b0}};
        end else if ((st == Q_WAIT) && sd_done_valid && (ch_q == pc[FV_CH_W-1:0])) begin
          wp[pc] <= sd_done_wptr;
        end
        if (en_rise[pc]) begin
          stall_rep[pc] <= 1'b0;
        end else if ((st == Q_START) && ring_st_ready && (ch_q == pc[FV_CH_W-1:0])) begin
          stall_rep[pc] <= 1'b0;
        end else if ((st == Q_CHK5) && !c_ok && (ch_q == pc[FV_CH_W-1:0])) begin
          stall_rep[pc] <= 1'b1;
        end
        if ((st == Q_START) && ring_st_ready && (ch_q == pc[FV_CH_W-1:0])) begin
          sidx[pc] <= (r_frm0 ? 16'd0 : sidx[pc]) + 16'd1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Outputs: ring slice start, header requests, jobs, direct report, events
  // ---------------------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_st_valid <= 1'b0;
      hdr_rq_valid  <= 1'b0;
      jb_valid      <= 1'b0;
      dr_valid      <= 1'b0;
    end else begin
      if ((st == Q_CHK5) && c_ok) ring_st_valid <= 1'b1;
      else if (ring_st_ready) ring_st_valid <= 1'b0;
      if ((st == Q_START) && ring_st_ready) hdr_rq_valid <= 1'b1;
      else if ((st == Q_HSL) && hdr_rq_ready) hdr_rq_valid <= 1'b0;
      if (((st == Q_ROW) && !row_quick) || (st == Q_END)) jb_valid <= 1'b1;
      else if (jb_ready) jb_valid <= 1'b0;
      if ((st == Q_DISC) && free_now && r_flg[FV_RWF_RUN_LAST]) dr_valid <= 1'b1;
      else if (dr_ready) dr_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if ((st == Q_CHK5) && c_ok) begin
      ring_st_ch   <= ch_q;
      ring_st_ftag <= r_tag;
      ring_st_base <= base_v[ch_q];
      ring_st_size <= size_v[ch_q];
      ring_st_sps  <= f_hdr && r_frm0;
    end
    if (st == Q_START) hdr_rq_kind <= (f_hdr && r_frm0) ? HK_SPS : HK_SLICE;
    else if ((st == Q_HSPS) && hdr_rq_ready) hdr_rq_kind <= HK_PPS;
    else if ((st == Q_HPPS) && hdr_rq_ready) hdr_rq_kind <= HK_SLICE;
  end

  // Header request fields: from the slice's first row and its frame parameters (stable until
  // the slice header request is taken)
  assign hdr_rq_level    = f_level;
  assign hdr_rq_wm1      = {{(8 - FV_MBX_W) {1'b0}}, f_wm1};
  assign hdr_rq_hm1      = {{(8 - FV_MBY_W) {1'b0}}, f_hm1};
  assign hdr_rq_cropw    = {{(13 - FV_CROPW_W) {1'b0}}, f_cropw};
  assign hdr_rq_croph    = {{(12 - FV_CROPH_W) {1'b0}}, f_croph};
  assign hdr_rq_cqpo     = f_cqpo;
  assign hdr_rq_first_mb = c_fmb;
  assign hdr_rq_ftype    = f_ft;
  assign hdr_rq_idr      = f_idr;
  assign hdr_rq_fnum     = f_fnum;
  assign hdr_rq_idr_id   = f_idrid;
  assign hdr_rq_poc      = f_poc;
  assign hdr_rq_qp       = r_qp;
  assign hdr_rq_didc     = f_didc;
  assign hdr_rq_alpha    = f_alpha;
  assign hdr_rq_beta     = f_beta;

  // Job fields: a row job in Q_ROW, the slice-end job (after the last row's pend update)
  always @(posedge clk) begin
    if (st == Q_ROW) begin
      jb_end     <= 1'b0;
      jb_addr    <= f_stgb + a_soff;
      jb_body    <= a_body;
      jb_nbits   <= r_nbits;
      jb_carr    <= r_carr;
      jb_qpdp    <= r_qpdp;
      jb_pcmn    <= r_pcmn;
      jb_ch      <= ch_q;
      jb_tag     <= r_tag;
      jb_lead_on <= sl_pb;
      jb_lead_v  <= lead_sum[14:0];
      jb_dqp     <= {{(6 - FV_QP_W) {1'b0}}, dqp};
    end
    if (st == Q_END) begin
      jb_end     <= 1'b1;
      jb_lead_on <= sl_pb && (sl_pend != 16'd0);
      jb_lead_v  <= sl_pend[14:0];
    end
  end

  // Events
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nal_sch_free_valid  <= 1'b0;
      nal_sch_stall_valid <= 1'b0;
    end else begin
      nal_sch_free_valid  <= jn_free_valid || free_now;
      nal_sch_stall_valid <= (st == Q_CHK5) && !c_ok && !stall_rep[ch_q];
    end
  end

  reg [      FV_CH_W-1:0] jf_ch;  // slot of the row in the joiner
  reg [FV_STG_SLOT_W-1:0] jf_slot;
  always @(posedge clk) begin
    if (job_take) begin
      jf_ch   <= ch_q;
      jf_slot <= r_slot;
    end
    if (jn_free_valid) begin
      nal_sch_free_ch   <= jf_ch;
      nal_sch_free_slot <= jf_slot;
    end else begin
      nal_sch_free_ch   <= ch_q;
      nal_sch_free_slot <= r_slot;
    end
    if ((st == Q_CHK5) && !c_ok) nal_sch_stall_ch <= ch_q;
  end


  // Deliberately unread: the row's END_QP (the packer tracks qp_prev itself), table fields
  // other packer stages use
  wire unused_seq = |{vlc_nal_row_data[FV_ROWR_ENDQP_LSB+:FV_ROWR_ENDQP_W], ftb,
                      body_q[9:8], body_w3[1:0],
                      wmb_x[FV_MBCNT_W]};

endmodule
