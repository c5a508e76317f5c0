// tb_fv_venc_top: harness of the top-level register and descriptor tests around one shipped
// configuration, selected by the runner's define: FV_CFG_MULTICAM (fv_venc_multicam) or
// FV_CFG_SENSOR (fv_venc_sensor). The DUT's AXI4 master port is connected to an fv_axi_if
// (served by the AXI4 memory agent of the test), its APB4 slave port to an fv_apb_if (driven by
// the APB4 agent); the protocol checkers are bound to fv_venc by dv/assert/top/fv_venc_bind.sv.
// Clocks: core_clk 500 MHz (2.0 ns), axi_aclk 400 MHz (2.5 ns), PCLK 100 MHz (10.0 ns), each
// with a random phase; +fv_core_ps=, +fv_axi_ps= and +fv_pclk_ps= set other periods in ps (so
// that the clocks can run at unrelated frequencies). The resets and test_en come from the test.
// The test is chosen by +fv_test=<regs|desc|rst>; the test name is +test_name=<name>, by default
// fv_venc_regs_<config>, fv_venc_top_desc_<config> or fv_venc_top_rst_<config>.
`timescale 1ns / 1ps

`ifdef FV_CFG_SENSOR
`define TB_FV_VENC_TOP_DUT fv_venc_sensor
`define TB_FV_VENC_TOP_CFG "sensor"
`else
`define TB_FV_VENC_TOP_DUT fv_venc_multicam
`define TB_FV_VENC_TOP_CFG "multicam"
`endif

