// fv_sch_cmd: command processor of the channel scheduler (doc/sched.rst).
// Function: descriptor rings and status write-back (fv_sch_dma), channel choice (fv_sch_arb:
//   earliest deadline first for real-time, weighted round-robin for best-effort), frame start
//   and descriptor checks (fv_sch_start), the frame-parameter table (fv_sch_ftab), the MB
//   sequencer (fv_sch_seq) with the belt offsets (fv_sch_d16), retirement, abort and error
//   handling (fv_sch_ret), the deadline timer (fv_sch_timer) and the interrupt cause records
//   (fv_sch_ev). The register file (fv_sch_regs*) supplies the sch_reg_* copies and takes the
//   sch_stat_* values and sch_irq_ev records (doc/sched.rst, register file boundary). The
//   candidates: a new frame or a preempted one; a best-effort channel only while its next
//   group could start at once (seq_grp_rdy of the sequencer).
// Latency: doorbell to descriptor read request 3 cycles; last descriptor beat to the frame's
//   first MB command about 25 cycles plus the rate-control answer (doc/sched.rst, latencies).
// Handshakes: doc/interfaces.rst streams and events; every valid and payload is registered.
module fv_sch_cmd #(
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
  sch_reg_fme_en,
  sch_reg_soft_rst,
  sch_reg_tdiv,
  sch_reg_tdiv_wr,
  sch_reg_ch_en,
  sch_reg_abort,
  sch_reg_class,
  sch_reg_late_skip,
  sch_reg_quantum,
  sch_reg_desc_base,
  sch_reg_desc_size,
  sch_reg_desc_size_wr,
  sch_reg_desc_head,
  sch_reg_stg_base,
  sch_reg_stg_size,
  sch_reg_stg_cnt,
  sch_reg_save_base,
  sch_reg_level,
  sch_reg_cqpo,
  sch_reg_slice_h,
  sch_reg_rcm,
  sch_reg_bs_size,
  sch_reg_bs_size_wr,
  sch_reg_err_clr,
  sch_stat_tick,
  sch_stat_idle,
  sch_stat_tail,
  sch_stat_busy,
  sch_stat_need_idr,
  sch_stat_ring_stall,
  sch_stat_desc_empty,
  sch_stat_preempted,
  sch_stat_last_status,
  sch_stat_last_desc,
  sch_stat_bs_wr_ptr,
  sch_stat_err_addr,
  sch_stat_err_cli,
  sch_stat_err_resp,
  sch_stat_err_wr,
  sch_stat_err_vld,
  sch_stat_ref_bytes,
  sch_stat_dl_miss,
  sch_irq_ev_valid,
  sch_irq_ev_ready,
  sch_irq_ev_ch,
  sch_irq_ev_cause,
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
  mem_sch_err_valid,
  mem_sch_err_ready,
  mem_sch_err_data,
  sch_ftab,
  sch_ftab_vld,
  sch_abort,
  sch_src_mbc_valid,
  sch_src_mbc_ready,
  sch_src_mbc_data,
  src_sch_room2,
  sch_rfc_mbc_valid,
  sch_rfc_mbc_ready,
  sch_rfc_mbc_data,
  sch_nbr_mbc_valid,
  sch_nbr_mbc_ready,
  sch_nbr_mbc_data,
  sch_rfc_grp_valid,
  sch_rfc_grp_ready,
  sch_rfc_grp_data,
  sch_rc_rq_valid,
  sch_rc_rq_ready,
  sch_rc_rq_data,
  rc_sch_qp_valid,
  rc_sch_qp_ready,
  rc_sch_qp_data,
  nbr_sch_mot_valid,
  nbr_sch_mot_data,
  dbf_sch_done_valid,
  dbf_sch_done_tag,
  nbr_sch_done_valid,
  nbr_sch_done_tag,
  vlc_sch_ovf_valid,
  vlc_sch_ovf_tag,
  nal_sch_free_valid,
  nal_sch_free_ch,
  nal_sch_free_slot,
  nal_sch_sdn_valid,
  nal_sch_sdn_ready,
  nal_sch_sdn_data,
  nal_sch_stall_valid,
  nal_sch_stall_ch,
  rfc_sch_fill_valid,
  rfc_sch_fill_tag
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

  localparam integer ST_W = 8 + 4 + 2 + 1 + FV_MEM_ADDR_W + 32 + 16 + 32 + 32 + FV_RING_W + 1 +
                            FV_CH_W;                  // completion record
  localparam integer DSC_BW = $clog2(128 / FV_MEM_BEAT_B);
  localparam integer PW1 = FV_POS_W + 1;
  localparam integer AW = FV_MEM_ADDR_W;

  // Clock and reset
  input wire clk;  // core clock
  input wire rst_n;  // core reset, active low
  // Register copies (register file, core side)
  input wire sch_reg_en;  // CTRL.EN
  input wire sch_reg_fme_en;  // FME_ON
  input wire sch_reg_soft_rst;  // CTRL.SOFT_RST pending
  input wire [15:0] sch_reg_tdiv;  // TIMER_PRESCALE.DIV
  input wire sch_reg_tdiv_wr;  // pulse: TIMER_PRESCALE written
  input wire [NUM_CH-1:0] sch_reg_ch_en;  // CH_CTRL.EN
  input wire [NUM_CH-1:0] sch_reg_abort;  // pulse: CH_ABORT.ABORT written
  input wire [NUM_CH-1:0] sch_reg_class;  // CH_CLASS.CLASS
  input wire [NUM_CH-1:0] sch_reg_late_skip;  // CH_DL_POLICY.LATE_SKIP
  input wire [NUM_CH*8-1:0] sch_reg_quantum;  // CH_WRR_WEIGHT.QUANTUM
  input wire [NUM_CH*AW-1:0] sch_reg_desc_base;  // descriptor ring base, bytes
  input wire [NUM_CH*16-1:0] sch_reg_desc_size;  // CH_DESC_SIZE.ENTRIES
  input wire [NUM_CH-1:0] sch_reg_desc_size_wr;  // pulse: CH_DESC_SIZE written
  input wire [NUM_CH*16-1:0] sch_reg_desc_head;  // CH_DESC_HEAD
  input wire [NUM_CH*AW-1:0] sch_reg_stg_base;  // staging area base, bytes
  input wire [NUM_CH*FV_STG_SZ_W-1:0] sch_reg_stg_size;  // staging slot size, bytes
  input wire [NUM_CH*5-1:0] sch_reg_stg_cnt;  // CH_STG_SLOT_CNT.COUNT
  input wire [NUM_CH*AW-1:0] sch_reg_save_base;  // save area base, bytes
  input wire [NUM_CH*8-1:0] sch_reg_level;  // CH_STREAM.LEVEL_IDC
  input wire [NUM_CH*5-1:0] sch_reg_cqpo;  // CH_STREAM.CHROMA_QP_OFS
  input wire [NUM_CH*2-1:0] sch_reg_slice_h;  // CH_STREAM.SLICE_H
  input wire [NUM_CH*2-1:0] sch_reg_rcm;  // CH_RC_MODE.MODE
  input wire [NUM_CH*FV_RING_W-1:0] sch_reg_bs_size;  // CH_BS_SIZE, bytes
  input wire [NUM_CH-1:0] sch_reg_bs_size_wr;  // pulse: CH_BS_SIZE written
  input wire [NUM_CH-1:0] sch_reg_err_clr;  // pulse: CH_ERR_INFO.VALID W1C
  // Core-domain register values
  output wire [31:0] sch_stat_tick;  // TIMER.TICK
  output wire sch_stat_idle;  // nothing in flight here
  output wire [NUM_CH*16-1:0] sch_stat_tail;  // CH_DESC_TAIL
  output wire [NUM_CH-1:0] sch_stat_busy;  // CH_STATUS.BUSY
  output wire [NUM_CH-1:0] sch_stat_need_idr;  // CH_STATUS.NEED_IDR
  output wire [NUM_CH-1:0] sch_stat_ring_stall;  // CH_STATUS.RING_STALL
  output wire [NUM_CH-1:0] sch_stat_desc_empty;  // CH_STATUS.DESC_EMPTY
  output wire [NUM_CH-1:0] sch_stat_preempted;  // CH_STATUS.PREEMPTED
  output wire [NUM_CH*8-1:0] sch_stat_last_status;  // CH_STATUS.LAST_STATUS
  output wire [NUM_CH*16-1:0] sch_stat_last_desc;  // CH_STATUS.LAST_DESC
  output wire [NUM_CH*FV_RING_W-1:0] sch_stat_bs_wr_ptr;  // CH_BS_WR_PTR
  output wire [NUM_CH*AW-1:0] sch_stat_err_addr;  // CH_ERR_ADDR_HI, _LO
  output wire [NUM_CH*4-1:0] sch_stat_err_cli;  // CH_ERR_INFO.CLIENT
  output wire [NUM_CH*2-1:0] sch_stat_err_resp;  // CH_ERR_INFO.RESP
  output wire [NUM_CH-1:0] sch_stat_err_wr;  // CH_ERR_INFO.WRITE
  output wire [NUM_CH-1:0] sch_stat_err_vld;  // CH_ERR_INFO.VALID
  output wire [NUM_CH*32-1:0] sch_stat_ref_bytes;  // CH_REF_BYTES
  output wire [NUM_CH*16-1:0] sch_stat_dl_miss;  // CH_DL_MISS
  // Interrupt cause records
  output wire sch_irq_ev_valid;
  input wire sch_irq_ev_ready;
  output wire [FV_CH_W-1:0] sch_irq_ev_ch;
  output wire [5:0] sch_irq_ev_cause;
  // Memory port, client desc
  output wire desc_mem_ar_valid;
  input wire desc_mem_ar_ready;
  output wire [FV_MRQ_W-1:0] desc_mem_ar_data;
  input wire mem_desc_r_valid;
  output wire mem_desc_r_ready;
  input wire [FV_MEM_DATA_W-1:0] mem_desc_r_data;
  input wire mem_desc_r_last;
  input wire [FV_MRSP_W-1:0] mem_desc_r_resp;
  output wire desc_mem_aw_valid;
  input wire desc_mem_aw_ready;
  output wire [FV_MRQ_W-1:0] desc_mem_aw_data;
  output wire desc_mem_w_valid;
  input wire desc_mem_w_ready;
  output wire [FV_MEM_DATA_W-1:0] desc_mem_w_data;
  output wire [FV_MEM_STRB_W-1:0] desc_mem_w_strb;
  output wire desc_mem_w_last;
  input wire mem_desc_b_valid;
  input wire [FV_MRSP_W-1:0] mem_desc_b_resp;
  // Memory port error reports
  input wire mem_sch_err_valid;
  output wire mem_sch_err_ready;
  input wire [FV_MERR_W-1:0] mem_sch_err_data;
  // Frame-parameter table and aborts
  output wire [FV_TAG_N*FV_FTB_W-1:0] sch_ftab;
  output wire [FV_TAG_N-1:0] sch_ftab_vld;
  output wire [FV_TAG_N-1:0] sch_abort;
  // MB commands
  output wire sch_src_mbc_valid;
  input wire sch_src_mbc_ready;
  output wire [FV_MBH_W-1:0] sch_src_mbc_data;
  input wire src_sch_room2;  // src has at least two free source slots
  output wire sch_rfc_mbc_valid;
  input wire sch_rfc_mbc_ready;
  output wire [FV_MBH_W-1:0] sch_rfc_mbc_data;
  output wire sch_nbr_mbc_valid;
  input wire sch_nbr_mbc_ready;
  output wire [FV_MBH_W-1:0] sch_nbr_mbc_data;
  // Group-start event
  output wire sch_rfc_grp_valid;
  input wire sch_rfc_grp_ready;
  output wire [FV_GRP_W-1:0] sch_rfc_grp_data;
  // Rate control
  output wire sch_rc_rq_valid;
  input wire sch_rc_rq_ready;
  output wire [FV_RCQ_W-1:0] sch_rc_rq_data;
  input wire rc_sch_qp_valid;
  output wire rc_sch_qp_ready;
  input wire [FV_QP_W-1:0] rc_sch_qp_data;
  // Motion reports and done reports
  input wire nbr_sch_mot_valid;
  input wire [FV_MOT_W-1:0] nbr_sch_mot_data;
  input wire dbf_sch_done_valid;
  input wire [FV_TAG_W-1:0] dbf_sch_done_tag;
  input wire nbr_sch_done_valid;
  input wire [FV_TAG_W-1:0] nbr_sch_done_tag;
  // Entropy unit
  input wire vlc_sch_ovf_valid;
  input wire [FV_TAG_W-1:0] vlc_sch_ovf_tag;
  input wire nal_sch_free_valid;
  input wire [FV_CH_W-1:0] nal_sch_free_ch;
  input wire [FV_STG_SLOT_W-1:0] nal_sch_free_slot;
  input wire nal_sch_sdn_valid;
  output wire nal_sch_sdn_ready;
  input wire [FV_SDN_W-1:0] nal_sch_sdn_data;
  input wire nal_sch_stall_valid;
  input wire [FV_CH_W-1:0] nal_sch_stall_ch;
  // Reference traffic (fill engine)
  input wire rfc_sch_fill_valid;
  input wire [FV_TAG_W-1:0] rfc_sch_fill_tag;

  // ---- Internal connections ----------------------------------------------------------------
  wire [          NUM_CH-1:0] dma_slot_full;
  wire [          NUM_CH-1:0] dma_slot_err;
  wire [NUM_CH*FV_MRSP_W-1:0] dma_slot_resp;
  wire [       NUM_CH*32-1:0] dma_slot_dl;
  wire [          NUM_CH-1:0] dma_slot_clr;
  wire                        dma_rd_en;
  wire [         FV_CH_W-1:0] dma_rd_ch;
  wire [          DSC_BW-1:0] dma_rd_beat;
  wire [   FV_MEM_DATA_W-1:0] dma_rd_data;
  wire                        dma_st_valid;
  wire                        dma_st_ready;
  wire [            ST_W-1:0] dma_st_data;
  wire [          NUM_CH-1:0] dma_st_pend;
  wire [          NUM_CH-1:0] dma_fetch_open;
  wire                        dma_idle;
  wire                        dma_ev_valid;
  wire [         FV_CH_W-1:0] dma_ev_ch;
  wire [                 5:0] dma_ev_cause;
  wire [          NUM_CH-1:0] arb_cand;
  wire                        arb_rt_vld;
  wire [         FV_CH_W-1:0] arb_rt_ch;
  wire                        arb_be_vld;
  wire [         FV_CH_W-1:0] arb_be_ch;
  wire                        arb_be_take;
  wire                        st_run_valid;
  wire [        FV_TAG_W-1:0] st_run_tag;
  wire [         FV_CH_W-1:0] st_run_ch;
  wire                        st_run_resume;
  wire [        FV_FTB_W-1:0] st_run_ent;
  wire                        ft_wr_en;
  wire [        FV_TAG_W-1:0] ft_wr_tag;
  wire [        FV_FTB_W-1:0] ft_wr_data;
  wire [        FV_TAG_N-1:0] ft_busy;
  wire [        FV_TAG_N-1:0] ft_clr;
  wire [        FV_TAG_N-1:0] ft_abort_set;
  wire                        st_frm_valid;
  wire [                31:0] st_frm_dl;
  wire                        st_imm_valid;
  wire                        st_imm_ready;
  wire [         FV_CH_W-1:0] st_imm_ch;
  wire [                 7:0] st_imm_code;
  wire [       FV_MRSP_W-1:0] st_imm_resp;
  wire [              AW-1:0] st_imm_addr;
  wire                        st_imm_late;
  wire [          NUM_CH-1:0] ret_set_nidr;
  wire                        st_busy;
  wire                        st_wait_rt;
  wire                        st_wait_be;
  wire [         FV_CH_W-1:0] st_cur_ch;
  wire                        seq_need_run;
  wire                        seq_disp_ok;
  wire [          NUM_CH-1:0] seq_pre;
  wire [ NUM_CH*FV_MBY_W-1:0] seq_res_gy;
  wire [          NUM_CH-1:0] seq_grp_rdy;
  wire                        seq_arm_valid;
  wire [        FV_TAG_W-1:0] seq_arm_tag;
  wire [         FV_CH_W-1:0] seq_arm_ch;
  wire [        FV_POS_W-1:0] seq_arm_pos0;
  wire [             PW1-1:0] seq_arm_lim;
  wire                        seq_arm_zero;
  wire                        seq_end_valid;
  wire [        FV_TAG_W-1:0] seq_end_tag;
  wire                        seq_end_frm;
  wire [        NUM_CH*4-1:0] d16_l0;
  wire [        NUM_CH*4-1:0] d16_l1;
  wire [          NUM_CH-1:0] d16_ok;
  wire [          NUM_CH-1:0] ret_drop;
  wire [          NUM_CH-1:0] ret_act;
  wire [          NUM_CH-1:0] ret_abt;
  wire                        ret_idle;
  wire                        ev_b_valid;
  wire [         FV_CH_W-1:0] ev_b_ch;
  wire [                 5:0] ev_b_cause;
  wire                        ev_c_valid;
  wire [         FV_CH_W-1:0] ev_c_ch;
  wire [                 5:0] ev_c_cause;
  wire                        ev_d_valid;
  wire [         FV_CH_W-1:0] ev_d_ch;
  wire [                 5:0] ev_d_cause;
  wire [                31:0] sch_tick;

  // ---- Candidates: a new frame, or the resumption of a preempted one -----------------------
  // A best-effort channel is a candidate only while its next group could start at once
  // (seq_grp_rdy), so a best-effort run never waits before its first group; one that is not
  // ready does not count as waiting (st_wait_be) and gives way to every other candidate.
  genvar gc;
  generate
    for (gc = 0; gc < NUM_CH; gc = gc + 1) begin : g_cand
      assign arb_cand[gc] = !sch_reg_soft_rst && (sch_reg_class[gc] || seq_grp_rdy[gc]) &&
                            ((sch_reg_en && sch_reg_ch_en[gc] && dma_slot_full[gc] &&
                              !ret_act[gc] && !dma_st_pend[gc]) ||
                             (seq_pre[gc] && !ret_abt[gc]));
      // A fetched descriptor of a disabled channel that no frame uses is dropped, so that
      // software may rewrite the ring while the channel is disabled.
      assign dma_slot_clr[gc] = !sch_reg_ch_en[gc] && !ret_act[gc] && !dma_st_pend[gc] &&
                                !(st_busy && (st_cur_ch == gc[FV_CH_W-1:0]));
    end
  endgenerate

  assign sch_stat_tick      = sch_tick;
  assign sch_stat_idle      = ret_idle && dma_idle && !st_busy;
  assign sch_stat_preempted = seq_pre;

  // ---- Units -------------------------------------------------------------------------------
  fv_sch_timer u_timer (
    .clk            (clk),
    .rst_n          (rst_n),
    .sch_reg_tdiv   (sch_reg_tdiv),
    .sch_reg_tdiv_wr(sch_reg_tdiv_wr),
    .sch_tick       (sch_tick)
  );

  fv_sch_dma #(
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
    .FRAMES_IN_FLIGHT(FRAMES_IN_FLIGHT)
  ) u_dma (
    .clk                 (clk),
    .rst_n               (rst_n),
    .sch_reg_en          (sch_reg_en),
    .sch_reg_soft_rst    (sch_reg_soft_rst),
    .sch_reg_ch_en       (sch_reg_ch_en),
    .sch_reg_class       (sch_reg_class),
    .sch_reg_desc_base   (sch_reg_desc_base),
    .sch_reg_desc_size   (sch_reg_desc_size),
    .sch_reg_desc_size_wr(sch_reg_desc_size_wr),
    .sch_reg_desc_head   (sch_reg_desc_head),
    .dma_slot_clr        (dma_slot_clr),
    .desc_mem_ar_valid   (desc_mem_ar_valid),
    .desc_mem_ar_ready   (desc_mem_ar_ready),
    .desc_mem_ar_data    (desc_mem_ar_data),
    .mem_desc_r_valid    (mem_desc_r_valid),
    .mem_desc_r_ready    (mem_desc_r_ready),
    .mem_desc_r_data     (mem_desc_r_data),
    .mem_desc_r_last     (mem_desc_r_last),
    .mem_desc_r_resp     (mem_desc_r_resp),
    .desc_mem_aw_valid   (desc_mem_aw_valid),
    .desc_mem_aw_ready   (desc_mem_aw_ready),
    .desc_mem_aw_data    (desc_mem_aw_data),
    .desc_mem_w_valid    (desc_mem_w_valid),
    .desc_mem_w_ready    (desc_mem_w_ready),
    .desc_mem_w_data     (desc_mem_w_data),
    .desc_mem_w_strb     (desc_mem_w_strb),
    .desc_mem_w_last     (desc_mem_w_last),
    .mem_desc_b_valid    (mem_desc_b_valid),
    .mem_desc_b_resp     (mem_desc_b_resp),
    .dma_slot_full       (dma_slot_full),
    .dma_slot_err        (dma_slot_err),
    .dma_slot_resp       (dma_slot_resp),
    .dma_slot_dl         (dma_slot_dl),
    .dma_rd_en           (dma_rd_en),
    .dma_rd_ch           (dma_rd_ch),
    .dma_rd_beat         (dma_rd_beat),
    .dma_rd_data         (dma_rd_data),
    .dma_st_valid        (dma_st_valid),
    .dma_st_ready        (dma_st_ready),
    .dma_st_data         (dma_st_data),
    .dma_st_pend         (dma_st_pend),
    .dma_fetch_open      (dma_fetch_open),
    .sch_stat_tail       (sch_stat_tail),
    .sch_stat_desc_empty (sch_stat_desc_empty),
    .sch_stat_last_status(sch_stat_last_status),
    .sch_stat_last_desc  (sch_stat_last_desc),
    .sch_stat_dl_miss    (sch_stat_dl_miss),
    .dma_idle            (dma_idle),
    .dma_ev_valid        (dma_ev_valid),
    .dma_ev_ch           (dma_ev_ch),
    .dma_ev_cause        (dma_ev_cause)
  );

  fv_sch_arb #(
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
    .FRAMES_IN_FLIGHT(FRAMES_IN_FLIGHT)
  ) u_arb (
    .clk        (clk),
    .rst_n      (rst_n),
    .arb_cand   (arb_cand),
    .arb_cls    (sch_reg_class),
    .arb_dl     (dma_slot_dl),
    .arb_rt_vld (arb_rt_vld),
    .arb_rt_ch  (arb_rt_ch),
    .arb_be_vld (arb_be_vld),
    .arb_be_ch  (arb_be_ch),
    .arb_be_take(arb_be_take)
  );

  fv_sch_start #(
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
    .FRAMES_IN_FLIGHT(FRAMES_IN_FLIGHT)
  ) u_start (
    .clk              (clk),
    .rst_n            (rst_n),
    .sch_reg_ch_en    (sch_reg_ch_en),
    .sch_reg_class    (sch_reg_class),
    .sch_reg_late_skip(sch_reg_late_skip),
    .sch_reg_level    (sch_reg_level),
    .sch_reg_cqpo     (sch_reg_cqpo),
    .sch_reg_slice_h  (sch_reg_slice_h),
    .sch_reg_rcm      (sch_reg_rcm),
    .sch_reg_desc_base(sch_reg_desc_base),
    .sch_reg_stg_base (sch_reg_stg_base),
    .sch_reg_stg_size (sch_reg_stg_size),
    .sch_reg_save_base(sch_reg_save_base),
    .sch_reg_fme_en   (sch_reg_fme_en),
    .sch_tick         (sch_tick),
    .arb_cand         (arb_cand),
    .arb_rt_vld       (arb_rt_vld),
    .arb_rt_ch        (arb_rt_ch),
    .arb_be_vld       (arb_be_vld),
    .arb_be_ch        (arb_be_ch),
    .arb_be_take      (arb_be_take),
    .dma_slot_err     (dma_slot_err),
    .dma_slot_resp    (dma_slot_resp),
    .dma_fetch_open   (dma_fetch_open),
    .sch_stat_tail    (sch_stat_tail),
    .dma_rd_en        (dma_rd_en),
    .dma_rd_ch        (dma_rd_ch),
    .dma_rd_beat      (dma_rd_beat),
    .dma_rd_data      (dma_rd_data),
    .seq_need_run     (seq_need_run),
    .seq_disp_ok      (seq_disp_ok),
    .seq_pre          (seq_pre),
    .seq_res_gy       (seq_res_gy),
    .st_run_valid     (st_run_valid),
    .st_run_tag       (st_run_tag),
    .st_run_ch        (st_run_ch),
    .st_run_resume    (st_run_resume),
    .st_run_ent       (st_run_ent),
    .ft_busy          (ft_busy),
    .ft_wr_en         (ft_wr_en),
    .ft_wr_tag        (ft_wr_tag),
    .ft_wr_data       (ft_wr_data),
    .st_frm_valid     (st_frm_valid),
    .st_frm_dl        (st_frm_dl),
    .st_imm_valid     (st_imm_valid),
    .st_imm_ready     (st_imm_ready),
    .st_imm_ch        (st_imm_ch),
    .st_imm_code      (st_imm_code),
    .st_imm_resp      (st_imm_resp),
    .st_imm_addr      (st_imm_addr),
    .st_imm_late      (st_imm_late),
    .ret_set_nidr     (ret_set_nidr),
    .st_busy          (st_busy),
    .st_cur_ch        (st_cur_ch),
    .st_wait_rt       (st_wait_rt),
    .st_wait_be       (st_wait_be),
    .sch_stat_need_idr(sch_stat_need_idr)
  );

  fv_sch_ftab #(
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
    .FRAMES_IN_FLIGHT(FRAMES_IN_FLIGHT)
  ) u_ftab (
    .clk         (clk),
    .rst_n       (rst_n),
    .ft_wr_en    (ft_wr_en),
    .ft_wr_tag   (ft_wr_tag),
    .ft_wr_data  (ft_wr_data),
    .ft_clr      (ft_clr),
    .ft_abort_set(ft_abort_set),
    .sch_ftab    (sch_ftab),
    .sch_ftab_vld(sch_ftab_vld),
    .sch_abort   (sch_abort),
    .ft_busy     (ft_busy)
  );

  fv_sch_seq #(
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
    .FRAMES_IN_FLIGHT(FRAMES_IN_FLIGHT)
  ) u_seq (
    .clk               (clk),
    .rst_n             (rst_n),
    .sch_reg_soft_rst  (sch_reg_soft_rst),
    .sch_reg_quantum   (sch_reg_quantum),
    .sch_reg_stg_cnt   (sch_reg_stg_cnt),
    .sch_reg_ch_en     (sch_reg_ch_en),
    .sch_reg_class     (sch_reg_class),
    .st_wait_rt        (st_wait_rt),
    .st_wait_be        (st_wait_be),
    .st_run_valid      (st_run_valid),
    .st_run_tag        (st_run_tag),
    .st_run_ch         (st_run_ch),
    .st_run_resume     (st_run_resume),
    .st_run_ent        (st_run_ent),
    .seq_need_run      (seq_need_run),
    .seq_disp_ok       (seq_disp_ok),
    .sch_abort         (sch_abort),
    .ret_drop          (ret_drop),
    .nal_sch_free_valid(nal_sch_free_valid),
    .nal_sch_free_ch   (nal_sch_free_ch),
    .nal_sch_free_slot (nal_sch_free_slot),
    .d16_l0            (d16_l0),
    .d16_l1            (d16_l1),
    .d16_ok            (d16_ok),
    .seq_arm_valid     (seq_arm_valid),
    .seq_arm_tag       (seq_arm_tag),
    .seq_arm_ch        (seq_arm_ch),
    .seq_arm_pos0      (seq_arm_pos0),
    .seq_arm_lim       (seq_arm_lim),
    .seq_arm_zero      (seq_arm_zero),
    .sch_src_mbc_valid (sch_src_mbc_valid),
    .sch_src_mbc_ready (sch_src_mbc_ready),
    .sch_src_mbc_data  (sch_src_mbc_data),
    .src_sch_room2     (src_sch_room2),
    .sch_rfc_mbc_valid (sch_rfc_mbc_valid),
    .sch_rfc_mbc_ready (sch_rfc_mbc_ready),
    .sch_rfc_mbc_data  (sch_rfc_mbc_data),
    .sch_nbr_mbc_valid (sch_nbr_mbc_valid),
    .sch_nbr_mbc_ready (sch_nbr_mbc_ready),
    .sch_nbr_mbc_data  (sch_nbr_mbc_data),
    .sch_rfc_grp_valid (sch_rfc_grp_valid),
    .sch_rfc_grp_ready (sch_rfc_grp_ready),
    .sch_rfc_grp_data  (sch_rfc_grp_data),
    .sch_rc_rq_valid   (sch_rc_rq_valid),
    .sch_rc_rq_ready   (sch_rc_rq_ready),
    .sch_rc_rq_data    (sch_rc_rq_data),
    .rc_sch_qp_valid   (rc_sch_qp_valid),
    .rc_sch_qp_ready   (rc_sch_qp_ready),
    .rc_sch_qp_data    (rc_sch_qp_data),
    .seq_end_valid     (seq_end_valid),
    .seq_end_tag       (seq_end_tag),
    .seq_end_frm       (seq_end_frm),
    .seq_pre           (seq_pre),
    .seq_res_gy        (seq_res_gy),
    .seq_grp_rdy       (seq_grp_rdy)
  );

  fv_sch_d16 #(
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
    .FRAMES_IN_FLIGHT(FRAMES_IN_FLIGHT)
  ) u_d16 (
    .clk              (clk),
    .rst_n            (rst_n),
    .seq_arm_valid    (seq_arm_valid),
    .seq_arm_tag      (seq_arm_tag),
    .seq_arm_ch       (seq_arm_ch),
    .seq_arm_pos0     (seq_arm_pos0),
    .seq_arm_lim      (seq_arm_lim),
    .seq_arm_zero     (seq_arm_zero),
    .nbr_sch_mot_valid(nbr_sch_mot_valid),
    .nbr_sch_mot_data (nbr_sch_mot_data),
    .d16_l0           (d16_l0),
    .d16_l1           (d16_l1),
    .d16_ok           (d16_ok)
  );

  fv_sch_ret #(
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
    .FRAMES_IN_FLIGHT(FRAMES_IN_FLIGHT)
  ) u_ret (
    .clk                (clk),
    .rst_n              (rst_n),
    .sch_tick           (sch_tick),
    .sch_reg_class      (sch_reg_class),
    .sch_reg_abort      (sch_reg_abort),
    .sch_reg_soft_rst   (sch_reg_soft_rst),
    .sch_reg_err_clr    (sch_reg_err_clr),
    .sch_reg_bs_size_wr (sch_reg_bs_size_wr),
    .sch_reg_bs_size    (sch_reg_bs_size),
    .st_frm_valid       (st_frm_valid),
    .st_frm_dl          (st_frm_dl),
    .st_run_valid       (st_run_valid),
    .st_run_tag         (st_run_tag),
    .st_run_ch          (st_run_ch),
    .st_busy            (st_busy),
    .st_cur_ch          (st_cur_ch),
    .st_imm_valid       (st_imm_valid),
    .st_imm_ready       (st_imm_ready),
    .st_imm_ch          (st_imm_ch),
    .st_imm_code        (st_imm_code),
    .st_imm_resp        (st_imm_resp),
    .st_imm_addr        (st_imm_addr),
    .st_imm_late        (st_imm_late),
    .ret_set_nidr       (ret_set_nidr),
    .seq_end_valid      (seq_end_valid),
    .seq_end_tag        (seq_end_tag),
    .seq_end_frm        (seq_end_frm),
    .seq_pre            (seq_pre),
    .ret_drop           (ret_drop),
    .sch_src_mbc_valid  (sch_src_mbc_valid),
    .sch_src_mbc_ready  (sch_src_mbc_ready),
    .sch_src_mbc_data   (sch_src_mbc_data),
    .dbf_sch_done_valid (dbf_sch_done_valid),
    .dbf_sch_done_tag   (dbf_sch_done_tag),
    .nbr_sch_done_valid (nbr_sch_done_valid),
    .nbr_sch_done_tag   (nbr_sch_done_tag),
    .nal_sch_sdn_valid  (nal_sch_sdn_valid),
    .nal_sch_sdn_ready  (nal_sch_sdn_ready),
    .nal_sch_sdn_data   (nal_sch_sdn_data),
    .nal_sch_stall_valid(nal_sch_stall_valid),
    .nal_sch_stall_ch   (nal_sch_stall_ch),
    .mem_sch_err_valid  (mem_sch_err_valid),
    .mem_sch_err_ready  (mem_sch_err_ready),
    .mem_sch_err_data   (mem_sch_err_data),
    .vlc_sch_ovf_valid  (vlc_sch_ovf_valid),
    .vlc_sch_ovf_tag    (vlc_sch_ovf_tag),
    .rfc_sch_fill_valid (rfc_sch_fill_valid),
    .rfc_sch_fill_tag   (rfc_sch_fill_tag),
    .ft_clr             (ft_clr),
    .ft_abort_set       (ft_abort_set),
    .dma_st_valid       (dma_st_valid),
    .dma_st_ready       (dma_st_ready),
    .dma_st_data        (dma_st_data),
    .dma_st_pend        (dma_st_pend),
    .ev_b_valid         (ev_b_valid),
    .ev_b_ch            (ev_b_ch),
    .ev_b_cause         (ev_b_cause),
    .ev_c_valid         (ev_c_valid),
    .ev_c_ch            (ev_c_ch),
    .ev_c_cause         (ev_c_cause),
    .ev_d_valid         (ev_d_valid),
    .ev_d_ch            (ev_d_ch),
    .ev_d_cause         (ev_d_cause),
    .ret_act            (ret_act),
    .ret_abt            (ret_abt),
    .ret_idle           (ret_idle),
    .sch_stat_busy      (sch_stat_busy),
    .sch_stat_ring_stall(sch_stat_ring_stall),
    .sch_stat_bs_wr_ptr (sch_stat_bs_wr_ptr),
    .sch_stat_err_addr  (sch_stat_err_addr),
    .sch_stat_err_cli   (sch_stat_err_cli),
    .sch_stat_err_resp  (sch_stat_err_resp),
    .sch_stat_err_wr    (sch_stat_err_wr),
    .sch_stat_err_vld   (sch_stat_err_vld),
    .sch_stat_ref_bytes (sch_stat_ref_bytes)
  );

  fv_sch_ev #(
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
    .FRAMES_IN_FLIGHT(FRAMES_IN_FLIGHT)
  ) u_ev (
    .clk             (clk),
    .rst_n           (rst_n),
    .ev_a_valid      (dma_ev_valid),
    .ev_a_ch         (dma_ev_ch),
    .ev_a_cause      (dma_ev_cause),
    .ev_b_valid      (ev_b_valid),
    .ev_b_ch         (ev_b_ch),
    .ev_b_cause      (ev_b_cause),
    .ev_c_valid      (ev_c_valid),
    .ev_c_ch         (ev_c_ch),
    .ev_c_cause      (ev_c_cause),
    .ev_d_valid      (ev_d_valid),
    .ev_d_ch         (ev_d_ch),
    .ev_d_cause      (ev_d_cause),
    .sch_irq_ev_valid(sch_irq_ev_valid),
    .sch_irq_ev_ready(sch_irq_ev_ready),
    .sch_irq_ev_ch   (sch_irq_ev_ch),
    .sch_irq_ev_cause(sch_irq_ev_cause)
  );

endmodule
