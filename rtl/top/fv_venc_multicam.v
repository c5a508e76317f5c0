// Fulmar-VENC, multi-camera configuration: fv_venc with the constants of fv_cfg_multicam.vh.
// Ports, latency and handshakes are those of fv_venc; this wrapper adds no logic. The memory
// port's buffer sizes are doc/mem.rst's for this configuration.
module fv_venc_multicam (
  // Core clock domain
  core_clk,
  core_rst_n,
  // AXI clock domain
  axi_aclk,
  axi_aresetn,
  // APB clock domain
  PCLK,
  PRESETn,
  // DFT: clock-gate enable override and reset synchronizer bypass
  test_en,
  // Interrupt (APB domain, level, active high)
  irq,
  // AXI4 master: write address channel
  m_axi_awid,
  m_axi_awaddr,
  m_axi_awlen,
  m_axi_awsize,
  m_axi_awburst,
  m_axi_awlock,
  m_axi_awcache,
  m_axi_awprot,
  m_axi_awqos,
  m_axi_awvalid,
  m_axi_awready,
  // AXI4 master: write data channel
  m_axi_wdata,
  m_axi_wstrb,
  m_axi_wlast,
  m_axi_wvalid,
  m_axi_wready,
  // AXI4 master: write response channel
  m_axi_bid,
  m_axi_bresp,
  m_axi_bvalid,
  m_axi_bready,
  // AXI4 master: read address channel
  m_axi_arid,
  m_axi_araddr,
  m_axi_arlen,
  m_axi_arsize,
  m_axi_arburst,
  m_axi_arlock,
  m_axi_arcache,
  m_axi_arprot,
  m_axi_arqos,
  m_axi_arvalid,
  m_axi_arready,
  // AXI4 master: read data channel
  m_axi_rid,
  m_axi_rdata,
  m_axi_rresp,
  m_axi_rlast,
  m_axi_rvalid,
  m_axi_rready,
  // APB4 slave: register port
  PSEL,
  PENABLE,
  PWRITE,
  PADDR,
  PWDATA,
  PSTRB,
  PPROT,
  PRDATA,
  PREADY,
  PSLVERR
);

  `include "fv_cfg_multicam.vh"

  `include "fv_regs.vh"

  localparam integer ApbAddrW = FV_APB_ADDR_W;  // APB address width, bits (register map)

  // Core clock domain
  input wire core_clk;
  input wire core_rst_n;
  // AXI clock domain
  input wire axi_aclk;
  input wire axi_aresetn;
  // APB clock domain
  input wire PCLK;
  input wire PRESETn;
  // DFT: clock-gate enable override and reset synchronizer bypass
  input wire test_en;
  // Interrupt (APB domain, level, active high)
  output wire irq;
  // AXI4 master: write address channel
  output wire [CFG_AXI_ID_W-1:0] m_axi_awid;
  output wire [CFG_AXI_ADDR_W-1:0] m_axi_awaddr;
  output wire [7:0] m_axi_awlen;
  output wire [2:0] m_axi_awsize;
  output wire [1:0] m_axi_awburst;
  output wire m_axi_awlock;
  output wire [3:0] m_axi_awcache;
  output wire [2:0] m_axi_awprot;
  output wire [3:0] m_axi_awqos;
  output wire m_axi_awvalid;
  input wire m_axi_awready;
  // AXI4 master: write data channel
  output wire [CFG_AXI_DATA_W-1:0] m_axi_wdata;
  output wire [CFG_AXI_DATA_W/8-1:0] m_axi_wstrb;
  output wire m_axi_wlast;
  output wire m_axi_wvalid;
  input wire m_axi_wready;
  // AXI4 master: write response channel
  input wire [CFG_AXI_ID_W-1:0] m_axi_bid;
  input wire [1:0] m_axi_bresp;
  input wire m_axi_bvalid;
  output wire m_axi_bready;
  // AXI4 master: read address channel
  output wire [CFG_AXI_ID_W-1:0] m_axi_arid;
  output wire [CFG_AXI_ADDR_W-1:0] m_axi_araddr;
  output wire [7:0] m_axi_arlen;
  output wire [2:0] m_axi_arsize;
  output wire [1:0] m_axi_arburst;
  output wire m_axi_arlock;
  output wire [3:0] m_axi_arcache;
  output wire [2:0] m_axi_arprot;
  output wire [3:0] m_axi_arqos;
  output wire m_axi_arvalid;
  input wire m_axi_arready;
  // AXI4 master: read data channel
  input wire [CFG_AXI_ID_W-1:0] m_axi_rid;
  input wire [CFG_AXI_DATA_W-1:0] m_axi_rdata;
  input wire [1:0] m_axi_rresp;
  input wire m_axi_rlast;
  input wire m_axi_rvalid;
  output wire m_axi_rready;
  // APB4 slave: register port
  input wire PSEL;
  input wire PENABLE;
  input wire PWRITE;
  input wire [ApbAddrW-1:0] PADDR;
  input wire [31:0] PWDATA;
  input wire [3:0] PSTRB;
  input wire [2:0] PPROT;
  output wire [31:0] PRDATA;
  output wire PREADY;
  output wire PSLVERR;

  fv_venc #(
    .NUM_CH             (CFG_NUM_CH),
    .MAX_WIDTH          (CFG_MAX_WIDTH),
    .MAX_HEIGHT         (CFG_MAX_HEIGHT),
    .P_SR_X             (CFG_P_SR_X),
    .P_SR_Y             (CFG_P_SR_Y),
    .B_SR_X             (CFG_B_SR_X),
    .B_SR_Y             (CFG_B_SR_Y),
    .IME_CAND           (CFG_IME_CAND),
    .RFC_BANKS          (CFG_RFC_BANKS),
    .BELT_BYTES         (CFG_BELT_BYTES),
    .P_BELT_ROWS        (CFG_P_BELT_ROWS),
    .P_BELT_COLS        (CFG_P_BELT_COLS),
    .B_BELT_ROWS        (CFG_B_BELT_ROWS),
    .B_BELT_COLS        (CFG_B_BELT_COLS),
    .GROUP_ROWS         (CFG_GROUP_ROWS),
    .GROUP_SKEW         (CFG_GROUP_SKEW),
    .ROWS_IN_TURN       (CFG_ROWS_IN_TURN),
    .AXI_DATA_W         (CFG_AXI_DATA_W),
    .AXI_ADDR_W         (CFG_AXI_ADDR_W),
    .AXI_ID_W           (CFG_AXI_ID_W),
    .MAX_RD_OUT         (CFG_MAX_RD_OUT),
    .MAX_WR_OUT         (CFG_MAX_WR_OUT),
    .FRAMES_IN_FLIGHT   (CFG_FRAMES_IN_FLIGHT),
    .FME_EN             (CFG_FME_EN),
    .APB_ADDR_W         (ApbAddrW),
    .MEM_RBUF_SRC_BEATS (64),
    .MEM_RBUF_FILL_BEATS(64),
    .MEM_RBUF_CF_BEATS  (128),
    .MEM_ORD_DEPTH      (16)
  ) u_venc (
    .core_clk     (core_clk),
    .core_rst_n   (core_rst_n),
    .axi_aclk     (axi_aclk),
    .axi_aresetn  (axi_aresetn),
    .PCLK         (PCLK),
    .PRESETn      (PRESETn),
    .test_en      (test_en),
    .irq          (irq),
    .m_axi_awid   (m_axi_awid),
    .m_axi_awaddr (m_axi_awaddr),
    .m_axi_awlen  (m_axi_awlen),
    .m_axi_awsize (m_axi_awsize),
    .m_axi_awburst(m_axi_awburst),
    .m_axi_awlock (m_axi_awlock),
    .m_axi_awcache(m_axi_awcache),
    .m_axi_awprot (m_axi_awprot),
    .m_axi_awqos  (m_axi_awqos),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_wdata  (m_axi_wdata),
    .m_axi_wstrb  (m_axi_wstrb),
    .m_axi_wlast  (m_axi_wlast),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready),
    .m_axi_bid    (m_axi_bid),
    .m_axi_bresp  (m_axi_bresp),
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_bready (m_axi_bready),
    .m_axi_arid   (m_axi_arid),
    .m_axi_araddr (m_axi_araddr),
    .m_axi_arlen  (m_axi_arlen),
    .m_axi_arsize (m_axi_arsize),
    .m_axi_arburst(m_axi_arburst),
    .m_axi_arlock (m_axi_arlock),
    .m_axi_arcache(m_axi_arcache),
    .m_axi_arprot (m_axi_arprot),
    .m_axi_arqos  (m_axi_arqos),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rid    (m_axi_rid),
    .m_axi_rdata  (m_axi_rdata),
    .m_axi_rresp  (m_axi_rresp),
    .m_axi_rlast  (m_axi_rlast),
    .m_axi_rvalid (m_axi_rvalid),
    .m_axi_rready (m_axi_rready),
    .PSEL         (PSEL),
    .PENABLE      (PENABLE),
    .PWRITE       (PWRITE),
    .PADDR        (PADDR),
    .PWDATA       (PWDATA),
    .PSTRB        (PSTRB),
    .PPROT        (PPROT),
    .PRDATA       (PRDATA),
    .PREADY       (PREADY),
    .PSLVERR      (PSLVERR)
  );

endmodule
