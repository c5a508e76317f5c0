// Fulmar-VENC top level: eight-channel H.264/AVC Main-profile CAVLC encoder.
// Three clock domains: core (core_clk, 500 MHz), AXI4 master (axi_aclk, 400 MHz) and APB4
// register slave with the interrupt (PCLK, 100 MHz). Each domain's active-low asynchronous reset
// is deasserted synchronously by its own fv_rst_sync; the soft reset (sch_srst_req) also resets
// the core units other than the register file and the AXI domain. test_en bypasses the
// synchronizers and masks the soft reset, so that each reset net follows its pin in scan.
// Parameters carry the configuration constants (CFG_* without the prefix), checked at
// elaboration.
// Built and connected: the channel scheduler (fv_sch_regs: APB4 register file, crossing and
// interrupt; fv_sch_cmd: command processor), the memory port (fv_mem_port), source fetch
// (fv_src), rate control (fv_rc) and the MB pipeline fv_venc_pipe (refc, ime, rfn, fme, md,
// nbr, mc, tq, dbf, vlc, nal).
// Handshakes: AXI4 and APB4 as their specifications define them (doc/registers.rst: PSLVERR
// for unmapped addresses and the register map's rules).
// Latency: APB accesses of core registers 4 to 6 wait states (doc/sched_regs.rst); descriptor
// fetch to its status write-back as doc/sched.rst states.
module fv_venc #(
  parameter integer NUM_CH              = 8,       // channels (descriptor rings)
  parameter integer MAX_WIDTH           = 4096,    // coded width limit, luma pixels
  parameter integer MAX_HEIGHT          = 2304,    // coded height limit, luma pixels
  parameter integer P_SR_X              = 128,     // P search range, +/- full-pel
  parameter integer P_SR_Y              = 64,
  parameter integer B_SR_X              = 64,      // B search range per reference
  parameter integer B_SR_Y              = 32,
  parameter integer IME_CAND            = 16,      // coarse candidates per cycle
  parameter integer RFC_BANKS           = 16,      // belt banks (4x4 partitions)
  parameter integer BELT_BYTES          = 131072,  // luma belt store, bytes
  parameter integer P_BELT_ROWS         = 256,     // P belt, rows x pixels
  parameter integer P_BELT_COLS         = 512,
  parameter integer B_BELT_ROWS         = 160,     // B belts (L0, L1), each rows x pixels
  parameter integer B_BELT_COLS         = 400,
  parameter integer GROUP_ROWS          = 4,       // MB rows per group
  parameter integer GROUP_SKEW          = 2,       // wavefront skew, MB columns
  parameter integer ROWS_IN_TURN        = 0,       // 1: the rows of a group are coded in turn
  parameter integer AXI_DATA_W          = 128,     // AXI data bus width, bits
  parameter integer AXI_ADDR_W          = 40,      // AXI address width, bits
  parameter integer AXI_ID_W            = 4,       // AXI ID width, bits
  parameter integer MAX_RD_OUT          = 32,      // AXI reads outstanding
  parameter integer MAX_WR_OUT          = 16,      // AXI writes outstanding
  parameter integer FRAMES_IN_FLIGHT    = 4,       // frames in the pipeline at once
  parameter integer FME_EN              = 1,       // 1: fractional search built
  parameter integer APB_ADDR_W          = 16,      // APB address width, bits
  parameter integer MEM_RBUF_SRC_BEATS  = 64,      // memory port: SRC return buffer, beats
  parameter integer MEM_RBUF_FILL_BEATS = 64,      // memory port: FILL return buffer, beats
  parameter integer MEM_RBUF_CF_BEATS   = 128,     // memory port: CFETCH return buffer, beats
  parameter integer MEM_ORD_DEPTH       = 16       // memory port: bursts in flight per client
) (
  // Core clock domain
  input  wire                    core_clk,
  input  wire                    core_rst_n,
  // AXI clock domain
  input  wire                    axi_aclk,
  input  wire                    axi_aresetn,
  // APB clock domain
  input  wire                    PCLK,
  input  wire                    PRESETn,
  // DFT: clock-gate enable override and reset synchronizer bypass
  input  wire                    test_en,
  // Interrupt (APB domain, level, active high)
  output wire                    irq,
  // AXI4 master: write address channel
  output wire [    AXI_ID_W-1:0] m_axi_awid,
  output wire [  AXI_ADDR_W-1:0] m_axi_awaddr,
  output wire [             7:0] m_axi_awlen,
  output wire [             2:0] m_axi_awsize,
  output wire [             1:0] m_axi_awburst,
  output wire                    m_axi_awlock,
  output wire [             3:0] m_axi_awcache,
  output wire [             2:0] m_axi_awprot,
  output wire [             3:0] m_axi_awqos,
  output wire                    m_axi_awvalid,
  input  wire                    m_axi_awready,
  // AXI4 master: write data channel
  output wire [  AXI_DATA_W-1:0] m_axi_wdata,
  output wire [AXI_DATA_W/8-1:0] m_axi_wstrb,
  output wire                    m_axi_wlast,
  output wire                    m_axi_wvalid,
  input  wire                    m_axi_wready,
  // AXI4 master: write response channel
  input  wire [    AXI_ID_W-1:0] m_axi_bid,
  input  wire [             1:0] m_axi_bresp,
  input  wire                    m_axi_bvalid,
  output wire                    m_axi_bready,
  // AXI4 master: read address channel
  output wire [    AXI_ID_W-1:0] m_axi_arid,
  output wire [  AXI_ADDR_W-1:0] m_axi_araddr,
  output wire [             7:0] m_axi_arlen,
  output wire [             2:0] m_axi_arsize,
  output wire [             1:0] m_axi_arburst,
  output wire                    m_axi_arlock,
  output wire [             3:0] m_axi_arcache,
  output wire [             2:0] m_axi_arprot,
  output wire [             3:0] m_axi_arqos,
  output wire                    m_axi_arvalid,
  input  wire                    m_axi_arready,
  // AXI4 master: read data channel
  input  wire [    AXI_ID_W-1:0] m_axi_rid,
  input  wire [  AXI_DATA_W-1:0] m_axi_rdata,
  input  wire [             1:0] m_axi_rresp,
  input  wire                    m_axi_rlast,
  input  wire                    m_axi_rvalid,
  output wire                    m_axi_rready,
  // APB4 slave: register port
  input  wire                    PSEL,
  input  wire                    PENABLE,
  input  wire                    PWRITE,
  input  wire [  APB_ADDR_W-1:0] PADDR,
  input  wire [            31:0] PWDATA,
  input  wire [             3:0] PSTRB,
  input  wire [             2:0] PPROT,
  output wire [            31:0] PRDATA,
  output wire                    PREADY,
  output wire                    PSLVERR
);

  // ---------------------------------------------------------------------------------------------
  // Parameter checks. Each failing check reports its rule with $error and instantiates a module
  // that does not exist, so that elaboration stops in every tool even where $error is only a
  // warning. The geometric checks are necessary conditions only: the window of one MB (or of a
  // group's wavefront) and its search range must fit in the belt.
  // ---------------------------------------------------------------------------------------------
  localparam integer MbSize = 16;  // luma MB size, pixels
  localparam integer PartSize = 4;  // belt partition size, pixels
  localparam integer MaxChannels = 8;  // descriptor rings of the register map
  localparam integer MaxMbCols = 256;  // MB column index is 8 bits
  localparam integer MaxMbRows = 256;  // MB row index is 8 bits
  localparam integer MaxFrameTags = 4;  // frame tag is 2 bits
  localparam integer MinAxiIdW = 4;  // one AXI ID per internal client
  localparam integer MaxRdOut = 32;  // outstanding reads, specification's limit
  localparam integer MaxWrOut = 16;  // outstanding writes, specification's limit
  // MB rows that share one belt position: a whole group in the wavefront, one row in turn
  localparam integer BeltMbRows = (ROWS_IN_TURN != 0) ? 1 : GROUP_ROWS;
  // Horizontal span of the group's wavefront beyond one MB, pixels
  localparam integer SkewSpan = (GROUP_ROWS - 1) * GROUP_SKEW * MbSize;

  generate
    if (NUM_CH < 1 || NUM_CH > MaxChannels) begin : g_bad_num_ch
      $error("fv_venc: NUM_CH must lie in 1..8");
      fv_venc_illegal_parameter u_stop ();
    end
    if (MAX_WIDTH < MbSize || MAX_WIDTH > MaxMbCols * MbSize ||
        MAX_WIDTH % MbSize != 0) begin : g_bad_max_width
      $error("fv_venc: MAX_WIDTH must be a multiple of 16 in 16..4096");
      fv_venc_illegal_parameter u_stop ();
    end
    if (MAX_HEIGHT < MbSize || MAX_HEIGHT > MaxMbRows * MbSize ||
        MAX_HEIGHT % MbSize != 0) begin : g_bad_max_height
      $error("fv_venc: MAX_HEIGHT must be a multiple of 16 in 16..4096");
      fv_venc_illegal_parameter u_stop ();
    end
    if (P_SR_X < 1 || P_SR_Y < 1 || B_SR_X < 1 || B_SR_Y < 1 || B_SR_X > P_SR_X ||
        B_SR_Y > P_SR_Y) begin : g_bad_search_range
      $error("fv_venc: search ranges must be positive and the B range at most the P range");
      fv_venc_illegal_parameter u_stop ();
    end
    if (IME_CAND != 4 && IME_CAND != 16) begin : g_bad_ime_cand
      $error("fv_venc: IME_CAND must be 4 or 16");
      fv_venc_illegal_parameter u_stop ();
    end
    if (RFC_BANKS != 4 && RFC_BANKS != 16) begin : g_bad_rfc_banks
      $error("fv_venc: RFC_BANKS must be 4 or 16 (a square bank array of 4x4 partitions)");
      fv_venc_illegal_parameter u_stop ();
    end
    if (P_BELT_ROWS % PartSize != 0 || P_BELT_COLS % PartSize != 0 || B_BELT_ROWS % PartSize != 0 ||
        B_BELT_COLS % PartSize != 0) begin : g_bad_belt_grain
      $error("fv_venc: belt rows and columns must be multiples of the 4-pixel partition");
      fv_venc_illegal_parameter u_stop ();
    end
    if (P_BELT_ROWS * P_BELT_COLS > BELT_BYTES ||
        2 * B_BELT_ROWS * B_BELT_COLS > BELT_BYTES) begin : g_bad_belt_bytes
      $error("fv_venc: the P belt and the two B belts must each fit in BELT_BYTES");
      fv_venc_illegal_parameter u_stop ();
    end
    if (P_BELT_ROWS < 2 * P_SR_Y + BeltMbRows * MbSize ||
        B_BELT_ROWS < 2 * B_SR_Y + BeltMbRows * MbSize) begin : g_bad_belt_rows
      $error("fv_venc: a belt must hold the vertical search window of its MB rows");
      fv_venc_illegal_parameter u_stop ();
    end
    if (P_BELT_COLS < 2 * P_SR_X + MbSize + SkewSpan ||
        B_BELT_COLS < 2 * B_SR_X + MbSize + SkewSpan) begin : g_bad_belt_cols
      $error("fv_venc: a belt must hold the horizontal search window and the wavefront span");
      fv_venc_illegal_parameter u_stop ();
    end
    if (GROUP_ROWS != 4) begin : g_bad_group_rows
      $error("fv_venc: GROUP_ROWS must be 4");
      fv_venc_illegal_parameter u_stop ();
    end
    if (ROWS_IN_TURN != 0 && ROWS_IN_TURN != 1) begin : g_bad_rows_in_turn
      $error("fv_venc: ROWS_IN_TURN must be 0 or 1");
      fv_venc_illegal_parameter u_stop ();
    end
    // The wavefront needs a skew of at least two MB columns so that the top-right neighbor is
    // final; rows coded in turn have no skew.
    if ((ROWS_IN_TURN == 0 && GROUP_SKEW < 2) ||
        (ROWS_IN_TURN == 1 && GROUP_SKEW != 0)) begin : g_bad_group_skew
      $error("fv_venc: GROUP_SKEW must be at least 2 in the wavefront and 0 rows in turn");
      fv_venc_illegal_parameter u_stop ();
    end
    if (AXI_DATA_W != 64 && AXI_DATA_W != 128) begin : g_bad_axi_data_w
      $error("fv_venc: AXI_DATA_W must be 64 or 128");
      fv_venc_illegal_parameter u_stop ();
    end
    if (AXI_ADDR_W < 32 || AXI_ADDR_W > 64) begin : g_bad_axi_addr_w
      $error("fv_venc: AXI_ADDR_W must lie in 32..64");
      fv_venc_illegal_parameter u_stop ();
    end
    if (AXI_ID_W < MinAxiIdW) begin : g_bad_axi_id_w
      $error("fv_venc: AXI_ID_W must be at least 4 (one ID per internal client)");
      fv_venc_illegal_parameter u_stop ();
    end
    if (MAX_RD_OUT < 1 || MAX_RD_OUT > MaxRdOut || MAX_WR_OUT < 1 ||
        MAX_WR_OUT > MaxWrOut) begin : g_bad_outstanding
      $error("fv_venc: MAX_RD_OUT must lie in 1..32 and MAX_WR_OUT in 1..16");
      fv_venc_illegal_parameter u_stop ();
    end
    if (FRAMES_IN_FLIGHT < 1 || FRAMES_IN_FLIGHT > MaxFrameTags) begin : g_bad_frames
      $error("fv_venc: FRAMES_IN_FLIGHT must lie in 1..4 (2-bit frame tag)");
      fv_venc_illegal_parameter u_stop ();
    end
    if (APB_ADDR_W < 12 || APB_ADDR_W > 32) begin : g_bad_apb_addr_w
      $error("fv_venc: APB_ADDR_W must lie in 12..32");
      fv_venc_illegal_parameter u_stop ();
    end
  endgenerate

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

  // ---------------------------------------------------------------------------------------------
  // Reset synchronizers: asynchronous assertion, deassertion synchronous to the domain's clock;
  // test_en passes the reset input straight through for scan. The register file runs on the
  // hard resets only (top_core_rst_n, top_apb_rst_n); the soft-reset request of the register
  // file (sch_srst_req, a register) also asserts the reset of the other core units
  // (top_unit_rst_n) and of the AXI domain (doc/sched_regs.rst, soft reset). In test mode the
  // request is masked: it is a flop on a scan chain, and a reset net it drove would be cleared
  // by shift data; with test_en = 1 every reset net follows its pin alone.
  // ---------------------------------------------------------------------------------------------
  wire sch_srst_req;  // soft reset: hold the core units and the AXI domain in reset
  wire top_core_rst_n;  // core domain hard reset: register file
  wire top_unit_rst_n;  // core domain reset of the other units: command processor, memory port
  wire top_axi_rst_n;  // AXI domain reset: the memory port's AXI side
  wire top_apb_rst_n;  // APB domain reset: register file and interrupt
  wire top_unit_rst_in_n;  // external core reset and, in mission mode, not the soft reset
  wire top_axi_rst_in_n;  // external AXI reset and, in mission mode, not the soft reset

  assign top_unit_rst_in_n = core_rst_n & (~sch_srst_req | test_en);
  assign top_axi_rst_in_n  = axi_aresetn & (~sch_srst_req | test_en);

  fv_rst_sync u_core_rst_sync (
    .clk      (core_clk),
    .rst_in_n (core_rst_n),
    .test_en  (test_en),
    .rst_out_n(top_core_rst_n)
  );

  fv_rst_sync u_unit_rst_sync (
    .clk      (core_clk),
    .rst_in_n (top_unit_rst_in_n),
    .test_en  (test_en),
    .rst_out_n(top_unit_rst_n)
  );

  fv_rst_sync u_axi_rst_sync (
    .clk      (axi_aclk),
    .rst_in_n (top_axi_rst_in_n),
    .test_en  (test_en),
    .rst_out_n(top_axi_rst_n)
  );

  fv_rst_sync u_apb_rst_sync (
    .clk      (PCLK),
    .rst_in_n (PRESETn),
    .test_en  (test_en),
    .rst_out_n(top_apb_rst_n)
  );

  // ---------------------------------------------------------------------------------------------
  // Nets between the instances, by interface
  // ---------------------------------------------------------------------------------------------
  // Register file to command processor and memory port (register copies, doc/sched.rst)
  wire                            sch_reg_en;
  wire                            sch_reg_fme_en;
  wire                            sch_reg_soft_rst;
  wire [                    15:0] sch_reg_tdiv;
  wire                            sch_reg_tdiv_wr;
  wire [              NUM_CH-1:0] sch_reg_ch_en;
  wire [              NUM_CH-1:0] sch_reg_abort;
  wire [              NUM_CH-1:0] sch_reg_class;
  wire [              NUM_CH-1:0] sch_reg_late_skip;
  wire [            NUM_CH*8-1:0] sch_reg_quantum;
  wire [NUM_CH*FV_MEM_ADDR_W-1:0] sch_reg_desc_base;
  wire [           NUM_CH*16-1:0] sch_reg_desc_size;
  wire [              NUM_CH-1:0] sch_reg_desc_size_wr;
  wire [           NUM_CH*16-1:0] sch_reg_desc_head;
  wire [NUM_CH*FV_MEM_ADDR_W-1:0] sch_reg_stg_base;
  wire [  NUM_CH*FV_STG_SZ_W-1:0] sch_reg_stg_size;
  wire [            NUM_CH*5-1:0] sch_reg_stg_cnt;
  wire [NUM_CH*FV_MEM_ADDR_W-1:0] sch_reg_save_base;
  wire [            NUM_CH*8-1:0] sch_reg_level;
  wire [            NUM_CH*5-1:0] sch_reg_cqpo;
  wire [            NUM_CH*2-1:0] sch_reg_slice_h;
  wire [            NUM_CH*2-1:0] sch_reg_rcm;
  wire [              NUM_CH-1:0] sch_reg_bs_size_wr;
  wire [              NUM_CH-1:0] sch_reg_err_clr;
  wire [            NUM_CH*4-1:0] sch_reg_qos;
  wire [           NUM_CH*16-1:0] sch_reg_rate;
  wire [           NUM_CH*24-1:0] sch_reg_depth;
  wire [              NUM_CH-1:0] sch_reg_depth_wr;
  wire [NUM_CH*FV_MEM_ADDR_W-1:0] sch_reg_bs_base;
  wire [    NUM_CH*FV_RING_W-1:0] sch_reg_bs_size;
  wire [    NUM_CH*FV_RING_W-1:0] sch_reg_bs_rd_ptr;
  wire [            NUM_CH*6-1:0] sch_reg_rc_qp_i;
  wire [            NUM_CH*6-1:0] sch_reg_rc_qp_p;
  wire [            NUM_CH*6-1:0] sch_reg_rc_qp_b;
  wire [            NUM_CH*6-1:0] sch_reg_rc_qp_min;
  wire [            NUM_CH*6-1:0] sch_reg_rc_qp_max;
  wire [            NUM_CH*4-1:0] sch_reg_rc_dqp_row;
  wire [           NUM_CH*24-1:0] sch_reg_rc_tgt_i;
  wire [           NUM_CH*24-1:0] sch_reg_rc_tgt_p;
  wire [           NUM_CH*24-1:0] sch_reg_rc_tgt_b;
  wire [           NUM_CH*24-1:0] sch_reg_rc_gain;

  // Command processor to register file (core-domain register values, interrupt records)
  wire [                    31:0] sch_stat_tick;
  wire                            sch_stat_idle;
  wire                            mem_idle;
  wire [           NUM_CH*16-1:0] sch_stat_tail;
  wire [              NUM_CH-1:0] sch_stat_busy;
  wire [              NUM_CH-1:0] sch_stat_need_idr;
  wire [              NUM_CH-1:0] sch_stat_ring_stall;
  wire [              NUM_CH-1:0] sch_stat_desc_empty;
  wire [              NUM_CH-1:0] sch_stat_preempted;
  wire [            NUM_CH*8-1:0] sch_stat_last_status;
  wire [           NUM_CH*16-1:0] sch_stat_last_desc;
  wire [    NUM_CH*FV_RING_W-1:0] sch_stat_bs_wr_ptr;
  wire [NUM_CH*FV_MEM_ADDR_W-1:0] sch_stat_err_addr;
  wire [            NUM_CH*4-1:0] sch_stat_err_cli;
  wire [            NUM_CH*2-1:0] sch_stat_err_resp;
  wire [              NUM_CH-1:0] sch_stat_err_wr;
  wire [              NUM_CH-1:0] sch_stat_err_vld;
  wire [           NUM_CH*32-1:0] sch_stat_ref_bytes;
  wire [           NUM_CH*16-1:0] sch_stat_dl_miss;
  wire                            sch_irq_ev_valid;
  wire                            sch_irq_ev_ready;
  wire [             FV_CH_W-1:0] sch_irq_ev_ch;
  wire [                     5:0] sch_irq_ev_cause;

  // Memory port client desc (command processor) and the error reports
  wire                            desc_mem_ar_valid;
  wire                            desc_mem_ar_ready;
  wire [            FV_MRQ_W-1:0] desc_mem_ar_data;
  wire                            mem_desc_r_valid;
  wire                            mem_desc_r_ready;
  wire [       FV_MEM_DATA_W-1:0] mem_desc_r_data;
  wire                            mem_desc_r_last;
  wire [           FV_MRSP_W-1:0] mem_desc_r_resp;
  wire                            desc_mem_aw_valid;
  wire                            desc_mem_aw_ready;
  wire [            FV_MRQ_W-1:0] desc_mem_aw_data;
  wire                            desc_mem_w_valid;
  wire                            desc_mem_w_ready;
  wire [       FV_MEM_DATA_W-1:0] desc_mem_w_data;
  wire [       FV_MEM_STRB_W-1:0] desc_mem_w_strb;
  wire                            desc_mem_w_last;
  wire                            mem_desc_b_valid;
  wire [           FV_MRSP_W-1:0] mem_desc_b_resp;
  wire                            mem_sch_err_valid;
  wire                            mem_sch_err_ready;
  wire [           FV_MERR_W-1:0] mem_sch_err_data;
  wire [            FV_TAG_N-1:0] sch_abort;
  wire [                     7:0] mem_sch_err_merged;

  // Frame-parameter table, MB commands, group-start events and row QP requests
  wire [   FV_TAG_N*FV_FTB_W-1:0] sch_ftab;
  wire [            FV_TAG_N-1:0] sch_ftab_vld;
  wire                            sch_src_mbc_valid;
  wire                            sch_src_mbc_ready;
  wire                            src_sch_room2;
  wire [            FV_MBH_W-1:0] sch_src_mbc_data;
  wire                            sch_rfc_mbc_valid;
  wire                            sch_rfc_mbc_ready;
  wire [            FV_MBH_W-1:0] sch_rfc_mbc_data;
  wire                            sch_nbr_mbc_valid;
  wire                            sch_nbr_mbc_ready;
  wire [            FV_MBH_W-1:0] sch_nbr_mbc_data;
  wire                            sch_rfc_grp_valid;
  wire                            sch_rfc_grp_ready;
  wire [            FV_GRP_W-1:0] sch_rfc_grp_data;
  wire                            sch_rc_rq_valid;
  wire                            sch_rc_rq_ready;
  wire [            FV_RCQ_W-1:0] sch_rc_rq_data;
  wire                            rc_sch_qp_valid;
  wire                            rc_sch_qp_ready;
  wire [             FV_QP_W-1:0] rc_sch_qp_data;

  // Reports to the command processor from the MB pipeline
  wire                            nbr_sch_mot_valid;
  wire [            FV_MOT_W-1:0] nbr_sch_mot_data;
  wire                            dbf_sch_done_valid;
  wire [            FV_TAG_W-1:0] dbf_sch_done_tag;
  wire                            nbr_sch_done_valid;
  wire [            FV_TAG_W-1:0] nbr_sch_done_tag;
  wire                            vlc_sch_ovf_valid;
  wire [            FV_TAG_W-1:0] vlc_sch_ovf_tag;
  wire                            nal_sch_free_valid;
  wire [             FV_CH_W-1:0] nal_sch_free_ch;
  wire [       FV_STG_SLOT_W-1:0] nal_sch_free_slot;
  wire                            nal_sch_sdn_valid;
  wire                            nal_sch_sdn_ready;
  wire [            FV_SDN_W-1:0] nal_sch_sdn_data;
  wire                            nal_sch_stall_valid;
  wire [             FV_CH_W-1:0] nal_sch_stall_ch;
  wire                            rfc_sch_fill_valid;
  wire [            FV_TAG_W-1:0] rfc_sch_fill_tag;

  // Memory-port clients of source fetch and the MB pipeline
  wire                            src_mem_ar_valid;
  wire                            src_mem_ar_ready;
  wire [            FV_MRQ_W-1:0] src_mem_ar_data;
  wire                            mem_src_r_valid;
  wire                            mem_src_r_ready;
  wire [       FV_MEM_DATA_W-1:0] mem_src_r_data;
  wire                            mem_src_r_last;
  wire [           FV_MRSP_W-1:0] mem_src_r_resp;
  wire                            fill_mem_ar_valid;
  wire                            fill_mem_ar_ready;
  wire [            FV_MRQ_W-1:0] fill_mem_ar_data;
  wire                            mem_fill_r_valid;
  wire                            mem_fill_r_ready;
  wire [       FV_MEM_DATA_W-1:0] mem_fill_r_data;
  wire                            mem_fill_r_last;
  wire [           FV_MRSP_W-1:0] mem_fill_r_resp;
  wire                            cfetch_mem_ar_valid;
  wire                            cfetch_mem_ar_ready;
  wire [            FV_MRQ_W-1:0] cfetch_mem_ar_data;
  wire                            mem_cfetch_r_valid;
  wire                            mem_cfetch_r_ready;
  wire [       FV_MEM_DATA_W-1:0] mem_cfetch_r_data;
  wire                            mem_cfetch_r_last;
  wire [           FV_MRSP_W-1:0] mem_cfetch_r_resp;
  wire                            colr_mem_ar_valid;
  wire                            colr_mem_ar_ready;
  wire [            FV_MRQ_W-1:0] colr_mem_ar_data;
  wire                            mem_colr_r_valid;
  wire                            mem_colr_r_ready;
  wire [       FV_MEM_DATA_W-1:0] mem_colr_r_data;
  wire                            mem_colr_r_last;
  wire [           FV_MRSP_W-1:0] mem_colr_r_resp;
  wire                            colw_mem_aw_valid;
  wire                            colw_mem_aw_ready;
  wire [            FV_MRQ_W-1:0] colw_mem_aw_data;
  wire                            colw_mem_w_valid;
  wire                            colw_mem_w_ready;
  wire [       FV_MEM_DATA_W-1:0] colw_mem_w_data;
  wire [       FV_MEM_STRB_W-1:0] colw_mem_w_strb;
  wire                            colw_mem_w_last;
  wire                            mem_colw_b_valid;
  wire [           FV_MRSP_W-1:0] mem_colw_b_resp;
  wire                            recw_mem_aw_valid;
  wire                            recw_mem_aw_ready;
  wire [            FV_MRQ_W-1:0] recw_mem_aw_data;
  wire                            recw_mem_w_valid;
  wire                            recw_mem_w_ready;
  wire [       FV_MEM_DATA_W-1:0] recw_mem_w_data;
  wire [       FV_MEM_STRB_W-1:0] recw_mem_w_strb;
  wire                            recw_mem_w_last;
  wire                            mem_recw_b_valid;
  wire [           FV_MRSP_W-1:0] mem_recw_b_resp;
  wire                            dbsv_mem_ar_valid;
  wire                            dbsv_mem_ar_ready;
  wire [            FV_MRQ_W-1:0] dbsv_mem_ar_data;
  wire                            mem_dbsv_r_valid;
  wire                            mem_dbsv_r_ready;
  wire [       FV_MEM_DATA_W-1:0] mem_dbsv_r_data;
  wire                            mem_dbsv_r_last;
  wire [           FV_MRSP_W-1:0] mem_dbsv_r_resp;
  wire                            dbsv_mem_aw_valid;
  wire                            dbsv_mem_aw_ready;
  wire [            FV_MRQ_W-1:0] dbsv_mem_aw_data;
  wire                            dbsv_mem_w_valid;
  wire                            dbsv_mem_w_ready;
  wire [       FV_MEM_DATA_W-1:0] dbsv_mem_w_data;
  wire [       FV_MEM_STRB_W-1:0] dbsv_mem_w_strb;
  wire                            dbsv_mem_w_last;
  wire                            mem_dbsv_b_valid;
  wire [           FV_MRSP_W-1:0] mem_dbsv_b_resp;
  wire                            stgw_mem_aw_valid;
  wire                            stgw_mem_aw_ready;
  wire [            FV_MRQ_W-1:0] stgw_mem_aw_data;
  wire                            stgw_mem_w_valid;
  wire                            stgw_mem_w_ready;
  wire [       FV_MEM_DATA_W-1:0] stgw_mem_w_data;
  wire [       FV_MEM_STRB_W-1:0] stgw_mem_w_strb;
  wire                            stgw_mem_w_last;
  wire                            mem_stgw_b_valid;
  wire [           FV_MRSP_W-1:0] mem_stgw_b_resp;
  wire                            stgr_mem_ar_valid;
  wire                            stgr_mem_ar_ready;
  wire [            FV_MRQ_W-1:0] stgr_mem_ar_data;
  wire                            mem_stgr_r_valid;
  wire                            mem_stgr_r_ready;
  wire [       FV_MEM_DATA_W-1:0] mem_stgr_r_data;
  wire                            mem_stgr_r_last;
  wire [           FV_MRSP_W-1:0] mem_stgr_r_resp;
  wire                            bsw_mem_aw_valid;
  wire                            bsw_mem_aw_ready;
  wire [            FV_MRQ_W-1:0] bsw_mem_aw_data;
  wire                            bsw_mem_w_valid;
  wire                            bsw_mem_w_ready;
  wire [       FV_MEM_DATA_W-1:0] bsw_mem_w_data;
  wire [       FV_MEM_STRB_W-1:0] bsw_mem_w_strb;
  wire                            bsw_mem_w_last;
  wire                            mem_bsw_b_valid;
  wire [           FV_MRSP_W-1:0] mem_bsw_b_resp;

  // ---------------------------------------------------------------------------------------------
  // Channel scheduler: register file (APB4 slave, crossing, interrupt) and command processor
  // ---------------------------------------------------------------------------------------------
  fv_sch_regs #(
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
    .FME_EN          (FME_EN),
    .APB_ADDR_W      (APB_ADDR_W)
  ) u_sch_regs (
    .apb_clk             (PCLK),
    .apb_rst_n           (top_apb_rst_n),
    .PSEL                (PSEL),
    .PENABLE             (PENABLE),
    .PWRITE              (PWRITE),
    .PADDR               (PADDR),
    .PWDATA              (PWDATA),
    .PSTRB               (PSTRB),
    .PPROT               (PPROT),
    .PRDATA              (PRDATA),
    .PREADY              (PREADY),
    .PSLVERR             (PSLVERR),
    .irq                 (irq),
    .clk                 (core_clk),
    .rst_n               (top_core_rst_n),
    .sch_srst_req        (sch_srst_req),
    .sch_reg_en          (sch_reg_en),
    .sch_reg_fme_en      (sch_reg_fme_en),
    .sch_reg_soft_rst    (sch_reg_soft_rst),
    .sch_reg_tdiv        (sch_reg_tdiv),
    .sch_reg_tdiv_wr     (sch_reg_tdiv_wr),
    .sch_reg_ch_en       (sch_reg_ch_en),
    .sch_reg_abort       (sch_reg_abort),
    .sch_reg_class       (sch_reg_class),
    .sch_reg_late_skip   (sch_reg_late_skip),
    .sch_reg_quantum     (sch_reg_quantum),
    .sch_reg_desc_base   (sch_reg_desc_base),
    .sch_reg_desc_size   (sch_reg_desc_size),
    .sch_reg_desc_size_wr(sch_reg_desc_size_wr),
    .sch_reg_desc_head   (sch_reg_desc_head),
    .sch_reg_stg_base    (sch_reg_stg_base),
    .sch_reg_stg_size    (sch_reg_stg_size),
    .sch_reg_stg_cnt     (sch_reg_stg_cnt),
    .sch_reg_save_base   (sch_reg_save_base),
    .sch_reg_level       (sch_reg_level),
    .sch_reg_cqpo        (sch_reg_cqpo),
    .sch_reg_slice_h     (sch_reg_slice_h),
    .sch_reg_rcm         (sch_reg_rcm),
    .sch_reg_bs_size_wr  (sch_reg_bs_size_wr),
    .sch_reg_err_clr     (sch_reg_err_clr),
    .sch_reg_qos         (sch_reg_qos),
    .sch_reg_rate        (sch_reg_rate),
    .sch_reg_depth       (sch_reg_depth),
    .sch_reg_depth_wr    (sch_reg_depth_wr),
    .sch_reg_bs_base     (sch_reg_bs_base),
    .sch_reg_bs_size     (sch_reg_bs_size),
    .sch_reg_bs_rd_ptr   (sch_reg_bs_rd_ptr),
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
    .sch_irq_ev_valid    (sch_irq_ev_valid),
    .sch_irq_ev_ready    (sch_irq_ev_ready),
    .sch_irq_ev_ch       (sch_irq_ev_ch),
    .sch_irq_ev_cause    (sch_irq_ev_cause)
  );

  fv_sch_cmd #(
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
  ) u_sch_cmd (
    .clk                 (core_clk),
    .rst_n               (top_unit_rst_n),
    .sch_reg_en          (sch_reg_en),
    .sch_reg_fme_en      (sch_reg_fme_en),
    .sch_reg_soft_rst    (sch_reg_soft_rst),
    .sch_reg_tdiv        (sch_reg_tdiv),
    .sch_reg_tdiv_wr     (sch_reg_tdiv_wr),
    .sch_reg_ch_en       (sch_reg_ch_en),
    .sch_reg_abort       (sch_reg_abort),
    .sch_reg_class       (sch_reg_class),
    .sch_reg_late_skip   (sch_reg_late_skip),
    .sch_reg_quantum     (sch_reg_quantum),
    .sch_reg_desc_base   (sch_reg_desc_base),
    .sch_reg_desc_size   (sch_reg_desc_size),
    .sch_reg_desc_size_wr(sch_reg_desc_size_wr),
    .sch_reg_desc_head   (sch_reg_desc_head),
    .sch_reg_stg_base    (sch_reg_stg_base),
    .sch_reg_stg_size    (sch_reg_stg_size),
    .sch_reg_stg_cnt     (sch_reg_stg_cnt),
    .sch_reg_save_base   (sch_reg_save_base),
    .sch_reg_level       (sch_reg_level),
    .sch_reg_cqpo        (sch_reg_cqpo),
    .sch_reg_slice_h     (sch_reg_slice_h),
    .sch_reg_rcm         (sch_reg_rcm),
    .sch_reg_bs_size     (sch_reg_bs_size),
    .sch_reg_bs_size_wr  (sch_reg_bs_size_wr),
    .sch_reg_err_clr     (sch_reg_err_clr),
    .sch_stat_tick       (sch_stat_tick),
    .sch_stat_idle       (sch_stat_idle),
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
    .sch_irq_ev_valid    (sch_irq_ev_valid),
    .sch_irq_ev_ready    (sch_irq_ev_ready),
    .sch_irq_ev_ch       (sch_irq_ev_ch),
    .sch_irq_ev_cause    (sch_irq_ev_cause),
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
    .mem_sch_err_valid   (mem_sch_err_valid),
    .mem_sch_err_ready   (mem_sch_err_ready),
    .mem_sch_err_data    (mem_sch_err_data),
    .sch_ftab            (sch_ftab),
    .sch_ftab_vld        (sch_ftab_vld),
    .sch_abort           (sch_abort),
    .sch_src_mbc_valid   (sch_src_mbc_valid),
    .sch_src_mbc_ready   (sch_src_mbc_ready),
    .sch_src_mbc_data    (sch_src_mbc_data),
    .src_sch_room2       (src_sch_room2),
    .sch_rfc_mbc_valid   (sch_rfc_mbc_valid),
    .sch_rfc_mbc_ready   (sch_rfc_mbc_ready),
    .sch_rfc_mbc_data    (sch_rfc_mbc_data),
    .sch_nbr_mbc_valid   (sch_nbr_mbc_valid),
    .sch_nbr_mbc_ready   (sch_nbr_mbc_ready),
    .sch_nbr_mbc_data    (sch_nbr_mbc_data),
    .sch_rfc_grp_valid   (sch_rfc_grp_valid),
    .sch_rfc_grp_ready   (sch_rfc_grp_ready),
    .sch_rfc_grp_data    (sch_rfc_grp_data),
    .sch_rc_rq_valid     (sch_rc_rq_valid),
    .sch_rc_rq_ready     (sch_rc_rq_ready),
    .sch_rc_rq_data      (sch_rc_rq_data),
    .rc_sch_qp_valid     (rc_sch_qp_valid),
    .rc_sch_qp_ready     (rc_sch_qp_ready),
    .rc_sch_qp_data      (rc_sch_qp_data),
    .nbr_sch_mot_valid   (nbr_sch_mot_valid),
    .nbr_sch_mot_data    (nbr_sch_mot_data),
    .dbf_sch_done_valid  (dbf_sch_done_valid),
    .dbf_sch_done_tag    (dbf_sch_done_tag),
    .nbr_sch_done_valid  (nbr_sch_done_valid),
    .nbr_sch_done_tag    (nbr_sch_done_tag),
    .vlc_sch_ovf_valid   (vlc_sch_ovf_valid),
    .vlc_sch_ovf_tag     (vlc_sch_ovf_tag),
    .nal_sch_free_valid  (nal_sch_free_valid),
    .nal_sch_free_ch     (nal_sch_free_ch),
    .nal_sch_free_slot   (nal_sch_free_slot),
    .nal_sch_sdn_valid   (nal_sch_sdn_valid),
    .nal_sch_sdn_ready   (nal_sch_sdn_ready),
    .nal_sch_sdn_data    (nal_sch_sdn_data),
    .nal_sch_stall_valid (nal_sch_stall_valid),
    .nal_sch_stall_ch    (nal_sch_stall_ch),
    .rfc_sch_fill_valid  (rfc_sch_fill_valid),
    .rfc_sch_fill_tag    (rfc_sch_fill_tag)
  );

  // ---------------------------------------------------------------------------------------------
  // Memory port: client arbitration, regulators, write credits, error routing, AXI4 master
  // ---------------------------------------------------------------------------------------------
  fv_mem_port #(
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
    .RBUF_SRC_BEATS  (MEM_RBUF_SRC_BEATS),
    .RBUF_FILL_BEATS (MEM_RBUF_FILL_BEATS),
    .RBUF_CF_BEATS   (MEM_RBUF_CF_BEATS),
    .ORD_DEPTH       (MEM_ORD_DEPTH)
  ) u_mem_port (
    .clk                (core_clk),
    .rst_n              (top_unit_rst_n),
    .axi_clk            (axi_aclk),
    .axi_rst_n          (top_axi_rst_n),
    .sch_abort          (sch_abort),
    .sch_tag_vld        (sch_ftab_vld),
    .sch_drain          (sch_reg_soft_rst),
    .sch_reg_qos        (sch_reg_qos),
    .sch_reg_rate       (sch_reg_rate),
    .sch_reg_depth      (sch_reg_depth),
    .sch_reg_depth_wr   (sch_reg_depth_wr),
    .mem_sch_err_valid  (mem_sch_err_valid),
    .mem_sch_err_ready  (mem_sch_err_ready),
    .mem_sch_err_data   (mem_sch_err_data),
    .mem_sch_err_merged (mem_sch_err_merged),
    .mem_idle           (mem_idle),
    .desc_mem_ar_valid  (desc_mem_ar_valid),
    .desc_mem_ar_ready  (desc_mem_ar_ready),
    .desc_mem_ar_data   (desc_mem_ar_data),
    .mem_desc_r_valid   (mem_desc_r_valid),
    .mem_desc_r_ready   (mem_desc_r_ready),
    .mem_desc_r_data    (mem_desc_r_data),
    .mem_desc_r_last    (mem_desc_r_last),
    .mem_desc_r_resp    (mem_desc_r_resp),
    .desc_mem_aw_valid  (desc_mem_aw_valid),
    .desc_mem_aw_ready  (desc_mem_aw_ready),
    .desc_mem_aw_data   (desc_mem_aw_data),
    .desc_mem_w_valid   (desc_mem_w_valid),
    .desc_mem_w_ready   (desc_mem_w_ready),
    .desc_mem_w_data    (desc_mem_w_data),
    .desc_mem_w_strb    (desc_mem_w_strb),
    .desc_mem_w_last    (desc_mem_w_last),
    .mem_desc_b_valid   (mem_desc_b_valid),
    .mem_desc_b_resp    (mem_desc_b_resp),
    .src_mem_ar_valid   (src_mem_ar_valid),
    .src_mem_ar_ready   (src_mem_ar_ready),
    .src_mem_ar_data    (src_mem_ar_data),
    .mem_src_r_valid    (mem_src_r_valid),
    .mem_src_r_ready    (mem_src_r_ready),
    .mem_src_r_data     (mem_src_r_data),
    .mem_src_r_last     (mem_src_r_last),
    .mem_src_r_resp     (mem_src_r_resp),
    .fill_mem_ar_valid  (fill_mem_ar_valid),
    .fill_mem_ar_ready  (fill_mem_ar_ready),
    .fill_mem_ar_data   (fill_mem_ar_data),
    .mem_fill_r_valid   (mem_fill_r_valid),
    .mem_fill_r_ready   (mem_fill_r_ready),
    .mem_fill_r_data    (mem_fill_r_data),
    .mem_fill_r_last    (mem_fill_r_last),
    .mem_fill_r_resp    (mem_fill_r_resp),
    .cfetch_mem_ar_valid(cfetch_mem_ar_valid),
    .cfetch_mem_ar_ready(cfetch_mem_ar_ready),
    .cfetch_mem_ar_data (cfetch_mem_ar_data),
    .mem_cfetch_r_valid (mem_cfetch_r_valid),
    .mem_cfetch_r_ready (mem_cfetch_r_ready),
    .mem_cfetch_r_data  (mem_cfetch_r_data),
    .mem_cfetch_r_last  (mem_cfetch_r_last),
    .mem_cfetch_r_resp  (mem_cfetch_r_resp),
    .colr_mem_ar_valid  (colr_mem_ar_valid),
    .colr_mem_ar_ready  (colr_mem_ar_ready),
    .colr_mem_ar_data   (colr_mem_ar_data),
    .mem_colr_r_valid   (mem_colr_r_valid),
    .mem_colr_r_ready   (mem_colr_r_ready),
    .mem_colr_r_data    (mem_colr_r_data),
    .mem_colr_r_last    (mem_colr_r_last),
    .mem_colr_r_resp    (mem_colr_r_resp),
    .colw_mem_aw_valid  (colw_mem_aw_valid),
    .colw_mem_aw_ready  (colw_mem_aw_ready),
    .colw_mem_aw_data   (colw_mem_aw_data),
    .colw_mem_w_valid   (colw_mem_w_valid),
    .colw_mem_w_ready   (colw_mem_w_ready),
    .colw_mem_w_data    (colw_mem_w_data),
    .colw_mem_w_strb    (colw_mem_w_strb),
    .colw_mem_w_last    (colw_mem_w_last),
    .mem_colw_b_valid   (mem_colw_b_valid),
    .mem_colw_b_resp    (mem_colw_b_resp),
    .recw_mem_aw_valid  (recw_mem_aw_valid),
    .recw_mem_aw_ready  (recw_mem_aw_ready),
    .recw_mem_aw_data   (recw_mem_aw_data),
    .recw_mem_w_valid   (recw_mem_w_valid),
    .recw_mem_w_ready   (recw_mem_w_ready),
    .recw_mem_w_data    (recw_mem_w_data),
    .recw_mem_w_strb    (recw_mem_w_strb),
    .recw_mem_w_last    (recw_mem_w_last),
    .mem_recw_b_valid   (mem_recw_b_valid),
    .mem_recw_b_resp    (mem_recw_b_resp),
    .dbsv_mem_ar_valid  (dbsv_mem_ar_valid),
    .dbsv_mem_ar_ready  (dbsv_mem_ar_ready),
    .dbsv_mem_ar_data   (dbsv_mem_ar_data),
    .mem_dbsv_r_valid   (mem_dbsv_r_valid),
    .mem_dbsv_r_ready   (mem_dbsv_r_ready),
    .mem_dbsv_r_data    (mem_dbsv_r_data),
    .mem_dbsv_r_last    (mem_dbsv_r_last),
    .mem_dbsv_r_resp    (mem_dbsv_r_resp),
    .dbsv_mem_aw_valid  (dbsv_mem_aw_valid),
    .dbsv_mem_aw_ready  (dbsv_mem_aw_ready),
    .dbsv_mem_aw_data   (dbsv_mem_aw_data),
    .dbsv_mem_w_valid   (dbsv_mem_w_valid),
    .dbsv_mem_w_ready   (dbsv_mem_w_ready),
    .dbsv_mem_w_data    (dbsv_mem_w_data),
    .dbsv_mem_w_strb    (dbsv_mem_w_strb),
    .dbsv_mem_w_last    (dbsv_mem_w_last),
    .mem_dbsv_b_valid   (mem_dbsv_b_valid),
    .mem_dbsv_b_resp    (mem_dbsv_b_resp),
    .stgw_mem_aw_valid  (stgw_mem_aw_valid),
    .stgw_mem_aw_ready  (stgw_mem_aw_ready),
    .stgw_mem_aw_data   (stgw_mem_aw_data),
    .stgw_mem_w_valid   (stgw_mem_w_valid),
    .stgw_mem_w_ready   (stgw_mem_w_ready),
    .stgw_mem_w_data    (stgw_mem_w_data),
    .stgw_mem_w_strb    (stgw_mem_w_strb),
    .stgw_mem_w_last    (stgw_mem_w_last),
    .mem_stgw_b_valid   (mem_stgw_b_valid),
    .mem_stgw_b_resp    (mem_stgw_b_resp),
    .stgr_mem_ar_valid  (stgr_mem_ar_valid),
    .stgr_mem_ar_ready  (stgr_mem_ar_ready),
    .stgr_mem_ar_data   (stgr_mem_ar_data),
    .mem_stgr_r_valid   (mem_stgr_r_valid),
    .mem_stgr_r_ready   (mem_stgr_r_ready),
    .mem_stgr_r_data    (mem_stgr_r_data),
    .mem_stgr_r_last    (mem_stgr_r_last),
    .mem_stgr_r_resp    (mem_stgr_r_resp),
    .bsw_mem_aw_valid   (bsw_mem_aw_valid),
    .bsw_mem_aw_ready   (bsw_mem_aw_ready),
    .bsw_mem_aw_data    (bsw_mem_aw_data),
    .bsw_mem_w_valid    (bsw_mem_w_valid),
    .bsw_mem_w_ready    (bsw_mem_w_ready),
    .bsw_mem_w_data     (bsw_mem_w_data),
    .bsw_mem_w_strb     (bsw_mem_w_strb),
    .bsw_mem_w_last     (bsw_mem_w_last),
    .mem_bsw_b_valid    (mem_bsw_b_valid),
    .mem_bsw_b_resp     (mem_bsw_b_resp),
    .m_axi_awid         (m_axi_awid),
    .m_axi_awaddr       (m_axi_awaddr),
    .m_axi_awlen        (m_axi_awlen),
    .m_axi_awsize       (m_axi_awsize),
    .m_axi_awburst      (m_axi_awburst),
    .m_axi_awlock       (m_axi_awlock),
    .m_axi_awcache      (m_axi_awcache),
    .m_axi_awprot       (m_axi_awprot),
    .m_axi_awqos        (m_axi_awqos),
    .m_axi_awvalid      (m_axi_awvalid),
    .m_axi_awready      (m_axi_awready),
    .m_axi_wdata        (m_axi_wdata),
    .m_axi_wstrb        (m_axi_wstrb),
    .m_axi_wlast        (m_axi_wlast),
    .m_axi_wvalid       (m_axi_wvalid),
    .m_axi_wready       (m_axi_wready),
    .m_axi_bid          (m_axi_bid),
    .m_axi_bresp        (m_axi_bresp),
    .m_axi_bvalid       (m_axi_bvalid),
    .m_axi_bready       (m_axi_bready),
    .m_axi_arid         (m_axi_arid),
    .m_axi_araddr       (m_axi_araddr),
    .m_axi_arlen        (m_axi_arlen),
    .m_axi_arsize       (m_axi_arsize),
    .m_axi_arburst      (m_axi_arburst),
    .m_axi_arlock       (m_axi_arlock),
    .m_axi_arcache      (m_axi_arcache),
    .m_axi_arprot       (m_axi_arprot),
    .m_axi_arqos        (m_axi_arqos),
    .m_axi_arvalid      (m_axi_arvalid),
    .m_axi_arready      (m_axi_arready),
    .m_axi_rid          (m_axi_rid),
    .m_axi_rdata        (m_axi_rdata),
    .m_axi_rresp        (m_axi_rresp),
    .m_axi_rlast        (m_axi_rlast),
    .m_axi_rvalid       (m_axi_rvalid),
    .m_axi_rready       (m_axi_rready)
  );


  // ---------------------------------------------------------------------------------------------
  // Source fetch and subsampler (stage 1): subsampled MBs to ime, slot reads and releases of
  // rfn (in fv_venc_pipe).
  // ---------------------------------------------------------------------------------------------
  wire                     src_ime_mb_valid;
  wire                     src_ime_mb_ready;
  wire [   FV_SUBMB_W-1:0] src_ime_mb_data;
  wire                     src_rfn_rd_en;
  wire [FV_SRC_SLOT_W-1:0] src_rfn_rd_slot;
  wire [   FV_SRCW_AW-1:0] src_rfn_rd_addr;
  wire [     FV_BUF_W-1:0] src_rfn_rd_data;
  wire                     src_rfn_rel_valid;
  wire [FV_SRC_SLOT_W-1:0] src_rfn_rel_slot;

  fv_src #(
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
  ) u_src (
    .clk              (core_clk),
    .rst_n            (top_unit_rst_n),
    .sch_ftab         (sch_ftab),
    .sch_ftab_vld     (sch_ftab_vld),
    .sch_src_mbc_valid(sch_src_mbc_valid),
    .sch_src_mbc_ready(sch_src_mbc_ready),
    .sch_src_mbc_data (sch_src_mbc_data),
    .src_sch_room2    (src_sch_room2),
    .src_mem_ar_valid (src_mem_ar_valid),
    .src_mem_ar_ready (src_mem_ar_ready),
    .src_mem_ar_data  (src_mem_ar_data),
    .mem_src_r_valid  (mem_src_r_valid),
    .mem_src_r_ready  (mem_src_r_ready),
    .mem_src_r_data   (mem_src_r_data),
    .mem_src_r_last   (mem_src_r_last),
    .mem_src_r_resp   (mem_src_r_resp),
    .src_ime_mb_valid (src_ime_mb_valid),
    .src_ime_mb_ready (src_ime_mb_ready),
    .src_ime_mb_data  (src_ime_mb_data),
    .src_rfn_rd_en    (src_rfn_rd_en),
    .src_rfn_rd_slot  (src_rfn_rd_slot),
    .src_rfn_rd_addr  (src_rfn_rd_addr),
    .src_rfn_rd_data  (src_rfn_rd_data),
    .src_rfn_rel_valid(src_rfn_rel_valid),
    .src_rfn_rel_slot (src_rfn_rel_slot)
  );

  // ---------------------------------------------------------------------------------------------
  // Rate control: row QP requests of sch, coded sizes of vlc (in fv_venc_pipe).
  // ---------------------------------------------------------------------------------------------
  wire                vlc_rc_sz_valid;
  wire [FV_RCS_W-1:0] vlc_rc_sz_data;

  fv_rc #(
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
  ) u_rc (
    .clk               (core_clk),
    .rst_n             (top_unit_rst_n),
    .sch_ftab          (sch_ftab),
    .sch_reg_rcm       (sch_reg_rcm),
    .sch_reg_rc_qp_i   (sch_reg_rc_qp_i),
    .sch_reg_rc_qp_p   (sch_reg_rc_qp_p),
    .sch_reg_rc_qp_b   (sch_reg_rc_qp_b),
    .sch_reg_rc_qp_min (sch_reg_rc_qp_min),
    .sch_reg_rc_qp_max (sch_reg_rc_qp_max),
    .sch_reg_rc_dqp_row(sch_reg_rc_dqp_row),
    .sch_reg_rc_tgt_i  (sch_reg_rc_tgt_i),
    .sch_reg_rc_tgt_p  (sch_reg_rc_tgt_p),
    .sch_reg_rc_tgt_b  (sch_reg_rc_tgt_b),
    .sch_reg_rc_gain   (sch_reg_rc_gain),
    .sch_rc_rq_valid   (sch_rc_rq_valid),
    .sch_rc_rq_ready   (sch_rc_rq_ready),
    .sch_rc_rq_data    (sch_rc_rq_data),
    .rc_sch_qp_valid   (rc_sch_qp_valid),
    .rc_sch_qp_ready   (rc_sch_qp_ready),
    .rc_sch_qp_data    (rc_sch_qp_data),
    .vlc_rc_sz_valid   (vlc_rc_sz_valid),
    .vlc_rc_sz_data    (vlc_rc_sz_data)
  );

  // ---------------------------------------------------------------------------------------------
  // MB pipeline (stages 2 to 7): reference cache, coarse search, refinement, fractional search,
  // neighbor context, motion compensation, reconstruction, deblocking, CAVLC and the packer.
  // ---------------------------------------------------------------------------------------------
  fv_venc_pipe #(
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
  ) u_pipe (
    .clk                (core_clk),
    .rst_n              (top_unit_rst_n),
    .sch_ftab           (sch_ftab),
    .sch_ftab_vld       (sch_ftab_vld),
    .sch_abort          (sch_abort),
    .sch_reg_ch_en      (sch_reg_ch_en),
    .sch_reg_stg_cnt    (sch_reg_stg_cnt),
    .sch_reg_bs_base    (sch_reg_bs_base),
    .sch_reg_bs_size    (sch_reg_bs_size),
    .sch_reg_bs_rd_ptr  (sch_reg_bs_rd_ptr),
    .sch_reg_bs_size_wr (sch_reg_bs_size_wr),
    .sch_rfc_mbc_valid  (sch_rfc_mbc_valid),
    .sch_rfc_mbc_ready  (sch_rfc_mbc_ready),
    .sch_rfc_mbc_data   (sch_rfc_mbc_data),
    .sch_nbr_mbc_valid  (sch_nbr_mbc_valid),
    .sch_nbr_mbc_ready  (sch_nbr_mbc_ready),
    .sch_nbr_mbc_data   (sch_nbr_mbc_data),
    .sch_rfc_grp_valid  (sch_rfc_grp_valid),
    .sch_rfc_grp_ready  (sch_rfc_grp_ready),
    .sch_rfc_grp_data   (sch_rfc_grp_data),
    .src_ime_mb_valid   (src_ime_mb_valid),
    .src_ime_mb_ready   (src_ime_mb_ready),
    .src_ime_mb_data    (src_ime_mb_data),
    .src_rfn_rd_en      (src_rfn_rd_en),
    .src_rfn_rd_slot    (src_rfn_rd_slot),
    .src_rfn_rd_addr    (src_rfn_rd_addr),
    .src_rfn_rd_data    (src_rfn_rd_data),
    .src_rfn_rel_valid  (src_rfn_rel_valid),
    .src_rfn_rel_slot   (src_rfn_rel_slot),
    .vlc_rc_sz_valid    (vlc_rc_sz_valid),
    .vlc_rc_sz_data     (vlc_rc_sz_data),
    .nbr_sch_mot_valid  (nbr_sch_mot_valid),
    .nbr_sch_mot_data   (nbr_sch_mot_data),
    .dbf_sch_done_valid (dbf_sch_done_valid),
    .dbf_sch_done_tag   (dbf_sch_done_tag),
    .nbr_sch_done_valid (nbr_sch_done_valid),
    .nbr_sch_done_tag   (nbr_sch_done_tag),
    .vlc_sch_ovf_valid  (vlc_sch_ovf_valid),
    .vlc_sch_ovf_tag    (vlc_sch_ovf_tag),
    .nal_sch_free_valid (nal_sch_free_valid),
    .nal_sch_free_ch    (nal_sch_free_ch),
    .nal_sch_free_slot  (nal_sch_free_slot),
    .nal_sch_sdn_valid  (nal_sch_sdn_valid),
    .nal_sch_sdn_ready  (nal_sch_sdn_ready),
    .nal_sch_sdn_data   (nal_sch_sdn_data),
    .nal_sch_stall_valid(nal_sch_stall_valid),
    .nal_sch_stall_ch   (nal_sch_stall_ch),
    .rfc_sch_fill_valid (rfc_sch_fill_valid),
    .rfc_sch_fill_tag   (rfc_sch_fill_tag),
    .fill_mem_ar_valid  (fill_mem_ar_valid),
    .fill_mem_ar_ready  (fill_mem_ar_ready),
    .fill_mem_ar_data   (fill_mem_ar_data),
    .mem_fill_r_valid   (mem_fill_r_valid),
    .mem_fill_r_ready   (mem_fill_r_ready),
    .mem_fill_r_data    (mem_fill_r_data),
    .mem_fill_r_last    (mem_fill_r_last),
    .mem_fill_r_resp    (mem_fill_r_resp),
    .cfetch_mem_ar_valid(cfetch_mem_ar_valid),
    .cfetch_mem_ar_ready(cfetch_mem_ar_ready),
    .cfetch_mem_ar_data (cfetch_mem_ar_data),
    .mem_cfetch_r_valid (mem_cfetch_r_valid),
    .mem_cfetch_r_ready (mem_cfetch_r_ready),
    .mem_cfetch_r_data  (mem_cfetch_r_data),
    .mem_cfetch_r_last  (mem_cfetch_r_last),
    .mem_cfetch_r_resp  (mem_cfetch_r_resp),
    .colr_mem_ar_valid  (colr_mem_ar_valid),
    .colr_mem_ar_ready  (colr_mem_ar_ready),
    .colr_mem_ar_data   (colr_mem_ar_data),
    .mem_colr_r_valid   (mem_colr_r_valid),
    .mem_colr_r_ready   (mem_colr_r_ready),
    .mem_colr_r_data    (mem_colr_r_data),
    .mem_colr_r_last    (mem_colr_r_last),
    .mem_colr_r_resp    (mem_colr_r_resp),
    .colw_mem_aw_valid  (colw_mem_aw_valid),
    .colw_mem_aw_ready  (colw_mem_aw_ready),
    .colw_mem_aw_data   (colw_mem_aw_data),
    .colw_mem_w_valid   (colw_mem_w_valid),
    .colw_mem_w_ready   (colw_mem_w_ready),
    .colw_mem_w_data    (colw_mem_w_data),
    .colw_mem_w_strb    (colw_mem_w_strb),
    .colw_mem_w_last    (colw_mem_w_last),
    .mem_colw_b_valid   (mem_colw_b_valid),
    .mem_colw_b_resp    (mem_colw_b_resp),
    .recw_mem_aw_valid  (recw_mem_aw_valid),
    .recw_mem_aw_ready  (recw_mem_aw_ready),
    .recw_mem_aw_data   (recw_mem_aw_data),
    .recw_mem_w_valid   (recw_mem_w_valid),
    .recw_mem_w_ready   (recw_mem_w_ready),
    .recw_mem_w_data    (recw_mem_w_data),
    .recw_mem_w_strb    (recw_mem_w_strb),
    .recw_mem_w_last    (recw_mem_w_last),
    .mem_recw_b_valid   (mem_recw_b_valid),
    .mem_recw_b_resp    (mem_recw_b_resp),
    .dbsv_mem_ar_valid  (dbsv_mem_ar_valid),
    .dbsv_mem_ar_ready  (dbsv_mem_ar_ready),
    .dbsv_mem_ar_data   (dbsv_mem_ar_data),
    .mem_dbsv_r_valid   (mem_dbsv_r_valid),
    .mem_dbsv_r_ready   (mem_dbsv_r_ready),
    .mem_dbsv_r_data    (mem_dbsv_r_data),
    .mem_dbsv_r_last    (mem_dbsv_r_last),
    .mem_dbsv_r_resp    (mem_dbsv_r_resp),
    .dbsv_mem_aw_valid  (dbsv_mem_aw_valid),
    .dbsv_mem_aw_ready  (dbsv_mem_aw_ready),
    .dbsv_mem_aw_data   (dbsv_mem_aw_data),
    .dbsv_mem_w_valid   (dbsv_mem_w_valid),
    .dbsv_mem_w_ready   (dbsv_mem_w_ready),
    .dbsv_mem_w_data    (dbsv_mem_w_data),
    .dbsv_mem_w_strb    (dbsv_mem_w_strb),
    .dbsv_mem_w_last    (dbsv_mem_w_last),
    .mem_dbsv_b_valid   (mem_dbsv_b_valid),
    .mem_dbsv_b_resp    (mem_dbsv_b_resp),
    .stgw_mem_aw_valid  (stgw_mem_aw_valid),
    .stgw_mem_aw_ready  (stgw_mem_aw_ready),
    .stgw_mem_aw_data   (stgw_mem_aw_data),
    .stgw_mem_w_valid   (stgw_mem_w_valid),
    .stgw_mem_w_ready   (stgw_mem_w_ready),
    .stgw_mem_w_data    (stgw_mem_w_data),
    .stgw_mem_w_strb    (stgw_mem_w_strb),
    .stgw_mem_w_last    (stgw_mem_w_last),
    .mem_stgw_b_valid   (mem_stgw_b_valid),
    .mem_stgw_b_resp    (mem_stgw_b_resp),
    .stgr_mem_ar_valid  (stgr_mem_ar_valid),
    .stgr_mem_ar_ready  (stgr_mem_ar_ready),
    .stgr_mem_ar_data   (stgr_mem_ar_data),
    .mem_stgr_r_valid   (mem_stgr_r_valid),
    .mem_stgr_r_ready   (mem_stgr_r_ready),
    .mem_stgr_r_data    (mem_stgr_r_data),
    .mem_stgr_r_last    (mem_stgr_r_last),
    .mem_stgr_r_resp    (mem_stgr_r_resp),
    .bsw_mem_aw_valid   (bsw_mem_aw_valid),
    .bsw_mem_aw_ready   (bsw_mem_aw_ready),
    .bsw_mem_aw_data    (bsw_mem_aw_data),
    .bsw_mem_w_valid    (bsw_mem_w_valid),
    .bsw_mem_w_ready    (bsw_mem_w_ready),
    .bsw_mem_w_data     (bsw_mem_w_data),
    .bsw_mem_w_strb     (bsw_mem_w_strb),
    .bsw_mem_w_last     (bsw_mem_w_last),
    .mem_bsw_b_valid    (mem_bsw_b_valid),
    .mem_bsw_b_resp     (mem_bsw_b_resp)
  );

  // Not read: the count of bus errors merged into an earlier report of their frame or channel
  // (doc/mem.rst, error routing) is a diagnostic that no register maps.
  wire top_unused = &{1'b0, mem_sch_err_merged};

endmodule
