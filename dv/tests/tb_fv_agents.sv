// tb_fv_agents: harness of fv_agents_test. One fv_axi_if between the test's AXI4 master and the
// memory agent, one fv_apb_if between the APB4 agent and the testbench register slave, and the
// two protocol checkers instantiated on them (as fv_venc_bind.sv binds them to fv_venc).
// The AXI data width comes from the define FV_AGENTS_DATA_W (128 unless the file list sets it);
// the outstanding limits follow the shipped configuration of that width (128 bits: 32 reads and
// 16 writes, multi-camera; 64 bits: 4 and 4, sensor-node).
// Clocks: axi_aclk 400 MHz (2.5 ns), PCLK 100 MHz (10 ns), random phases; both resets are
// asserted at time zero and released off the clock edges after a few cycles.
// The test name comes from +test_name=<name> (default fv_agents).
`timescale 1ns / 1ps

`ifndef FV_AGENTS_DATA_W
`define FV_AGENTS_DATA_W 128
`endif

module tb_fv_agents;

  localparam int DataW = `FV_AGENTS_DATA_W;
  localparam int AddrW = 40;
  localparam int IdW = 4;
  localparam int MaxRdOut = (DataW == 64) ? 4 : 32;
  localparam int MaxWrOut = (DataW == 64) ? 4 : 16;

  logic aclk;
  logic aresetn;
  logic pclk;
  logic presetn;

  initial begin
    aclk = 1'b0;
    #($urandom_range(0, 24) * 0.1ns);
    forever #1.25ns aclk = ~aclk;
  end

  initial begin
    pclk = 1'b0;
    #($urandom_range(0, 99) * 0.1ns);
    forever #5.0ns pclk = ~pclk;
  end

  initial begin
    aresetn = 1'b0;
    presetn = 1'b0;
    #(40ns + $urandom_range(1, 99) * 0.1ns);
    aresetn = 1'b1;
    #($urandom_range(1, 99) * 0.1ns);
    presetn = 1'b1;
  end

  fv_axi_if #(
    .DATA_W(DataW),
    .ADDR_W(AddrW),
    .ID_W  (IdW)
  ) axi (
    .aclk   (aclk),
    .aresetn(aresetn)
  );

  fv_apb_if apb (
    .PCLK   (pclk),
    .PRESETn(presetn)
  );

  fv_axi_protocol_chk #(
    .DATA_W    (DataW),
    .ADDR_W    (AddrW),
    .ID_W      (IdW),
    .MAX_RD_OUT(MaxRdOut),
    .MAX_WR_OUT(MaxWrOut),
    .ALIGNED   (1'b0)
  ) u_axi_chk (
    .aclk   (aclk),
    .aresetn(aresetn),
    .awid   (axi.awid),
    .awaddr (axi.awaddr),
    .awlen  (axi.awlen),
    .awsize (axi.awsize),
    .awburst(axi.awburst),
    .awlock (axi.awlock),
    .awcache(axi.awcache),
    .awprot (axi.awprot),
    .awqos  (axi.awqos),
    .awvalid(axi.awvalid),
    .awready(axi.awready),
    .wdata  (axi.wdata),
    .wstrb  (axi.wstrb),
    .wlast  (axi.wlast),
    .wvalid (axi.wvalid),
    .wready (axi.wready),
    .bid    (axi.bid),
    .bresp  (axi.bresp),
    .bvalid (axi.bvalid),
    .bready (axi.bready),
    .arid   (axi.arid),
    .araddr (axi.araddr),
    .arlen  (axi.arlen),
    .arsize (axi.arsize),
    .arburst(axi.arburst),
    .arlock (axi.arlock),
    .arcache(axi.arcache),
    .arprot (axi.arprot),
    .arqos  (axi.arqos),
    .arvalid(axi.arvalid),
    .arready(axi.arready),
    .rid    (axi.rid),
    .rdata  (axi.rdata),
    .rresp  (axi.rresp),
    .rlast  (axi.rlast),
    .rvalid (axi.rvalid),
    .rready (axi.rready)
  );

  fv_apb_protocol_chk #(
    .ADDR_W         (32),
    .MAX_WAIT_STATES(8)
  ) u_apb_chk (
    .PCLK   (pclk),
    .ref_clk(1'b0),
    .PRESETn(presetn),
    .PSEL   (apb.PSEL),
    .PENABLE(apb.PENABLE),
    .PWRITE (apb.PWRITE),
    .PADDR  (apb.PADDR),
    .PWDATA (apb.PWDATA),
    .PSTRB  (apb.PSTRB),
    .PPROT  (apb.PPROT),
    .PRDATA (apb.PRDATA),
    .PREADY (apb.PREADY),
    .PSLVERR(apb.PSLVERR)
  );

  tb_fv_agents_apb_slave u_apb_slave (
    .PCLK   (pclk),
    .PRESETn(presetn),
    .PSEL   (apb.PSEL),
    .PENABLE(apb.PENABLE),
    .PWRITE (apb.PWRITE),
    .PADDR  (apb.PADDR),
    .PWDATA (apb.PWDATA),
    .PSTRB  (apb.PSTRB),
    .PPROT  (apb.PPROT),
    .PRDATA (apb.PRDATA),
    .PREADY (apb.PREADY),
    .PSLVERR(apb.PSLVERR)
  );

  initial begin
    fv_agents_test #(DataW, AddrW, IdW, MaxRdOut, MaxWrOut) test;
    string                                                  name;
    if (!$value$plusargs("test_name=%s", name)) name = "fv_agents";
    test = new(axi, apb, name);
    test.run();
  end

endmodule
