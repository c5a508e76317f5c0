// fv_sch_start: frame start engine of the command processor.
// Function: when the MB sequencer needs a run (seq_need_run) and a tag is free for the choice,
//   takes the arbiter's choice (the earliest-deadline real-time candidate, else the round-robin
//   best-effort one while no real-time frame waits, st_wait_rt counting open fetches), reads
//   the descriptor from the buffer (FV_DSC_BYTES slot of fv_sch_dma), checks it (descriptor
//   checks, NEED_IDR, late skip) and either writes a frame-parameter table entry and starts the
//   run, or completes the descriptor at once (FV_ST_*) through st_imm_*. A preempted frame
//   resumes the same way with a new tag (RUNR = 1), without checks. Tag reserve: a real-time
//   choice takes any free tag, a best-effort one only while fewer than FV_TAG_BE busy tags
//   belong to best-effort runs (st_be_tag_ok). A best-effort start commits only when its first
//   MB would be dispatched at once (seq_disp_ok) and is given up if a real-time frame waits by
//   then. While the sequencer is busy or no tag is free for the choice, the engine pre-checks
//   the other fetched descriptors (lowest channel first, no tag): a failing one completes at
//   once, a passing one is marked. Per channel it keeps NEED_IDR, frame_num, IDR size and PPS.
// Latency: choice to table write 6 + DSC_RD beats cycles (14 at 128-bit beats), plus the wait
//   for seq_disp_ok of a best-effort start; table write to st_run_valid 2 cycles; table write
//   or retirement to st_be_tag_ok 2 cycles.
// Handshakes: st_imm_valid/ready stream (registered); st_run_valid, st_frm_valid, arb_be_take
//   and ft_wr_en are pulses.
module fv_sch_start #(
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
  sch_reg_ch_en,
  sch_reg_class,
  sch_reg_late_skip,
  sch_reg_level,
  sch_reg_cqpo,
  sch_reg_slice_h,
  sch_reg_rcm,
  sch_reg_desc_base,
  sch_reg_stg_base,
  sch_reg_stg_size,
  sch_reg_save_base,
  sch_reg_fme_en,
  sch_tick,
  arb_cand,
  arb_rt_vld,
  arb_rt_ch,
  arb_be_vld,
  arb_be_ch,
  arb_be_take,
  dma_slot_err,
  dma_slot_resp,
  dma_fetch_open,
  sch_stat_tail,
  dma_rd_en,
  dma_rd_ch,
  dma_rd_beat,
  dma_rd_data,
  seq_need_run,
  seq_disp_ok,
  seq_pre,
  seq_res_gy,
  st_run_valid,
  st_run_tag,
  st_run_ch,
  st_run_resume,
  st_run_ent,
  ft_busy,
  ft_wr_en,
  ft_wr_tag,
  ft_wr_data,
  st_frm_valid,
  st_frm_dl,
  st_imm_valid,
  st_imm_ready,
  st_imm_ch,
  st_imm_code,
  st_imm_resp,
  st_imm_addr,
  st_imm_late,
  ret_set_nidr,
  st_busy,
  st_cur_ch,
  st_wait_rt,
  st_wait_be,
  sch_stat_need_idr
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

  localparam integer BEAT_B = FV_MEM_BEAT_B;
  localparam integer DSC_BW = $clog2(FV_DSC_BYTES / BEAT_B);
  localparam integer NWORD = 24;  // descriptor words read (0x00..0x5C)
  localparam integer WPB = BEAT_B / 4;  // words per beat
  localparam integer NRD = NWORD / WPB;  // beats read
  localparam [3:0] S_IDLE = 4'd0;  // FSM states
  localparam [3:0] S_READ = 4'd1;
  localparam [3:0] S_LAST = 4'd2;
  localparam [3:0] S_CHK1 = 4'd3;
  localparam [3:0] S_CHK2 = 4'd4;
  localparam [3:0] S_DEC = 4'd5;
  localparam [3:0] S_WRT = 4'd6;
  localparam [3:0] S_VLD = 4'd7;
  localparam [3:0] S_RUN = 4'd8;
  localparam [3:0] S_IMM = 4'd9;
  localparam [3:0] S_WAIT = 4'd10;  // best-effort start checked, waits for seq_disp_ok

  generate
    if (FV_MEM_ADDR_W != 40) begin : g_bad_addr
      $error("fv_sch_start: descriptor addresses are 40 bits (address bits 39:8 per word)");
      fv_sch_start_illegal_parameter u_stop ();
    end
    if (FV_TAG_BE < 1) begin : g_bad_tag_be
      $error("fv_sch_start: FV_TAG_BE = FRAMES_IN_FLIGHT - 2 must be at least 1");
      fv_sch_start_illegal_parameter u_stop ();
    end
  endgenerate

  // Clock and reset
  input wire clk;  // core clock
  input wire rst_n;  // core reset, active low
  // Register copies
  input wire [NUM_CH-1:0] sch_reg_ch_en;  // CH_CTRL.EN
  input wire [NUM_CH-1:0] sch_reg_class;  // CH_CLASS.CLASS
  input wire [NUM_CH-1:0] sch_reg_late_skip;  // CH_DL_POLICY.LATE_SKIP
  input wire [NUM_CH*8-1:0] sch_reg_level;  // CH_STREAM.LEVEL_IDC
  input wire [NUM_CH*5-1:0] sch_reg_cqpo;  // CH_STREAM.CHROMA_QP_OFS
  input wire [NUM_CH*2-1:0] sch_reg_slice_h;  // CH_STREAM.SLICE_H
  input wire [NUM_CH*2-1:0] sch_reg_rcm;  // CH_RC_MODE.MODE
  input wire [NUM_CH*FV_MEM_ADDR_W-1:0] sch_reg_desc_base;  // descriptor ring base
  input wire [NUM_CH*FV_MEM_ADDR_W-1:0] sch_reg_stg_base;  // staging area base
  input wire [NUM_CH*FV_STG_SZ_W-1:0] sch_reg_stg_size;  // staging slot size, bytes
  input wire [NUM_CH*FV_MEM_ADDR_W-1:0] sch_reg_save_base;  // save area base
  input wire sch_reg_fme_en;  // FME_ON
  input wire [31:0] sch_tick;  // TIMER.TICK
  // Arbiter
  input wire [NUM_CH-1:0] arb_cand;  // live candidates
  input wire arb_rt_vld;
  input wire [FV_CH_W-1:0] arb_rt_ch;
  input wire arb_be_vld;
  input wire [FV_CH_W-1:0] arb_be_ch;
  output wire arb_be_take;  // best-effort choice taken
  // Descriptor buffer (fv_sch_dma)
  input wire [NUM_CH-1:0] dma_slot_err;  // slot read had a bus error
  input wire [NUM_CH*FV_MRSP_W-1:0] dma_slot_resp;
  input wire [NUM_CH-1:0] dma_fetch_open;  // tail read needed or in flight
  input wire [NUM_CH*16-1:0] sch_stat_tail;  // ring index of the slot
  output wire dma_rd_en;
  output wire [FV_CH_W-1:0] dma_rd_ch;
  output wire [DSC_BW-1:0] dma_rd_beat;
  input wire [FV_MEM_DATA_W-1:0] dma_rd_data;
  // MB sequencer
  input wire seq_need_run;  // sequencer has no run
  input wire seq_disp_ok;  // a new run's first MB would be dispatched at once
  input wire [NUM_CH-1:0] seq_pre;  // channel has a preempted frame
  input wire [NUM_CH*FV_MBY_W-1:0] seq_res_gy;  // its next group row
  output wire st_run_valid;  // pulse: run starts
  output wire [FV_TAG_W-1:0] st_run_tag;
  output wire [FV_CH_W-1:0] st_run_ch;
  output wire st_run_resume;  // the run resumes a frame
  output wire [FV_FTB_W-1:0] st_run_ent;  // its table entry
  // Frame-parameter table
  input wire [FV_TAG_N-1:0] ft_busy;  // tag in use
  output wire ft_wr_en;
  output wire [FV_TAG_W-1:0] ft_wr_tag;
  output wire [FV_FTB_W-1:0] ft_wr_data;
  // Frame records (fv_sch_ret)
  output wire st_frm_valid;  // pulse: a new frame starts
  output wire [31:0] st_frm_dl;  // its deadline
  output wire st_imm_valid;  // descriptor completed at once
  input wire st_imm_ready;
  output wire [FV_CH_W-1:0] st_imm_ch;
  output wire [7:0] st_imm_code;  // FV_ST_*
  output wire [FV_MRSP_W-1:0] st_imm_resp;  // bus error response
  output wire [FV_MEM_ADDR_W-1:0] st_imm_addr;  // bus error address
  output wire st_imm_late;  // skipped late
  input wire [NUM_CH-1:0] ret_set_nidr;  // a frame ended with an error
  output wire st_busy;  // engine works on st_cur_ch
  output wire [FV_CH_W-1:0] st_cur_ch;
  output wire st_wait_rt;  // a real-time frame waits (ends a best-effort run)
  output wire st_wait_be;  // a checked or preempted best-effort frame waits
  // Status
  output wire [NUM_CH-1:0] sch_stat_need_idr;  // CH_STATUS.NEED_IDR

  // ---- Per-channel sequence state ----------------------------------------------------------
  reg  [         NUM_CH-1:0] nidr_q;  // NEED_IDR
  reg  [       NUM_CH*8-1:0] fnum_q;  // frame_num of the next frame
  reg  [       NUM_CH*8-1:0] fcur_q;  // frame_num of the frame in progress
  reg  [NUM_CH*FV_MBX_W-1:0] iwm1_q;  // last IDR frame: W_mb - 1
  reg  [NUM_CH*FV_MBY_W-1:0] ihm1_q;  // last IDR frame: H_mb - 1
  reg  [       NUM_CH*8-1:0] lvl_q;  // level_idc of the SPS in force
  reg  [       NUM_CH*5-1:0] cqpo_q;  // chroma_qp_index_offset of the PPS in force
  reg  [       NUM_CH*2-1:0] fslh_q;  // slice height of the frame in progress
  reg  [       NUM_CH*2-1:0] frcm_q;  // rate-control mode of the frame in progress
  reg  [         NUM_CH-1:0] ffme_q;  // FME_ON of the frame in progress
  reg  [         NUM_CH-1:0] en_d_q;  // CH_CTRL.EN of the previous cycle
  // Array views of the flattened vectors (element e of V_v is V[e * W +: W]): a variable
  // index selects an element without index arithmetic.
  wire [              2-1:0] sch_reg_slice_h_v                                     [0:NUM_CH-1];
  wire [  FV_MEM_ADDR_W-1:0] sch_reg_desc_base_v                                   [0:NUM_CH-1];
  wire [  FV_MEM_ADDR_W-1:0] sch_reg_stg_base_v                                    [0:NUM_CH-1];
  wire [  FV_MEM_ADDR_W-1:0] sch_reg_save_base_v                                   [0:NUM_CH-1];
  wire [             16-1:0] sch_stat_tail_v                                       [0:NUM_CH-1];
  wire [       FV_MBX_W-1:0] iwm1_q_v                                              [0:NUM_CH-1];
  wire [       FV_MBY_W-1:0] ihm1_q_v                                              [0:NUM_CH-1];
  wire [              8-1:0] fcur_q_v                                              [0:NUM_CH-1];
  wire [              8-1:0] fnum_q_v                                              [0:NUM_CH-1];
  wire [              8-1:0] sch_reg_level_v                                       [0:NUM_CH-1];
  wire [              8-1:0] lvl_q_v                                               [0:NUM_CH-1];
  wire [              5-1:0] sch_reg_cqpo_v                                        [0:NUM_CH-1];
  wire [              5-1:0] cqpo_q_v                                              [0:NUM_CH-1];
  wire [              2-1:0] frcm_q_v                                              [0:NUM_CH-1];
  wire [              2-1:0] sch_reg_rcm_v                                         [0:NUM_CH-1];
  wire [              2-1:0] fslh_q_v                                              [0:NUM_CH-1];
  wire [    FV_STG_SZ_W-1:0] sch_reg_stg_size_v                                    [0:NUM_CH-1];
  wire [       FV_MBY_W-1:0] seq_res_gy_v                                          [0:NUM_CH-1];
  wire [      FV_MRSP_W-1:0] dma_slot_resp_v                                       [0:NUM_CH-1];
  genvar gv;
  generate
    for (gv = 0; gv < NUM_CH; gv = gv + 1) begin : g_view0
      assign sch_reg_slice_h_v[gv]   = sch_reg_slice_h[gv*2 +: 2];
      assign sch_reg_desc_base_v[gv] = sch_reg_desc_base[gv*FV_MEM_ADDR_W +: FV_MEM_ADDR_W];
      assign sch_reg_stg_base_v[gv]  = sch_reg_stg_base[gv*FV_MEM_ADDR_W +: FV_MEM_ADDR_W];
      assign sch_reg_save_base_v[gv] = sch_reg_save_base[gv*FV_MEM_ADDR_W +: FV_MEM_ADDR_W];
      assign sch_stat_tail_v[gv]     = sch_stat_tail[gv*16 +: 16];
      assign iwm1_q_v[gv]            = iwm1_q[gv*FV_MBX_W +: FV_MBX_W];
      assign ihm1_q_v[gv]            = ihm1_q[gv*FV_MBY_W +: FV_MBY_W];
      assign fcur_q_v[gv]            = fcur_q[gv*8 +: 8];
      assign fnum_q_v[gv]            = fnum_q[gv*8 +: 8];
      assign sch_reg_level_v[gv]     = sch_reg_level[gv*8 +: 8];
      assign lvl_q_v[gv]             = lvl_q[gv*8 +: 8];
      assign sch_reg_cqpo_v[gv]      = sch_reg_cqpo[gv*5 +: 5];
      assign cqpo_q_v[gv]            = cqpo_q[gv*5 +: 5];
      assign frcm_q_v[gv]            = frcm_q[gv*2 +: 2];
      assign sch_reg_rcm_v[gv]       = sch_reg_rcm[gv*2 +: 2];
      assign fslh_q_v[gv]            = fslh_q[gv*2 +: 2];
      assign sch_reg_stg_size_v[gv]  = sch_reg_stg_size[gv*FV_STG_SZ_W +: FV_STG_SZ_W];
      assign seq_res_gy_v[gv]        = seq_res_gy[gv*FV_MBY_W +: FV_MBY_W];
      assign dma_slot_resp_v[gv]     = dma_slot_resp[gv*FV_MRSP_W +: FV_MRSP_W];
    end
  endgenerate

  // ---- Engine state ------------------------------------------------------------------------
  reg     [         3:0] st_q;  // S_*
  reg     [ FV_CH_W-1:0] ch_q;  // channel being started
  reg                    res_q;  // resume of a preempted frame
  reg     [FV_TAG_W-1:0] tag_q;  // free tag taken
  reg     [  DSC_BW-1:0] beat_q;  // beat read
  reg     [  DSC_BW-1:0] bcap_q;  // beat captured (one cycle behind)
  reg                    cap_q;  // a beat arrives this cycle
  reg     [NWORD*32-1:0] dw_q;  // descriptor words
  reg     [FV_TAG_W-1:0] free_tag;  // lowest free tag
  reg                    free_any;  // some tag is free
  reg     [ FV_CH_W-1:0] pick_ch;  // arbiter choice
  reg                    pc_q;  // the engine pre-checks (no tag, no table write)
  reg     [  NUM_CH-1:0] chk_q;  // the channel's fetched descriptor passed a pre-check
  wire    [  NUM_CH-1:0] pc_cand;  // new-frame candidates not yet pre-checked
  reg                    pc_any;  // some channel to pre-check
  reg     [ FV_CH_W-1:0] pc_ch;  // the lowest one
  integer                i2;  // loop index of one always block
  wire                   pick_vld;
  integer                i1;  // loop index of one always block
  integer                i7;  // loop index of one always block
  integer                i9;  // loop index of one always block

  always @(*) begin
    free_any = 1'b0;
    free_tag = {FV_TAG_W{1'b0}};
    for (i1 = FV_TAG_N - 1; i1 >= 0; i1 = i1 - 1) begin
      if (!ft_busy[i1]) begin
        free_any = 1'b1;
        free_tag = i1[FV_TAG_W-1:0];
      end
    end
    pick_ch = arb_rt_vld ? arb_rt_ch : arb_be_ch;
  end

  assign pick_vld = (arb_rt_vld || arb_be_vld) && arb_cand[pick_ch];

  // ---- Tag reserve -------------------------------------------------------------------------
  // be_tag_q[t]: the entry last written into tag t belongs to a best-effort run (CH_CLASS is
  // locked while the channel is enabled, so it is the entry's CLS field). It counts only while
  // ft_busy[t]. ft_busy is the valid bit or the pending bit of the cycle after the write, so a
  // tag counts from the cycle after its write (ft_wr_en in cycle W: busy in W + 1, st_be_tag_ok
  // registered from it in W + 2), while the engine, in S_VLD and S_RUN in W + 1 and W + 2, can
  // take its next choice in S_IDLE at W + 3 at the earliest. Only this engine writes the table
  // and only one start is in progress at a time, so between a best-effort choice (taken while
  // fewer than FV_TAG_BE busy tags were best-effort) and its table write the count can only
  // fall (retirements); the write makes it at most FV_TAG_BE. A retirement raises st_be_tag_ok
  // one cycle late, which only delays a best-effort choice.
  reg     [FV_TAG_N-1:0] be_tag_q;  // per tag: written by a best-effort run
  reg     [  FV_TAG_W:0] be_tag_cnt;  // busy tags of best-effort runs
  reg                    be_tag_ok_q;  // be_tag_cnt below FV_TAG_BE in the previous cycle
  integer                i3;  // loop index of one always block

  always @(*) begin
    be_tag_cnt = {(FV_TAG_W + 1) {1'b0}};
    for (i3 = 0; i3 < FV_TAG_N; i3 = i3 + 1) begin
      be_tag_cnt = be_tag_cnt + {{FV_TAG_W{1'b0}}, (ft_busy[i3] && be_tag_q[i3])};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      be_tag_q    <= {FV_TAG_N{1'b0}};
      be_tag_ok_q <= 1'b1;
    end else begin
      if (ft_wr_en) begin
        be_tag_q[ft_wr_tag] <= !sch_reg_class[ch_q];
      end
      be_tag_ok_q <= (be_tag_cnt < FV_TAG_BE[FV_TAG_W:0]);
    end
  end

  wire st_be_tag_ok = be_tag_ok_q;  // a best-effort choice may take a tag

  // Pre-check choice: a candidate that is not a preempted frame holds a fetched descriptor of
  // a channel with no frame in flight (fv_sch_cmd, candidates).
  assign pc_cand = arb_cand & ~seq_pre & ~chk_q;

  always @(*) begin
    pc_any = 1'b0;
    pc_ch  = {FV_CH_W{1'b0}};
    for (i2 = NUM_CH - 1; i2 >= 0; i2 = i2 - 1) begin
      if (pc_cand[i2]) begin
        pc_any = 1'b1;
        pc_ch  = i2[FV_CH_W-1:0];
      end
    end
  end

  // Descriptor words: CTRL 0, PIC 1, DEADLINE 2, QP 3, CROP_XY 4, CROP_WH 5, STRIDE 6,
  // SRC_Y 8, SRC_CB 9, SRC_CR 10, L0_Y 12, L0_C 13, L1_Y 16, L1_C 17, L1_COL 18, REC_Y 20,
  // REC_C 21, REC_COL 22 (word n at byte offset 4 n).
  wire [             31:0] w_ctrl = dw_q[0*32 +: 32];
  wire [             31:0] w_pic = dw_q[1*32 +: 32];
  wire [             31:0] w_dl = dw_q[2*32 +: 32];
  wire [             31:0] w_qp = dw_q[3*32 +: 32];
  wire [             31:0] w_cxy = dw_q[4*32 +: 32];
  wire [             31:0] w_cwh = dw_q[5*32 +: 32];
  wire [             31:0] w_str = dw_q[6*32 +: 32];

  wire [              1:0] d_type = w_ctrl[FV_DSC_TYPE_LSB +: FV_DSC_TYPE_W];
  wire                     d_idr = w_ctrl[FV_DSC_IDR_BIT];
  wire                     d_hdr = w_ctrl[FV_DSC_IDR_BIT] || w_ctrl[FV_DSC_SPSPPS_BIT];
  wire [              1:0] d_slh = w_ctrl[FV_DSC_SLICE_H_LSB +: FV_DSC_SLICE_H_W];
  wire [              1:0] d_didc = w_ctrl[FV_DSC_DBF_IDC_LSB +: FV_DSC_DBF_IDC_W];
  wire [              3:0] d_alpha = w_ctrl[FV_DSC_ALPHA_LSB +: FV_DSC_ALPHA_W];
  wire [              3:0] d_beta = w_ctrl[FV_DSC_BETA_LSB +: FV_DSC_BETA_W];
  wire [              5:0] d_qp = w_qp[FV_DSC_QP_LSB +: FV_DSC_QP_W];
  wire                     d_qpovr = w_qp[FV_DSC_QP_OVR_BIT];
  wire [             15:0] d_cx = w_cxy[15:0];
  wire [             15:0] d_cy = w_cxy[31:16];
  wire [             15:0] d_cw = w_cwh[15:0];
  wire [             15:0] d_chh = w_cwh[31:16];
  wire [             15:0] d_ys = w_str[15:0];
  wire [             15:0] d_cs = w_str[31:16];

  // ---- Check stage 1: sizes and sums (registered) ------------------------------------------
  reg  [             12:0] c1_wmb_q;  // W_mb = ceil(CROP_W / 16)
  reg  [             12:0] c1_hmb_q;  // H_mb
  reg  [             16:0] c1_xw_q;  // CROP_X + CROP_W
  reg  [             31:0] c1_late_q;  // DEADLINE - TICK
  reg  [              1:0] c1_slh_q;  // effective slice height
  reg  [FV_MEM_ADDR_W-1:0] c1_daddr_q;  // descriptor address (error reports)

  always @(posedge clk) begin
    if (st_q == S_CHK1) begin
      c1_wmb_q <= ({1'b0, d_cw[15:4]} + {12'd0, (d_cw[3:0] != 4'd0)});
      c1_hmb_q <= ({1'b0, d_chh[15:4]} + {12'd0, (d_chh[3:0] != 4'd0)});
      c1_xw_q <= {1'b0, d_cx} + {1'b0, d_cw};
      c1_late_q <= w_dl - sch_tick;
      c1_slh_q <= (d_slh == FV_DSC_SLICE_DEFAULT[1:0]) ? sch_reg_slice_h_v[ch_q] : d_slh;
      c1_daddr_q <= sch_reg_desc_base_v[ch_q] + {17'd0, sch_stat_tail_v[ch_q], {FV_DSC_LOG2{1'b0}}};
    end
  end

  // ---- Check stage 2: outcome (registered) -------------------------------------------------
  wire c2_bad_ab = (d_alpha == 4'b0111) || (d_alpha == 4'b1000) || (d_alpha == 4'b1001) ||
                   (d_beta == 4'b0111) || (d_beta == 4'b1000) || (d_beta == 4'b1001);
  wire c2_bad_crop = (d_cw == 16'd0) || d_cw[0] || (d_chh == 16'd0) || d_chh[0] || d_cx[0] ||
                     d_cy[0];
  wire c2_bad_size = (c1_wmb_q > FV_MAX_MBW[12:0]) || (c1_hmb_q > FV_MAX_MBH[12:0]);
  wire c2_bad_str = (d_ys[3:0] != 4'd0) || (d_cs[3:0] != 4'd0) || ({1'b0, d_ys} < c1_xw_q);
  // The size check against the last IDR frame applies only while an IDR frame is not needed:
  // with NEED_IDR set there is no valid sequence and the frame ends with FV_ST_NEED_IDR.
  wire c2_bad_seq = !d_idr && !nidr_q[ch_q] && (({1'b0, c1_wmb_q[11:0]} - 13'd1 !=
                                 {{(13 - FV_MBX_W) {1'b0}}, iwm1_q_v[ch_q]}) ||
                                ({1'b0, c1_hmb_q[11:0]} - 13'd1 !=
                                 {{(13 - FV_MBY_W) {1'b0}}, ihm1_q_v[ch_q]}));
  wire c2_bad = (d_type == 2'd3) || (d_idr && (d_type != FV_DSC_TYPE_I[1:0])) ||
                (d_didc == 2'd3) || c2_bad_ab || (d_qpovr && (d_qp > FV_QP_MAX[5:0])) ||
                (!sch_reg_class[ch_q] && (c1_slh_q == FV_SLH_FRAME)) || c2_bad_crop ||
                c2_bad_size || c2_bad_str || c2_bad_seq;
  wire c2_nidr = !d_idr && nidr_q[ch_q];
  wire c2_skip = sch_reg_class[ch_q] && sch_reg_late_skip[ch_q] &&
                 (d_type == FV_DSC_TYPE_B[1:0]) && c1_late_q[31];

  reg [7:0] c2_code_q;  // FV_ST_* outcome (OK: start the frame)

  always @(posedge clk) begin
    if (st_q == S_CHK2) begin
      c2_code_q <= dma_slot_err[ch_q] ? FV_ST_BUS_ERR : c2_bad ? FV_ST_BAD_DESC :
                   c2_nidr ? FV_ST_NEED_IDR : c2_skip ? FV_ST_SKIPPED_LATE : FV_ST_OK;
    end
  end

  // ---- Table entry (assembled in S_DEC) ----------------------------------------------------
  reg  [FV_FTB_W-1:0] ent_q;
  reg  [FV_FTB_W-1:0] ent;
  wire [         7:0] e_fnum = res_q ? fcur_q_v[ch_q] : (d_idr ? 8'd0 : fnum_q_v[ch_q]);
  wire [         7:0] e_lvl = (d_hdr && !res_q) ? sch_reg_level_v[ch_q] : lvl_q_v[ch_q];
  wire [         4:0] e_cqpo = (d_hdr && !res_q) ? sch_reg_cqpo_v[ch_q] : cqpo_q_v[ch_q];

  always @(*) begin
    ent = {FV_FTB_W{1'b0}};
    ent[FV_FTB_CH_LSB +: FV_FTB_CH_W] = ch_q;
    ent[FV_FTB_FT_LSB +: FV_FTB_FT_W] = d_type;
    ent[FV_FTB_IDR_LSB] = d_idr;
    ent[FV_FTB_HDR_LSB] = d_hdr && !res_q;
    ent[FV_FTB_CLS_LSB +: FV_FTB_CLS_W] = sch_reg_class[ch_q];
    ent[FV_FTB_MBWM1_LSB +: FV_FTB_MBWM1_W] = c1_wmb_q[FV_MBX_W-1:0] - 1'b1;
    ent[FV_FTB_MBHM1_LSB +: FV_FTB_MBHM1_W] = c1_hmb_q[FV_MBY_W-1:0] - 1'b1;
    ent[FV_FTB_CROPX_LSB +: FV_FTB_CROPX_W] = d_cx;
    ent[FV_FTB_CROPY_LSB +: FV_FTB_CROPY_W] = d_cy;
    ent[FV_FTB_CROPW_LSB +: FV_FTB_CROPW_W] = d_cw[FV_CROPW_W-1:0];
    ent[FV_FTB_CROPH_LSB +: FV_FTB_CROPH_W] = d_chh[FV_CROPH_W-1:0];
    ent[FV_FTB_SFMT_LSB +: FV_FTB_SFMT_W] = w_ctrl[FV_DSC_FMT_BIT];
    ent[FV_FTB_SRCY_LSB +: FV_FTB_SRCY_W] = {dw_q[8*32 +: 32], 8'd0};
    ent[FV_FTB_SRCU_LSB +: FV_FTB_SRCU_W] = {dw_q[9*32 +: 32], 8'd0};
    ent[FV_FTB_SRCV_LSB +: FV_FTB_SRCV_W] = {dw_q[10*32 +: 32], 8'd0};
    ent[FV_FTB_SSTRY_LSB +: FV_FTB_SSTRY_W] = d_ys;
    ent[FV_FTB_SSTRC_LSB +: FV_FTB_SSTRC_W] = d_cs;
    ent[FV_FTB_RECY_LSB +: FV_FTB_RECY_W] = {dw_q[20*32 +: 32], 8'd0};
    ent[FV_FTB_RECC_LSB +: FV_FTB_RECC_W] = {dw_q[21*32 +: 32], 8'd0};
    ent[FV_FTB_REFY_LSB +: FV_FTB_REFY_W] = {dw_q[12*32 +: 32], 8'd0};
    ent[FV_FTB_REFY_LSB + FV_FTB_REFY_W +: FV_FTB_REFY_W] = {dw_q[16*32 +: 32], 8'd0};
    ent[FV_FTB_REFC_LSB +: FV_FTB_REFC_W] = {dw_q[13*32 +: 32], 8'd0};
    ent[FV_FTB_REFC_LSB + FV_FTB_REFC_W +: FV_FTB_REFC_W] = {dw_q[17*32 +: 32], 8'd0};
    ent[FV_FTB_COLW_LSB +: FV_FTB_COLW_W] = {dw_q[22*32 +: 32], 8'd0};
    ent[FV_FTB_COLR_LSB +: FV_FTB_COLR_W] = {dw_q[18*32 +: 32], 8'd0};
    ent[FV_FTB_QP_LSB +: FV_FTB_QP_W] = d_qp;
    ent[FV_FTB_QPOVR_LSB] = d_qpovr;
    ent[FV_FTB_RCM_LSB +: FV_FTB_RCM_W] = res_q ? frcm_q_v[ch_q] : sch_reg_rcm_v[ch_q];
    ent[FV_FTB_SLH_LSB +: FV_FTB_SLH_W] = res_q ? fslh_q_v[ch_q] : c1_slh_q;
    ent[FV_FTB_DIDC_LSB +: FV_FTB_DIDC_W] = d_didc;
    ent[FV_FTB_DALPHA_LSB +: FV_FTB_DALPHA_W] = d_alpha;
    ent[FV_FTB_DBETA_LSB +: FV_FTB_DBETA_W] = d_beta;
    ent[FV_FTB_CQPO_LSB +: FV_FTB_CQPO_W] = e_cqpo;
    ent[FV_FTB_FNUM_LSB +: FV_FTB_FNUM_W] = e_fnum;
    ent[FV_FTB_POC_LSB +: FV_FTB_POC_W] = w_pic[FV_DSC_POC_LSB +: 8];
    ent[FV_FTB_IDRID_LSB +: FV_FTB_IDRID_W] = w_pic[FV_DSC_IDR_ID_LSB +: FV_DSC_IDR_ID_W];
    ent[FV_FTB_LEVEL_LSB +: FV_FTB_LEVEL_W] = e_lvl;
    ent[FV_FTB_STGB_LSB +: FV_FTB_STGB_W] = sch_reg_stg_base_v[ch_q];
    ent[FV_FTB_STGSZ_LSB +: FV_FTB_STGSZ_W] = sch_reg_stg_size_v[ch_q];
    ent[FV_FTB_DBSV_LSB +: FV_FTB_DBSV_W] = sch_reg_save_base_v[ch_q];
    ent[FV_FTB_RUNR_LSB] = res_q;
    ent[FV_FTB_RUNY0_LSB +: FV_FTB_RUNY0_W] = res_q ? seq_res_gy_v[ch_q] : {FV_MBY_W{1'b0}};
    ent[FV_FTB_FME_LSB] = res_q ? ffme_q[ch_q] : sch_reg_fme_en;
    ent[FV_FTB_STAB_LSB +: FV_FTB_STAB_W] = {dw_q[(FV_DSC_STAB_OFS/4)*32 +: 32], 8'd0};
    ent[FV_FTB_STABN_LSB +: FV_FTB_STABN_W] = dw_q[(FV_DSC_STAB_N_OFS/4)*32 +: 16];
    ent[FV_FTB_DIDX_LSB +: FV_FTB_DIDX_W] = sch_stat_tail_v[ch_q];
    // L0 and L1 are one picture when their luma buffers are one (resumed runs re-read it)
    ent[FV_FTB_SAMEREF_LSB] = (d_type == FV_DSC_TYPE_B[1:0]) && (dw_q[12*32 +: 32] ==
                                                                dw_q[16*32 +: 32]);
  end

  always @(posedge clk) begin
    if (st_q == S_DEC) begin
      ent_q <= ent;
    end
  end

  // ---- Descriptor word capture -------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_q  <= 1'b0;
      bcap_q <= {DSC_BW{1'b0}};
    end else begin
      cap_q  <= (st_q == S_READ);
      bcap_q <= beat_q;
    end
  end

  always @(posedge clk) begin
    if (cap_q) begin
      for (i7 = 0; i7 < NRD; i7 = i7 + 1) begin
        if (bcap_q == i7[DSC_BW-1:0]) begin
          dw_q[i7*WPB*32 +: WPB*32] <= dma_rd_data[WPB*32-1:0];
        end
      end
    end
  end

  // ---- Engine FSM --------------------------------------------------------------------------
  // The next run is prepared (descriptor read and checked) as soon as the sequencer has none. A
  // best-effort choice waits while a real-time frame waits that the arbiter does not offer yet
  // (its descriptor fetch is open, or its candidate is still in the comparator tree), and a
  // checked best-effort start commits only when its first MB would be dispatched at once
  // (at once from S_DEC, else S_WAIT until seq_disp_ok); it is given up if a real-time frame has
  // started to wait by then (in S_WAIT).
  // A real-time start commits at once: it is never given up.
  // A tag is free for the choice: any free tag for a real-time choice, and for a best-effort
  // one also the tag reserve (st_be_tag_ok). A best-effort choice held back by the reserve lets
  // the pre-checks run, as a busy sequencer does.
  reg  wait_rt_q;
  wire tag_ok = free_any && (arb_rt_vld || st_be_tag_ok);
  wire go = seq_need_run && tag_ok && pick_vld && (arb_rt_vld || !wait_rt_q);
  wire pc_go = !(seq_need_run && tag_ok) && pc_any;
  wire commit_ok = arb_cand[ch_q];  // the channel is still a candidate
  wire imm_take = st_imm_valid && st_imm_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_q   <= S_IDLE;
      ch_q   <= {FV_CH_W{1'b0}};
      res_q  <= 1'b0;
      pc_q   <= 1'b0;
      tag_q  <= {FV_TAG_W{1'b0}};
      beat_q <= {DSC_BW{1'b0}};
    end else begin
      case (st_q)
        S_IDLE: begin
          if (go) begin
            st_q   <= S_READ;
            ch_q   <= pick_ch;
            res_q  <= seq_pre[pick_ch];
            pc_q   <= 1'b0;
            tag_q  <= free_tag;
            beat_q <= {DSC_BW{1'b0}};
          end else if (pc_go) begin
            st_q   <= S_READ;
            ch_q   <= pc_ch;
            res_q  <= 1'b0;
            pc_q   <= 1'b1;
            beat_q <= {DSC_BW{1'b0}};
          end
        end
        S_READ: begin
          beat_q <= beat_q + 1'b1;
          if (beat_q == NRD[DSC_BW-1:0] - 1'b1) begin
            st_q <= S_LAST;
          end
        end
        S_LAST: st_q <= S_CHK1;
        S_CHK1: st_q <= S_CHK2;
        S_CHK2: st_q <= S_DEC;
        S_DEC: begin
          if (!commit_ok || (pc_q && (c2_code_q == FV_ST_OK))) begin
            st_q <= S_IDLE;
          end else if (res_q || (c2_code_q == FV_ST_OK)) begin
            if (sch_reg_class[ch_q] || (seq_disp_ok && !wait_rt_q)) begin
              st_q <= S_WRT;
            end else begin
              st_q <= S_WAIT;
            end
          end else begin
            st_q <= S_IMM;
          end
        end
        S_WAIT: begin
          if (!commit_ok || wait_rt_q || !seq_need_run) begin
            st_q <= S_IDLE;
          end else if (seq_disp_ok) begin
            st_q <= S_WRT;
          end
        end
        S_WRT:  st_q <= S_VLD;
        S_VLD:  st_q <= S_RUN;
        S_RUN:  st_q <= S_IDLE;
        default: begin
          if (imm_take) begin
            st_q <= S_IDLE;
          end
        end
      endcase
    end
  end

  // ---- Pre-check marks ---------------------------------------------------------------------
  // A mark lasts while the channel stays a new-frame candidate with the same descriptor: the
  // slot empties (status written, or dropped) only after the channel stops being one.
  wire pc_pass = (st_q == S_DEC) && pc_q && commit_ok && (c2_code_q == FV_ST_OK);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_q <= {NUM_CH{1'b0}};
    end else begin
      chk_q <= (chk_q & arb_cand & ~seq_pre) |
               ((pc_pass ? {{(NUM_CH - 1) {1'b0}}, 1'b1} : {NUM_CH{1'b0}}) << ch_q);
    end
  end

  // Waiting frames for the sequencer's run-end decision and the choice, registered. A real-time
  // channel waits from its doorbell: its descriptor fetch is open, or its fetched descriptor
  // makes it a new-frame candidate (checked or not yet). A best-effort frame waits only with a
  // descriptor that passed a pre-check, or preempted, so a failing best-effort descriptor never
  // causes a preemption, and only while the tag reserve lets a best-effort run start
  // (st_be_tag_ok, the running run's tag counted), so the quantum rule never ends a run for a
  // frame that could not start. No best-effort tag is taken while a run is in progress, so the
  // count does not rise between the run end and the waiting frame's choice.
  reg wait_be_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_rt_q <= 1'b0;
      wait_be_q <= 1'b0;
    end else begin
      wait_rt_q <= (((dma_fetch_open | (arb_cand & ~seq_pre)) & sch_reg_class) != {NUM_CH{1'b0}});
      wait_be_q <= st_be_tag_ok &&
                   ((((chk_q & ~seq_pre) | seq_pre) & arb_cand & ~sch_reg_class) != {NUM_CH{1'b0}});
    end
  end

  // ---- Per-channel sequence state updates --------------------------------------------------
  wire                       frm_commit = (st_q == S_WRT) && !res_q;  // a new frame starts
  wire                       imm_err = imm_take && (c2_code_q != FV_ST_SKIPPED_LATE);

  // Next state of the per-channel sequence state (NEED_IDR, frame_num, IDR size, PPS values)
  reg  [         NUM_CH-1:0] nidr_q_nx;
  reg  [       NUM_CH*8-1:0] fnum_q_nx;
  reg  [       NUM_CH*8-1:0] fcur_q_nx;
  reg  [NUM_CH*FV_MBX_W-1:0] iwm1_q_nx;
  reg  [NUM_CH*FV_MBY_W-1:0] ihm1_q_nx;
  reg  [       NUM_CH*8-1:0] lvl_q_nx;
  reg  [       NUM_CH*5-1:0] cqpo_q_nx;
  reg  [       NUM_CH*2-1:0] fslh_q_nx;
  reg  [       NUM_CH*2-1:0] frcm_q_nx;
  reg  [         NUM_CH-1:0] ffme_q_nx;
  reg  [         NUM_CH-1:0] en_d_q_nx;
  always @(*) begin
    nidr_q_nx = nidr_q;
    fnum_q_nx = fnum_q;
    fcur_q_nx = fcur_q;
    iwm1_q_nx = iwm1_q;
    ihm1_q_nx = ihm1_q;
    lvl_q_nx  = lvl_q;
    cqpo_q_nx = cqpo_q;
    fslh_q_nx = fslh_q;
    frcm_q_nx = frcm_q;
    ffme_q_nx = ffme_q;
    en_d_q_nx = en_d_q;
    en_d_q_nx = sch_reg_ch_en;
    for (i9 = 0; i9 < NUM_CH; i9 = i9 + 1) begin
      if (frm_commit && (ch_q == i9[FV_CH_W-1:0])) begin
        fcur_q_nx[i9*8 +: 8] = e_fnum;
        fnum_q_nx[i9*8 +: 8] = (d_type == FV_DSC_TYPE_B[1:0]) ? e_fnum : e_fnum + 8'd1;
        fslh_q_nx[i9*2 +: 2] = ent_q[FV_FTB_SLH_LSB +: FV_FTB_SLH_W];
        frcm_q_nx[i9*2 +: 2] = ent_q[FV_FTB_RCM_LSB +: FV_FTB_RCM_W];
        ffme_q_nx[i9]        = ent_q[FV_FTB_FME_LSB];
        lvl_q_nx[i9*8 +: 8]  = e_lvl;
        cqpo_q_nx[i9*5 +: 5] = e_cqpo;
        if (d_idr) begin
          nidr_q_nx[i9]                      = 1'b0;
          iwm1_q_nx[i9*FV_MBX_W +: FV_MBX_W] = ent_q[FV_FTB_MBWM1_LSB +: FV_FTB_MBWM1_W];
          ihm1_q_nx[i9*FV_MBY_W +: FV_MBY_W] = ent_q[FV_FTB_MBHM1_LSB +: FV_FTB_MBHM1_W];
        end
      end
      if ((imm_err && (ch_q == i9[FV_CH_W-1:0])) || ret_set_nidr[i9] ||
          (sch_reg_ch_en[i9] && !en_d_q[i9])) begin
        nidr_q_nx[i9] = 1'b1;
      end
      if (sch_reg_ch_en[i9] && !en_d_q[i9]) begin
        fnum_q_nx[i9*8 +: 8] = 8'd0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nidr_q <= {NUM_CH{1'b1}};
      fnum_q <= {(NUM_CH * 8) {1'b0}};
      fcur_q <= {(NUM_CH * 8) {1'b0}};
      iwm1_q <= {(NUM_CH * FV_MBX_W) {1'b0}};
      ihm1_q <= {(NUM_CH * FV_MBY_W) {1'b0}};
      lvl_q  <= {(NUM_CH * 8) {1'b0}};
      cqpo_q <= {(NUM_CH * 5) {1'b0}};
      fslh_q <= {(NUM_CH * 2) {1'b0}};
      frcm_q <= {(NUM_CH * 2) {1'b0}};
      ffme_q <= {NUM_CH{1'b0}};
      en_d_q <= {NUM_CH{1'b0}};
    end else begin
      nidr_q <= nidr_q_nx;
      fnum_q <= fnum_q_nx;
      fcur_q <= fcur_q_nx;
      iwm1_q <= iwm1_q_nx;
      ihm1_q <= ihm1_q_nx;
      lvl_q  <= lvl_q_nx;
      cqpo_q <= cqpo_q_nx;
      fslh_q <= fslh_q_nx;
      frcm_q <= frcm_q_nx;
      ffme_q <= ffme_q_nx;
      en_d_q <= en_d_q_nx;
    end
  end

  // ---- Outputs -----------------------------------------------------------------------------
  // The round-robin grant is held until taken: a best-effort choice is taken when it commits
  // (table write, or the immediate completion of its descriptor), not when it is given up.
  assign arb_be_take       = !pc_q && !sch_reg_class[ch_q] && ((st_q == S_WRT) || imm_take);
  assign dma_rd_en         = (st_q == S_READ);
  assign dma_rd_ch         = ch_q;
  assign dma_rd_beat       = beat_q;
  assign ft_wr_en          = (st_q == S_WRT);
  assign ft_wr_tag         = tag_q;
  assign ft_wr_data        = ent_q;
  assign st_run_valid      = (st_q == S_RUN);
  assign st_run_tag        = tag_q;
  assign st_run_ch         = ch_q;
  assign st_run_resume     = res_q;
  assign st_run_ent        = ent_q;
  assign st_frm_valid      = frm_commit;
  assign st_frm_dl         = w_dl;
  assign st_imm_valid      = (st_q == S_IMM);
  assign st_imm_ch         = ch_q;
  assign st_imm_code       = c2_code_q;
  assign st_imm_resp       = dma_slot_resp_v[ch_q];
  assign st_imm_addr       = (c2_code_q == FV_ST_BUS_ERR) ? c1_daddr_q : {FV_MEM_ADDR_W{1'b0}};
  assign st_imm_late       = (c2_code_q == FV_ST_SKIPPED_LATE);
  assign st_busy           = (st_q != S_IDLE);
  assign st_cur_ch         = ch_q;
  assign st_wait_rt        = wait_rt_q;
  assign st_wait_be        = wait_be_q;
  assign sch_stat_need_idr = nidr_q;

  wire st_unused = ^{c1_late_q[30:0], w_pic[31:24], w_ctrl, w_qp,
                       dw_q[7*32 +: 32], dw_q[11*32 +: 32], dw_q[14*32 +: 32],
                       dw_q[15*32 +: 32], dw_q[19*32 +: 32], dw_q[23*32 +: 32], c1_wmb_q,
                       c1_hmb_q};

endmodule
