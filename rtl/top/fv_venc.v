// Fulmar-VENC top level: eight-channel H.264/AVC Main-profile CAVLC encoder.
// Three clock domains: core (core_clk, 500 MHz), AXI4 master (axi_aclk, 400 MHz) and APB4
// register slave with the interrupt (PCLK, 100 MHz). Each domain's active-low asynchronous reset
// is deasserted synchronously by its own fv_rst_sync; test_en bypasses the synchronizers and
// overrides the clock-gate enables for scan.
// Parameters carry the configuration constants (CFG_* without the prefix) and are checked at
// elaboration: an illegal combination stops elaboration with a message.
// Handshakes: AXI4 and APB4 as their specifications define them. While the units are not yet
// instantiated, every output is held at its idle value: no AXI request is issued, both response
// channels accept (no request is outstanding, so a response can only be stray), every APB access
// completes with no wait state and PSLVERR (no register is mapped yet), and irq stays low.
// Latency: none (no state yet beyond the reset synchronizers).
module fv_venc #(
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
  parameter integer FRAMES_IN_FLIGHT = 4,       // frames in the pipeline at once
  parameter integer APB_ADDR_W       = 16       // APB address width, bits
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

  // ---------------------------------------------------------------------------------------------
  // Reset synchronizers, one per clock domain: asynchronous assertion, deassertion synchronous
  // to the domain's clock. test_en passes the external reset straight through for scan.
  // ---------------------------------------------------------------------------------------------
  wire top_core_rst_n;  // core domain reset, to every core unit
  wire top_axi_rst_n;  // AXI domain reset, to the memory port's AXI side
  wire top_apb_rst_n;  // APB domain reset, to the register file and interrupt

  fv_rst_sync u_core_rst_sync (
    .clk      (core_clk),
    .rst_in_n (core_rst_n),
    .test_en  (test_en),
    .rst_out_n(top_core_rst_n)
  );

  fv_rst_sync u_axi_rst_sync (
    .clk      (axi_aclk),
    .rst_in_n (axi_aresetn),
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
  // AXI4 master: driven by the memory port (rtl/mem, fv_mem). Idle until it is instantiated:
  // no request valid, payloads zero, both response channels ready.
  // ---------------------------------------------------------------------------------------------
  assign m_axi_awid    = {AXI_ID_W{1'b0}};
  assign m_axi_awaddr  = {AXI_ADDR_W{1'b0}};
  assign m_axi_awlen   = 8'd0;
  assign m_axi_awsize  = 3'd0;
  assign m_axi_awburst = 2'd0;
  assign m_axi_awlock  = 1'b0;
  assign m_axi_awcache = 4'd0;
  assign m_axi_awprot  = 3'd0;
  assign m_axi_awqos   = 4'd0;
  assign m_axi_awvalid = 1'b0;
  assign m_axi_wdata   = {AXI_DATA_W{1'b0}};
  assign m_axi_wstrb   = {(AXI_DATA_W / 8) {1'b0}};
  assign m_axi_wlast   = 1'b0;
  assign m_axi_wvalid  = 1'b0;
  assign m_axi_bready  = 1'b1;
  assign m_axi_arid    = {AXI_ID_W{1'b0}};
  assign m_axi_araddr  = {AXI_ADDR_W{1'b0}};
  assign m_axi_arlen   = 8'd0;
  assign m_axi_arsize  = 3'd0;
  assign m_axi_arburst = 2'd0;
  assign m_axi_arlock  = 1'b0;
  assign m_axi_arcache = 4'd0;
  assign m_axi_arprot  = 3'd0;
  assign m_axi_arqos   = 4'd0;
  assign m_axi_arvalid = 1'b0;
  assign m_axi_rready  = 1'b1;

  // ---------------------------------------------------------------------------------------------
  // APB4 slave and interrupt: driven by the register file of the channel scheduler and command
  // processor (rtl/sched). Until it is instantiated no address is mapped: every access completes
  // in its access phase with PSLVERR, which is driven low outside the access phase.
  // ---------------------------------------------------------------------------------------------
  assign PRDATA        = 32'd0;
  assign PREADY        = 1'b1;
  assign PSLVERR       = PSEL & PENABLE;
  assign irq           = 1'b0;

  // Inputs and synchronized resets that no instantiated unit reads yet.
  wire top_unused =
      &{1'b0, top_core_rst_n, top_axi_rst_n, top_apb_rst_n, m_axi_awready, m_axi_wready, m_axi_bid,
        m_axi_bresp, m_axi_bvalid, m_axi_arready, m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast,
        m_axi_rvalid, PWRITE, PADDR, PWDATA, PSTRB, PPROT, 1'b0};

endmodule
