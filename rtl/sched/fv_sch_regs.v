// fv_sch_regs: register file, APB-to-core crossing and interrupts of the channel scheduler.
// Function: APB4 slave (fv_sch_apb) with the APB-domain shadow store (fv_sch_regs_apb) and the
//   interrupt block (fv_sch_irq, irq output); core-domain request service and soft-reset
//   sequencer (fv_sch_regs_core), shadow copies (fv_sch_regs_copy, the sch_reg_* outputs) and
//   interrupt event merge (fv_sch_irq_ev). Three fv_sync_handshake crossings: requests APB to
//   core, responses core to APB, event records core to APB. doc/sched_regs.rst is the
//   microarchitecture, doc/sched.rst (register file boundary) the contract with the command
//   processor, doc/registers.rst the register map.
// Latency: apb registers and shadow reads complete without wait states; shadow writes and
//   core-register accesses with 3 to 6 PCLK wait states at the stated clocks; an event
//   record sets its status bits 3 to 5 PCLK cycles after the command processor offers it.
// Handshakes: APB4; sch_irq_ev valid/ready (always ready); sch_reg_* levels and _wr pulses.
// Resets: rst_n is the hard core reset (not the soft reset this block requests on
//   sch_srst_req); apb_rst_n the APB reset. Both are asserted together.
module fv_sch_regs #(
  parameter integer NUM_CH = 8,  // configuration constants (fv_cfg_*.vh)
  parameter integer MAX_WIDTH = 4096,
  parameter integer MAX_HEIGHT = 2304,
  parameter integer P_SR_X = 128,
  parameter integer P_SR_Y = 64,
  parameter integer B_SR_X = 64,
  parameter integer B_SR_Y = 32,
  parameter integer IME_CAND = 16,
  parameter integer RFC_BANKS = 16,
  parameter integer BELT_BYTES = 131072,
  parameter integer P_BELT_ROWS = 256,
  parameter integer P_BELT_COLS = 512,
  parameter integer B_BELT_ROWS = 160,
  parameter integer B_BELT_COLS = 400,
  parameter integer GROUP_ROWS = 4,
  parameter integer GROUP_SKEW = 2,
  parameter integer ROWS_IN_TURN = 0,
  parameter integer AXI_DATA_W = 128,
  parameter integer AXI_ADDR_W = 40,
  parameter integer AXI_ID_W = 4,
  parameter integer MAX_RD_OUT = 32,
  parameter integer MAX_WR_OUT = 16,
  parameter integer FRAMES_IN_FLIGHT = 4,
  parameter integer FME_EN = 1,  // 1: fractional search built
  parameter integer APB_ADDR_W = 16,  // PADDR width, 12 to 32
  // Derived widths: leave at their defaults (checked below)
  parameter integer CH_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1,
  parameter integer ADDR_W = AXI_ADDR_W
) (
  // APB clock domain
  input  wire                     apb_clk,               // PCLK
  input  wire                     apb_rst_n,             // APB reset (synchronized)
  // APB4 slave
  input  wire                     PSEL,
  input  wire                     PENABLE,
  input  wire                     PWRITE,
  input  wire [   APB_ADDR_W-1:0] PADDR,
  input  wire [             31:0] PWDATA,
  input  wire [              3:0] PSTRB,
  input  wire [              2:0] PPROT,
  output wire [             31:0] PRDATA,
  output wire                     PREADY,
  output wire                     PSLVERR,
  // Interrupt (APB domain, level, active high)
  output wire                     irq,
  // Core clock domain
  input  wire                     clk,                   // core clock
  input  wire                     rst_n,                 // hard core reset (synchronized)
  // Soft reset of the core units and the AXI domain
  output wire                     sch_srst_req,          // register: assert those resets
  // Register copies to the command processor (doc/sched.rst, register file boundary)
  output wire                     sch_reg_en,
  output wire                     sch_reg_fme_en,
  output wire                     sch_reg_soft_rst,
  output wire [             15:0] sch_reg_tdiv,
  output wire                     sch_reg_tdiv_wr,
  output wire [       NUM_CH-1:0] sch_reg_ch_en,
  output wire [       NUM_CH-1:0] sch_reg_abort,
  output wire [       NUM_CH-1:0] sch_reg_class,
  output wire [       NUM_CH-1:0] sch_reg_late_skip,
  output wire [     NUM_CH*8-1:0] sch_reg_quantum,
  output wire [NUM_CH*ADDR_W-1:0] sch_reg_desc_base,
  output wire [    NUM_CH*16-1:0] sch_reg_desc_size,
  output wire [       NUM_CH-1:0] sch_reg_desc_size_wr,
  output wire [    NUM_CH*16-1:0] sch_reg_desc_head,
  output wire [NUM_CH*ADDR_W-1:0] sch_reg_stg_base,
  output wire [    NUM_CH*20-1:0] sch_reg_stg_size,
  output wire [     NUM_CH*5-1:0] sch_reg_stg_cnt,
  output wire [NUM_CH*ADDR_W-1:0] sch_reg_save_base,
  output wire [     NUM_CH*8-1:0] sch_reg_level,
  output wire [     NUM_CH*5-1:0] sch_reg_cqpo,
  output wire [     NUM_CH*2-1:0] sch_reg_slice_h,
  output wire [     NUM_CH*2-1:0] sch_reg_rcm,
  output wire [       NUM_CH-1:0] sch_reg_bs_size_wr,
  output wire [       NUM_CH-1:0] sch_reg_err_clr,
  // Register copies to the memory port
  output wire [     NUM_CH*4-1:0] sch_reg_qos,
  output wire [    NUM_CH*16-1:0] sch_reg_rate,
  output wire [    NUM_CH*24-1:0] sch_reg_depth,
  output wire [       NUM_CH-1:0] sch_reg_depth_wr,
  // Register copies to the NAL packer
  output wire [NUM_CH*ADDR_W-1:0] sch_reg_bs_base,
  output wire [    NUM_CH*28-1:0] sch_reg_bs_size,
  output wire [    NUM_CH*28-1:0] sch_reg_bs_rd_ptr,
  // Register copies to rate control
  output wire [     NUM_CH*6-1:0] sch_reg_rc_qp_i,
  output wire [     NUM_CH*6-1:0] sch_reg_rc_qp_p,
  output wire [     NUM_CH*6-1:0] sch_reg_rc_qp_b,
  output wire [     NUM_CH*6-1:0] sch_reg_rc_qp_min,
  output wire [     NUM_CH*6-1:0] sch_reg_rc_qp_max,
  output wire [     NUM_CH*4-1:0] sch_reg_rc_dqp_row,
  output wire [    NUM_CH*24-1:0] sch_reg_rc_tgt_i,
  output wire [    NUM_CH*24-1:0] sch_reg_rc_tgt_p,
  output wire [    NUM_CH*24-1:0] sch_reg_rc_tgt_b,
  output wire [    NUM_CH*24-1:0] sch_reg_rc_gain,
  // Core-domain register values (command processor, memory port)
  input  wire [             31:0] sch_stat_tick,
  input  wire                     sch_stat_idle,
  input  wire                     mem_idle,
  input  wire [    NUM_CH*16-1:0] sch_stat_tail,
  input  wire [       NUM_CH-1:0] sch_stat_busy,
  input  wire [       NUM_CH-1:0] sch_stat_need_idr,
  input  wire [       NUM_CH-1:0] sch_stat_ring_stall,
  input  wire [       NUM_CH-1:0] sch_stat_desc_empty,
  input  wire [       NUM_CH-1:0] sch_stat_preempted,
  input  wire [     NUM_CH*8-1:0] sch_stat_last_status,
  input  wire [    NUM_CH*16-1:0] sch_stat_last_desc,
  input  wire [    NUM_CH*28-1:0] sch_stat_bs_wr_ptr,
  input  wire [NUM_CH*ADDR_W-1:0] sch_stat_err_addr,
  input  wire [     NUM_CH*4-1:0] sch_stat_err_cli,
  input  wire [     NUM_CH*2-1:0] sch_stat_err_resp,
  input  wire [       NUM_CH-1:0] sch_stat_err_wr,
  input  wire [       NUM_CH-1:0] sch_stat_err_vld,
  input  wire [    NUM_CH*32-1:0] sch_stat_ref_bytes,
  input  wire [    NUM_CH*16-1:0] sch_stat_dl_miss,
  // Interrupt events from the command processor
  input  wire                     sch_irq_ev_valid,
  output wire                     sch_irq_ev_ready,
  input  wire [         CH_W-1:0] sch_irq_ev_ch,
  input  wire [              5:0] sch_irq_ev_cause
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

  `include "fv_cfg_derived.vh"
  `include "fv_defs.vh"
  `include "fv_if.vh"
  `include "fv_belt.vh"
  `include "fv_regs.vh"

  localparam integer NCAUSE = 6;  // interrupt causes per channel
  localparam integer REQ_W = 1 + 1 + CH_W + 6 + 32;  // {wr, glb, ch, ofs, data}
  localparam integer RSP_W = 1 + 32;  // {err, rdata}
  localparam integer EV_W = 1 + CH_W + NCAUSE;  // {soft-reset done, ch, causes}

  // ---------------------------------------------------------------- configuration words
  function [31:0] fld;
    input integer value;
    input integer lsb;
    input integer width;
    begin
      fld = (value[31:0] & ((32'd1 << width) - 32'd1)) << lsb;
    end
  endfunction

  function integer fits;
    input integer value;
    input integer width;
    begin
      fits = (value >= 0 && value < (1 << width)) ? 1 : 0;
    end
  endfunction

  localparam [31:0] CFG0_WORD = fld(
    NUM_CH, FV_CFG0_NUM_CH_LSB, FV_CFG0_NUM_CH_W
  ) | fld(
    FRAMES_IN_FLIGHT, FV_CFG0_FRAMES_IN_FLIGHT_LSB, FV_CFG0_FRAMES_IN_FLIGHT_W
  ) | fld(
    ROWS_IN_TURN, FV_CFG0_ROWS_IN_TURN_LSB, FV_CFG0_ROWS_IN_TURN_W
  ) | fld(
    GROUP_ROWS, FV_CFG0_GROUP_ROWS_LSB, FV_CFG0_GROUP_ROWS_W
  ) | fld(
    MAX_WIDTH, FV_CFG0_MAX_WIDTH_LSB, FV_CFG0_MAX_WIDTH_W
  );
  localparam [31:0] CFG1_WORD = fld(
    MAX_HEIGHT, FV_CFG1_MAX_HEIGHT_LSB, FV_CFG1_MAX_HEIGHT_W
  ) | fld(
    GROUP_SKEW, FV_CFG1_GROUP_SKEW_LSB, FV_CFG1_GROUP_SKEW_W
  ) | fld(
    P_SR_X, FV_CFG1_P_SR_X_LSB, FV_CFG1_P_SR_X_W
  ) | fld(
    P_SR_Y, FV_CFG1_P_SR_Y_LSB, FV_CFG1_P_SR_Y_W
  );
  localparam [31:0] CFG2_WORD = fld(
    B_SR_X, FV_CFG2_B_SR_X_LSB, FV_CFG2_B_SR_X_W
  ) | fld(
    B_SR_Y, FV_CFG2_B_SR_Y_LSB, FV_CFG2_B_SR_Y_W
  ) | fld(
    IME_CAND, FV_CFG2_IME_CAND_LSB, FV_CFG2_IME_CAND_W
  ) | fld(
    RFC_BANKS, FV_CFG2_RFC_BANKS_LSB, FV_CFG2_RFC_BANKS_W
  );
  localparam [31:0] CFG3_WORD = fld(
    AXI_DATA_W, FV_CFG3_AXI_DATA_W_LSB, FV_CFG3_AXI_DATA_W_W
  ) | fld(
    AXI_ADDR_W, FV_CFG3_AXI_ADDR_W_LSB, FV_CFG3_AXI_ADDR_W_W
  ) | fld(
    MAX_RD_OUT, FV_CFG3_MAX_RD_OUT_LSB, FV_CFG3_MAX_RD_OUT_W
  ) | fld(
    MAX_WR_OUT, FV_CFG3_MAX_WR_OUT_LSB, FV_CFG3_MAX_WR_OUT_W
  );
  localparam [31:0] CFG4_WORD = fld(BELT_BYTES / 1024, FV_CFG4_BELT_KB_LSB, FV_CFG4_BELT_KB_W);

  // Every configuration value must fit its CFG field, unchanged.
  localparam integer CFG_FIT = fits(
    NUM_CH, FV_CFG0_NUM_CH_W
  ) * fits(
    FRAMES_IN_FLIGHT, FV_CFG0_FRAMES_IN_FLIGHT_W
  ) * fits(
    ROWS_IN_TURN, FV_CFG0_ROWS_IN_TURN_W
  ) * fits(
    GROUP_ROWS, FV_CFG0_GROUP_ROWS_W
  ) * fits(
    MAX_WIDTH, FV_CFG0_MAX_WIDTH_W
  ) * fits(
    MAX_HEIGHT, FV_CFG1_MAX_HEIGHT_W
  ) * fits(
    GROUP_SKEW, FV_CFG1_GROUP_SKEW_W
  ) * fits(
    P_SR_X, FV_CFG1_P_SR_X_W
  ) * fits(
    P_SR_Y, FV_CFG1_P_SR_Y_W
  ) * fits(
    B_SR_X, FV_CFG2_B_SR_X_W
  ) * fits(
    B_SR_Y, FV_CFG2_B_SR_Y_W
  ) * fits(
    IME_CAND, FV_CFG2_IME_CAND_W
  ) * fits(
    RFC_BANKS, FV_CFG2_RFC_BANKS_W
  ) * fits(
    AXI_DATA_W, FV_CFG3_AXI_DATA_W_W
  ) * fits(
    AXI_ADDR_W, FV_CFG3_AXI_ADDR_W_W
  ) * fits(
    MAX_RD_OUT, FV_CFG3_MAX_RD_OUT_W
  ) * fits(
    MAX_WR_OUT, FV_CFG3_MAX_WR_OUT_W
  ) * fits(
    BELT_BYTES / 1024, FV_CFG4_BELT_KB_W
  );

  // Elaboration-time parameter checks
  generate
    if (NUM_CH < 1 || NUM_CH > FV_IRQ_SUMMARY_PEND_W) begin : g_bad_num_ch
      $error("fv_sch_regs: NUM_CH must lie in 1..8");
      fv_sch_regs_illegal_parameter u_stop ();
    end
    if (CFG_FIT != 1 || BELT_BYTES % 1024 != 0) begin : g_bad_cfg_field
      $error("fv_sch_regs: a configuration value does not fit its CFG0..CFG4 field");
      fv_sch_regs_illegal_parameter u_stop ();
    end
    if (CH_W != FV_CH_W || ADDR_W != FV_MEM_ADDR_W || ADDR_W < 32 ||
        ADDR_W > 40) begin : g_bad_widths
      $error("fv_sch_regs: CH_W and ADDR_W must keep their defaults; ADDR_W in 32..40");
      fv_sch_regs_illegal_parameter u_stop ();
    end
    if (FV_STG_SZ_W != 20 || FV_RING_W != 28) begin : g_bad_field_widths
      $error("fv_sch_regs: staging size and ring offset widths must match the register map");
      fv_sch_regs_illegal_parameter u_stop ();
    end
    if (FME_EN != 0 && FME_EN != 1) begin : g_bad_fme_en
      $error("fv_sch_regs: FME_EN must be 0 or 1");
      fv_sch_regs_illegal_parameter u_stop ();
    end
  endgenerate

  // ---------------------------------------------------------------- APB domain
  wire              rd_glb;
  wire [  CH_W-1:0] rd_ch;
  wire [       5:0] rd_ofs;
  wire              st_rd_hit;
  wire [      31:0] st_rd_word;
  wire              st_ch_en;
  wire [      15:0] st_desc_entries;
  wire [      27:0] st_bs_bytes;
  wire              st_setup_ok;
  wire              st_soft_rst;
  wire              st_irq_en;
  wire              irq_rd_hit;
  wire [      31:0] irq_rd_word;
  wire              lw_valid;
  wire              cw_valid;
  wire              aw_glb;
  wire [  CH_W-1:0] aw_ch;
  wire [       5:0] aw_ofs;
  wire [      31:0] aw_data;
  wire [NUM_CH-1:0] abort_done;
  wire              srst_done_apb;
  wire              req_src_valid;
  wire              req_src_ready;
  wire [ REQ_W-1:0] req_src_data;
  wire              rsp_dst_valid;
  wire              rsp_dst_ready;
  wire [ RSP_W-1:0] rsp_dst_data;
  wire              ev_dst_valid;
  wire              ev_dst_ready;
  wire [  EV_W-1:0] ev_dst_data;

  fv_sch_apb #(
    .NUM_CH    (NUM_CH),
    .CH_W      (CH_W),
    .APB_ADDR_W(APB_ADDR_W),
    .LEVEL_MIN (FV_BELT_LEVEL_MIN),
    .FME_EN    (FME_EN),
    .CFG0_WORD (CFG0_WORD),
    .CFG1_WORD (CFG1_WORD),
    .CFG2_WORD (CFG2_WORD),
    .CFG3_WORD (CFG3_WORD),
    .CFG4_WORD (CFG4_WORD),
    .REQ_W     (REQ_W),
    .RSP_W     (RSP_W)
  ) u_apb (
    .PCLK           (apb_clk),
    .rst_n          (apb_rst_n),
    .PSEL           (PSEL),
    .PENABLE        (PENABLE),
    .PWRITE         (PWRITE),
    .PADDR          (PADDR),
    .PWDATA         (PWDATA),
    .PSTRB          (PSTRB),
    .PPROT          (PPROT),
    .PRDATA         (PRDATA),
    .PREADY         (PREADY),
    .PSLVERR        (PSLVERR),
    .rd_glb         (rd_glb),
    .rd_ch          (rd_ch),
    .rd_ofs         (rd_ofs),
    .st_rd_hit      (st_rd_hit),
    .st_rd_word     (st_rd_word),
    .st_ch_en       (st_ch_en),
    .st_desc_entries(st_desc_entries),
    .st_bs_bytes    (st_bs_bytes),
    .st_setup_ok    (st_setup_ok),
    .st_soft_rst    (st_soft_rst),
    .irq_rd_hit     (irq_rd_hit),
    .irq_rd_word    (irq_rd_word),
    .lw_valid       (lw_valid),
    .cw_valid       (cw_valid),
    .wr_glb         (aw_glb),
    .wr_ch          (aw_ch),
    .wr_ofs         (aw_ofs),
    .wr_data        (aw_data),
    .req_valid      (req_src_valid),
    .req_ready      (req_src_ready),
    .req_data       (req_src_data),
    .rsp_valid      (rsp_dst_valid),
    .rsp_ready      (rsp_dst_ready),
    .rsp_data       (rsp_dst_data)
  );

  fv_sch_regs_apb #(
    .NUM_CH(NUM_CH),
    .CH_W  (CH_W),
    .FME_EN(FME_EN)
  ) u_regs_apb (
    .clk            (apb_clk),
    .rst_n          (apb_rst_n),
    .rd_glb         (rd_glb),
    .rd_ch          (rd_ch),
    .rd_ofs         (rd_ofs),
    .rd_hit         (st_rd_hit),
    .rd_word        (st_rd_word),
    .rd_ch_en       (st_ch_en),
    .rd_desc_entries(st_desc_entries),
    .rd_bs_bytes    (st_bs_bytes),
    .rd_setup_ok    (st_setup_ok),
    .cw_valid       (cw_valid),
    .cw_glb         (aw_glb),
    .cw_ch          (aw_ch),
    .cw_ofs         (aw_ofs),
    .cw_data        (aw_data),
    .abort_done     (abort_done),
    .srst_done      (srst_done_apb),
    .soft_rst       (st_soft_rst),
    .irq_en         (st_irq_en)
  );

  fv_sch_irq #(
    .NUM_CH(NUM_CH),
    .CH_W  (CH_W),
    .NCAUSE(NCAUSE)
  ) u_irq (
    .clk       (apb_clk),
    .rst_n     (apb_rst_n),
    .rd_glb    (rd_glb),
    .rd_ch     (rd_ch),
    .rd_ofs    (rd_ofs),
    .rd_hit    (irq_rd_hit),
    .rd_word   (irq_rd_word),
    .lw_valid  (lw_valid),
    .lw_ch     (aw_ch),
    .lw_ofs    (aw_ofs),
    .lw_data   (aw_data),
    .ev_valid  (ev_dst_valid),
    .ev_ready  (ev_dst_ready),
    .ev_data   (ev_dst_data),
    .irq_en    (st_irq_en),
    .abort_done(abort_done),
    .srst_done (srst_done_apb),
    .irq       (irq)
  );

  // ---------------------------------------------------------------- crossings
  wire             req_dst_valid;
  wire             req_dst_ready;
  wire [REQ_W-1:0] req_dst_data;
  wire             rsp_src_valid;
  wire             rsp_src_ready;
  wire [RSP_W-1:0] rsp_src_data;
  wire             ev_src_valid;
  wire             ev_src_ready;
  wire [ EV_W-1:0] ev_src_data;

  fv_sync_handshake #(
    .WIDTH      (REQ_W),
    .SYNC_STAGES(2)
  ) u_req_sync (
    .src_clk  (apb_clk),
    .src_rst_n(apb_rst_n),
    .src_valid(req_src_valid),
    .src_ready(req_src_ready),
    .src_data (req_src_data),
    .dst_clk  (clk),
    .dst_rst_n(rst_n),
    .dst_valid(req_dst_valid),
    .dst_ready(req_dst_ready),
    .dst_data (req_dst_data)
  );

  fv_sync_handshake #(
    .WIDTH      (RSP_W),
    .SYNC_STAGES(2)
  ) u_rsp_sync (
    .src_clk  (clk),
    .src_rst_n(rst_n),
    .src_valid(rsp_src_valid),
    .src_ready(rsp_src_ready),
    .src_data (rsp_src_data),
    .dst_clk  (apb_clk),
    .dst_rst_n(apb_rst_n),
    .dst_valid(rsp_dst_valid),
    .dst_ready(rsp_dst_ready),
    .dst_data (rsp_dst_data)
  );

  fv_sync_handshake #(
    .WIDTH      (EV_W),
    .SYNC_STAGES(2)
  ) u_ev_sync (
    .src_clk  (clk),
    .src_rst_n(rst_n),
    .src_valid(ev_src_valid),
    .src_ready(ev_src_ready),
    .src_data (ev_src_data),
    .dst_clk  (apb_clk),
    .dst_rst_n(apb_rst_n),
    .dst_valid(ev_dst_valid),
    .dst_ready(ev_dst_ready),
    .dst_data (ev_dst_data)
  );

  // ---------------------------------------------------------------- core domain
  wire            cwr_valid;
  wire            cwr_glb;
  wire [CH_W-1:0] cwr_ch;
  wire [     5:0] cwr_ofs;
  wire [    31:0] cwr_data;
  wire            srst_done_core;

  fv_sch_regs_core #(
    .NUM_CH(NUM_CH),
    .CH_W  (CH_W),
    .ADDR_W(ADDR_W),
    .REQ_W (REQ_W),
    .RSP_W (RSP_W)
  ) u_core (
    .clk                 (clk),
    .rst_n               (rst_n),
    .req_valid           (req_dst_valid),
    .req_ready           (req_dst_ready),
    .req_data            (req_dst_data),
    .rsp_valid           (rsp_src_valid),
    .rsp_ready           (rsp_src_ready),
    .rsp_data            (rsp_src_data),
    .wr_valid            (cwr_valid),
    .wr_glb              (cwr_glb),
    .wr_ch               (cwr_ch),
    .wr_ofs              (cwr_ofs),
    .wr_data             (cwr_data),
    .ch_en               (sch_reg_ch_en),
    .sch_stat_tick       (sch_stat_tick),
    .sch_stat_idle       (sch_stat_idle),
    .mem_idle            (mem_idle),
    .sch_stat_tail       (sch_stat_tail),
    .sch_stat_busy       (sch_stat_busy),
    .sch_stat_need_idr   (sch_stat_need_idr),
    .sch_stat_ring_stall (sch_stat_ring_stall),
    .sch_stat_desc_empty (sch_stat_desc_empty),
    .sch_stat_preempted  (sch_stat_preempted),
    .sch_stat_last_status(sch_stat_last_status),
    .sch_stat_last_desc  (sch_stat_last_desc),
    .sch_stat_bs_wr_ptr  (sch_stat_bs_wr_ptr),
    .sch_stat_err_addr   (sch_stat_err_addr),
    .sch_stat_err_cli    (sch_stat_err_cli),
    .sch_stat_err_resp   (sch_stat_err_resp),
    .sch_stat_err_wr     (sch_stat_err_wr),
    .sch_stat_err_vld    (sch_stat_err_vld),
    .sch_stat_ref_bytes  (sch_stat_ref_bytes),
    .sch_stat_dl_miss    (sch_stat_dl_miss),
    .sch_reg_soft_rst    (sch_reg_soft_rst),
    .sch_srst_req        (sch_srst_req),
    .srst_done           (srst_done_core)
  );

  fv_sch_regs_copy #(
    .NUM_CH(NUM_CH),
    .CH_W  (CH_W),
    .ADDR_W(ADDR_W),
    .FME_EN(FME_EN)
  ) u_copy (
    .clk                 (clk),
    .rst_n               (rst_n),
    .wr_valid            (cwr_valid),
    .wr_glb              (cwr_glb),
    .wr_ch               (cwr_ch),
    .wr_ofs              (cwr_ofs),
    .wr_data             (cwr_data),
    .soft_rst            (sch_reg_soft_rst),
    .sch_reg_en          (sch_reg_en),
    .sch_reg_fme_en      (sch_reg_fme_en),
    .sch_reg_tdiv        (sch_reg_tdiv),
    .sch_reg_tdiv_wr     (sch_reg_tdiv_wr),
    .sch_reg_ch_en       (sch_reg_ch_en),
    .sch_reg_abort       (sch_reg_abort),
    .sch_reg_class       (sch_reg_class),
    .sch_reg_late_skip   (sch_reg_late_skip),
    .sch_reg_quantum     (sch_reg_quantum),
    .sch_reg_qos         (sch_reg_qos),
    .sch_reg_desc_base   (sch_reg_desc_base),
    .sch_reg_desc_size   (sch_reg_desc_size),
    .sch_reg_desc_size_wr(sch_reg_desc_size_wr),
    .sch_reg_desc_head   (sch_reg_desc_head),
    .sch_reg_stg_base    (sch_reg_stg_base),
    .sch_reg_stg_size    (sch_reg_stg_size),
    .sch_reg_stg_cnt     (sch_reg_stg_cnt),
    .sch_reg_save_base   (sch_reg_save_base),
    .sch_reg_bs_base     (sch_reg_bs_base),
    .sch_reg_bs_size     (sch_reg_bs_size),
    .sch_reg_bs_size_wr  (sch_reg_bs_size_wr),
    .sch_reg_bs_rd_ptr   (sch_reg_bs_rd_ptr),
    .sch_reg_level       (sch_reg_level),
    .sch_reg_cqpo        (sch_reg_cqpo),
    .sch_reg_slice_h     (sch_reg_slice_h),
    .sch_reg_rate        (sch_reg_rate),
    .sch_reg_depth       (sch_reg_depth),
    .sch_reg_depth_wr    (sch_reg_depth_wr),
    .sch_reg_rcm         (sch_reg_rcm),
    .sch_reg_rc_qp_i     (sch_reg_rc_qp_i),
    .sch_reg_rc_qp_p     (sch_reg_rc_qp_p),
    .sch_reg_rc_qp_b     (sch_reg_rc_qp_b),
    .sch_reg_rc_qp_min   (sch_reg_rc_qp_min),
    .sch_reg_rc_qp_max   (sch_reg_rc_qp_max),
    .sch_reg_rc_dqp_row  (sch_reg_rc_dqp_row),
    .sch_reg_rc_tgt_i    (sch_reg_rc_tgt_i),
    .sch_reg_rc_tgt_p    (sch_reg_rc_tgt_p),
    .sch_reg_rc_tgt_b    (sch_reg_rc_tgt_b),
    .sch_reg_rc_gain     (sch_reg_rc_gain),
    .sch_reg_err_clr     (sch_reg_err_clr)
  );

  fv_sch_irq_ev #(
    .NUM_CH(NUM_CH),
    .CH_W  (CH_W),
    .NCAUSE(NCAUSE)
  ) u_irq_ev (
    .clk             (clk),
    .rst_n           (rst_n),
    .sch_irq_ev_valid(sch_irq_ev_valid),
    .sch_irq_ev_ready(sch_irq_ev_ready),
    .sch_irq_ev_ch   (sch_irq_ev_ch),
    .sch_irq_ev_cause(sch_irq_ev_cause),
    .srst_done       (srst_done_core),
    .rec_valid       (ev_src_valid),
    .rec_ready       (ev_src_ready),
    .rec_data        (ev_src_data)
  );

endmodule