module tb_fv_venc_top;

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

  tb_fv_venc_top_if vif ();

  fv_axi_if #(
    .DATA_W(DataW),
    .ADDR_W(AddrW),
    .ID_W  (IdW)
  ) axi (
    .aclk   (vif.axi_aclk),
    .aresetn(vif.axi_aresetn)
  );

  fv_apb_if apb (
    .PCLK   (vif.PCLK),
    .PRESETn(vif.PRESETn)
  );

  // Clock half periods in ps, from the plusargs or the stated clocks
  int unsigned core_half_ps;
  int unsigned axi_half_ps;
  int unsigned pclk_half_ps;

  function automatic int unsigned half_period_ps(string plusarg, int unsigned stated_ps);
    int unsigned period_ps;
    if (!$value$plusargs(plusarg, period_ps)) period_ps = stated_ps;
    if (period_ps < 2) period_ps = 2;
    return period_ps / 2;
  endfunction

  // Clocks with random phase
  initial begin
    core_half_ps   = half_period_ps("fv_core_ps=%d", 2000);
    vif.core_clk   = 1'b0;
    vif.core_cycle = 0;
    #($urandom_range(0, 19) * 0.1ns);
    forever begin
      #(core_half_ps * 1ps) vif.core_clk = ~vif.core_clk;
      if (vif.core_clk) vif.core_cycle = vif.core_cycle + 1;
    end
  end

  initial begin
    axi_half_ps  = half_period_ps("fv_axi_ps=%d", 2500);
    vif.axi_aclk = 1'b0;
    #($urandom_range(0, 24) * 0.1ns);
    forever #(axi_half_ps * 1ps) vif.axi_aclk = ~vif.axi_aclk;
  end

  initial begin
    pclk_half_ps = half_period_ps("fv_pclk_ps=%d", 10000);
    vif.PCLK     = 1'b0;
    #($urandom_range(0, 99) * 0.1ns);
    forever #(pclk_half_ps * 1ps) vif.PCLK = ~vif.PCLK;
  end

  `TB_FV_VENC_TOP_DUT u_dut (
    .core_clk     (vif.core_clk),
    .core_rst_n   (vif.core_rst_n),
    .axi_aclk     (vif.axi_aclk),
    .axi_aresetn  (vif.axi_aresetn),
    .PCLK         (vif.PCLK),
    .PRESETn      (vif.PRESETn),
    .test_en      (vif.test_en),
    .irq          (vif.irq),
    .m_axi_awid   (axi.awid),
    .m_axi_awaddr (axi.awaddr),
    .m_axi_awlen  (axi.awlen),
    .m_axi_awsize (axi.awsize),
    .m_axi_awburst(axi.awburst),
    .m_axi_awlock (axi.awlock),
    .m_axi_awcache(axi.awcache),
    .m_axi_awprot (axi.awprot),
    .m_axi_awqos  (axi.awqos),
    .m_axi_awvalid(axi.awvalid),
    .m_axi_awready(axi.awready),
    .m_axi_wdata  (axi.wdata),
    .m_axi_wstrb  (axi.wstrb),
    .m_axi_wlast  (axi.wlast),
    .m_axi_wvalid (axi.wvalid),
    .m_axi_wready (axi.wready),
    .m_axi_bid    (axi.bid),
    .m_axi_bresp  (axi.bresp),
    .m_axi_bvalid (axi.bvalid),
    .m_axi_bready (axi.bready),
    .m_axi_arid   (axi.arid),
    .m_axi_araddr (axi.araddr),
    .m_axi_arlen  (axi.arlen),
    .m_axi_arsize (axi.arsize),
    .m_axi_arburst(axi.arburst),
    .m_axi_arlock (axi.arlock),
    .m_axi_arcache(axi.arcache),
    .m_axi_arprot (axi.arprot),
    .m_axi_arqos  (axi.arqos),
    .m_axi_arvalid(axi.arvalid),
    .m_axi_arready(axi.arready),
    .m_axi_rid    (axi.rid),
    .m_axi_rdata  (axi.rdata),
    .m_axi_rresp  (axi.rresp),
    .m_axi_rlast  (axi.rlast),
    .m_axi_rvalid (axi.rvalid),
    .m_axi_rready (axi.rready),
    .PSEL         (apb.PSEL),
    .PENABLE      (apb.PENABLE),
    .PWRITE       (apb.PWRITE),
    .PADDR        (apb.PADDR[ApbAddrW-1:0]),
    .PWDATA       (apb.PWDATA),
    .PSTRB        (apb.PSTRB),
    .PPROT        (apb.PPROT),
    .PRDATA       (apb.PRDATA),
    .PREADY       (apb.PREADY),
    .PSLVERR      (apb.PSLVERR)
  );

  // Every output of the DUT reduced to one known flag. Verilator simulates two states, so the
  // flag is always 1 there (the random initial state stands in for X); it can fail only in a
  // four-state simulator.
  assign vif.out_known = !$isunknown(
    {
      vif.irq,
      axi.awid,
      axi.awaddr,
      axi.awlen,
      axi.awsize,
      axi.awburst,
      axi.awlock,
      axi.awcache,
      axi.awprot,
      axi.awqos,
      axi.awvalid,
      axi.wdata,
      axi.wstrb,
      axi.wlast,
      axi.wvalid,
      axi.bready,
      axi.arid,
      axi.araddr,
      axi.arlen,
      axi.arsize,
      axi.arburst,
      axi.arlock,
      axi.arcache,
      axi.arprot,
      axi.arqos,
      axi.arvalid,
      axi.rready,
      apb.PRDATA,
      apb.PREADY,
      apb.PSLVERR
    }
  );

  initial begin
    fv_venc_top_cfg                                                            cfg;
    fv_venc_regs_test #(DataW, AddrW, IdW, CFG_MAX_RD_OUT, CFG_MAX_WR_OUT)     regs_test;
    fv_venc_top_desc_test #(DataW, AddrW, IdW, CFG_MAX_RD_OUT, CFG_MAX_WR_OUT) desc_test;
    fv_venc_top_rst_test #(DataW, AddrW, IdW, CFG_MAX_RD_OUT, CFG_MAX_WR_OUT)  rst_test;
    string                                                                     which;
    string                                                                     name;
    cfg = new();
    if (!$value$plusargs("fv_test=%s", which)) which = "regs";
    if (!$value$plusargs("test_name=%s", name))
      name = {(which == "regs") ? "fv_venc_" : "fv_venc_top_", which, "_", `TB_FV_VENC_TOP_CFG};
    $display("%s: clock periods core %0d ps, AXI %0d ps, PCLK %0d ps", name, 2 * half_period_ps(
             "fv_core_ps=%d", 2000), 2 * half_period_ps("fv_axi_ps=%d", 2500), 2 * half_period_ps(
             "fv_pclk_ps=%d", 10000));
    if (which == "regs") begin
      regs_test = new(vif, axi, apb, cfg, name);
      regs_test.run();
    end else if (which == "desc") begin
      desc_test = new(vif, axi, apb, cfg, name);
      desc_test.run();
    end else if (which == "rst") begin
      rst_test = new(vif, axi, apb, cfg, name);
      rst_test.run();
    end else begin
      $display("TEST FAILED %s: unknown +fv_test=%s", name, which);
      $finish;
    end
  end

endmodule
