// tb_fv_venc_reset: harness of fv_venc_reset_test around one shipped configuration.
// The configuration comes from the runner's define: FV_CFG_MULTICAM (fv_venc_multicam) or
// FV_CFG_SENSOR (fv_venc_sensor). Clocks: core_clk 500 MHz (2.0 ns), axi_aclk 400 MHz (2.5 ns),
// PCLK 100 MHz (10.0 ns), each with a random phase. The AXI response payloads (IDs, data,
// responses, last) change at random on every AXI clock edge while their valids stay low.
// The test name is fv_venc_reset_<config>, or the +test_name=<name> plusarg.
`timescale 1ns / 1ps

`ifdef FV_CFG_SENSOR
`define TB_FV_VENC_DUT fv_venc_sensor
`define TB_FV_VENC_CFG "sensor"
`else
`define TB_FV_VENC_DUT fv_venc_multicam
`define TB_FV_VENC_CFG "multicam"
`endif

module tb_fv_venc_reset;

`ifdef FV_CFG_SENSOR
  `include "fv_cfg_sensor.vh"
`else
  `include "fv_cfg_multicam.vh"
`endif
  `include "fv_regs.vh"

  localparam int DataW = CFG_AXI_DATA_W;
  localparam int AddrW = CFG_AXI_ADDR_W;
  localparam int IdW = CFG_AXI_ID_W;
  localparam int ApbAddrW = FV_APB_ADDR_W;

  tb_fv_venc_if vif ();

  // AXI4 master
  wire  [    IdW-1:0] m_axi_awid;
  wire  [  AddrW-1:0] m_axi_awaddr;
  wire  [        7:0] m_axi_awlen;
  wire  [        2:0] m_axi_awsize;
  wire  [        1:0] m_axi_awburst;
  wire                m_axi_awlock;
  wire  [        3:0] m_axi_awcache;
  wire  [        2:0] m_axi_awprot;
  wire  [        3:0] m_axi_awqos;
  wire  [  DataW-1:0] m_axi_wdata;
  wire  [DataW/8-1:0] m_axi_wstrb;
  wire                m_axi_wlast;
  wire  [    IdW-1:0] m_axi_arid;
  wire  [  AddrW-1:0] m_axi_araddr;
  wire  [        7:0] m_axi_arlen;
  wire  [        2:0] m_axi_arsize;
  wire  [        1:0] m_axi_arburst;
  wire                m_axi_arlock;
  wire  [        3:0] m_axi_arcache;
  wire  [        2:0] m_axi_arprot;
  wire  [        3:0] m_axi_arqos;
  logic [    IdW-1:0] m_axi_bid;
  logic [        1:0] m_axi_bresp;
  logic [    IdW-1:0] m_axi_rid;
  logic [  DataW-1:0] m_axi_rdata;
  logic [        1:0] m_axi_rresp;
  logic               m_axi_rlast;

  // Clocks with random phase
  initial begin
    vif.core_clk = 1'b0;
    #($urandom_range(0, 19) * 0.1ns);
    forever #1.0ns vif.core_clk = ~vif.core_clk;
  end

  initial begin
    vif.axi_aclk = 1'b0;
    #($urandom_range(0, 24) * 0.1ns);
    forever #1.25ns vif.axi_aclk = ~vif.axi_aclk;
  end

  initial begin
    vif.PCLK = 1'b0;
    #($urandom_range(0, 99) * 0.1ns);
    forever #5.0ns vif.PCLK = ~vif.PCLK;
  end

  // Random AXI response payloads; the valids come from the test and stay low.
  always @(posedge vif.axi_aclk) begin
    m_axi_bid   <= IdW'($urandom);
    m_axi_bresp <= 2'($urandom);
    m_axi_rid   <= IdW'($urandom);
    m_axi_rdata <= {(DataW / 32) {$urandom}};
    m_axi_rresp <= 2'($urandom);
    m_axi_rlast <= 1'($urandom);
  end

  `TB_FV_VENC_DUT u_dut (
    .core_clk     (vif.core_clk),
    .core_rst_n   (vif.core_rst_n),
    .axi_aclk     (vif.axi_aclk),
    .axi_aresetn  (vif.axi_aresetn),
    .PCLK         (vif.PCLK),
    .PRESETn      (vif.PRESETn),
    .test_en      (vif.test_en),
    .irq          (vif.irq),
    .m_axi_awid   (m_axi_awid),
    .m_axi_awaddr (m_axi_awaddr),
    .m_axi_awlen  (m_axi_awlen),
    .m_axi_awsize (m_axi_awsize),
    .m_axi_awburst(m_axi_awburst),
    .m_axi_awlock (m_axi_awlock),
    .m_axi_awcache(m_axi_awcache),
    .m_axi_awprot (m_axi_awprot),
    .m_axi_awqos  (m_axi_awqos),
    .m_axi_awvalid(vif.awvalid),
    .m_axi_awready(vif.awready),
    .m_axi_wdata  (m_axi_wdata),
    .m_axi_wstrb  (m_axi_wstrb),
    .m_axi_wlast  (m_axi_wlast),
    .m_axi_wvalid (vif.wvalid),
    .m_axi_wready (vif.wready),
    .m_axi_bid    (m_axi_bid),
    .m_axi_bresp  (m_axi_bresp),
    .m_axi_bvalid (vif.bvalid),
    .m_axi_bready (vif.bready),
    .m_axi_arid   (m_axi_arid),
    .m_axi_araddr (m_axi_araddr),
    .m_axi_arlen  (m_axi_arlen),
    .m_axi_arsize (m_axi_arsize),
    .m_axi_arburst(m_axi_arburst),
    .m_axi_arlock (m_axi_arlock),
    .m_axi_arcache(m_axi_arcache),
    .m_axi_arprot (m_axi_arprot),
    .m_axi_arqos  (m_axi_arqos),
    .m_axi_arvalid(vif.arvalid),
    .m_axi_arready(vif.arready),
    .m_axi_rid    (m_axi_rid),
    .m_axi_rdata  (m_axi_rdata),
    .m_axi_rresp  (m_axi_rresp),
    .m_axi_rlast  (m_axi_rlast),
    .m_axi_rvalid (vif.rvalid),
    .m_axi_rready (vif.rready),
    .PSEL         (vif.PSEL),
    .PENABLE      (vif.PENABLE),
    .PWRITE       (vif.PWRITE),
    .PADDR        (vif.PADDR[ApbAddrW-1:0]),
    .PWDATA       (vif.PWDATA),
    .PSTRB        (vif.PSTRB),
    .PPROT        (vif.PPROT),
    .PRDATA       (vif.PRDATA),
    .PREADY       (vif.PREADY),
    .PSLVERR      (vif.PSLVERR)
  );

  // Every output of the DUT reduced to one known flag. Verilator simulates two states, so the
  // flag is always 1 there (the random initial state stands in for X); it can fail only in a
  // four-state simulator.
  assign vif.out_known = !$isunknown(
    {
      vif.irq,
      m_axi_awid,
      m_axi_awaddr,
      m_axi_awlen,
      m_axi_awsize,
      m_axi_awburst,
      m_axi_awlock,
      m_axi_awcache,
      m_axi_awprot,
      m_axi_awqos,
      vif.awvalid,
      m_axi_wdata,
      m_axi_wstrb,
      m_axi_wlast,
      vif.wvalid,
      vif.bready,
      m_axi_arid,
      m_axi_araddr,
      m_axi_arlen,
      m_axi_arsize,
      m_axi_arburst,
      m_axi_arlock,
      m_axi_arcache,
      m_axi_arprot,
      m_axi_arqos,
      vif.arvalid,
      vif.rready,
      vif.PRDATA,
      vif.PREADY,
      vif.PSLVERR
    }
  );

  initial begin
    fv_venc_reset_test test;
    string             name;
    if (!$value$plusargs("test_name=%s", name)) name = {"fv_venc_reset_", `TB_FV_VENC_CFG};
    test = new(vif, name);
    test.run();
  end

endmodule
