// fv_venc_bind: binds the AXI4 and APB4 protocol checkers to every instance of fv_venc, on its
// top-level ports. The limits come from fv_venc's own parameters. The memory port issues
// beat-aligned bursts only (doc/interfaces.rst, memory-port client interface), so the AXI
// checker also requires aligned addresses. An APB access completes within FV_WAIT_PCLK_CYCLES +
// ceil(FV_WAIT_CORE_CYCLES x core period / PCLK period) wait states at any allowed clock ratio
// (doc/registers.rst, clock domains and wait states; 8 at the stated clocks' ratio or above
// 1.6), which the APB checker measures on core_clk and PCLK.
// File lists that read this file also read dv/agents/apb/fv_regs_pkg.sv before it,
// dv/assert/top/fv_chk_log_pkg.sv, dv/assert/axi/fv_axi_protocol_chk.sv and
// dv/assert/apb/fv_apb_protocol_chk.sv.
bind fv_venc fv_axi_protocol_chk #(
  .DATA_W    (AXI_DATA_W),
  .ADDR_W    (AXI_ADDR_W),
  .ID_W      (AXI_ID_W),
  .MAX_RD_OUT(MAX_RD_OUT),
  .MAX_WR_OUT(MAX_WR_OUT),
  .ALIGNED   (1'b1)
) u_fv_axi_protocol_chk (
  .aclk   (axi_aclk),
  .aresetn(axi_aresetn),
  .awid   (m_axi_awid),
  .awaddr (m_axi_awaddr),
  .awlen  (m_axi_awlen),
  .awsize (m_axi_awsize),
  .awburst(m_axi_awburst),
  .awlock (m_axi_awlock),
  .awcache(m_axi_awcache),
  .awprot (m_axi_awprot),
  .awqos  (m_axi_awqos),
  .awvalid(m_axi_awvalid),
  .awready(m_axi_awready),
  .wdata  (m_axi_wdata),
  .wstrb  (m_axi_wstrb),
  .wlast  (m_axi_wlast),
  .wvalid (m_axi_wvalid),
  .wready (m_axi_wready),
  .bid    (m_axi_bid),
  .bresp  (m_axi_bresp),
  .bvalid (m_axi_bvalid),
  .bready (m_axi_bready),
  .arid   (m_axi_arid),
  .araddr (m_axi_araddr),
  .arlen  (m_axi_arlen),
  .arsize (m_axi_arsize),
  .arburst(m_axi_arburst),
  .arlock (m_axi_arlock),
  .arcache(m_axi_arcache),
  .arprot (m_axi_arprot),
  .arqos  (m_axi_arqos),
  .arvalid(m_axi_arvalid),
  .arready(m_axi_arready),
  .rid    (m_axi_rid),
  .rdata  (m_axi_rdata),
  .rresp  (m_axi_rresp),
  .rlast  (m_axi_rlast),
  .rvalid (m_axi_rvalid),
  .rready (m_axi_rready)
);

bind fv_venc fv_apb_protocol_chk #(
  .ADDR_W         (APB_ADDR_W),
  .MAX_WAIT_STATES(fv_regs_pkg::FV_WAIT_PCLK_CYCLES),
  .WAIT_REF_CYCLES(fv_regs_pkg::FV_WAIT_CORE_CYCLES)
) u_fv_apb_protocol_chk (
  .PCLK   (PCLK),
  .ref_clk(core_clk),
  .PRESETn(PRESETn),
  .PSEL   (PSEL),
  .PENABLE(PENABLE),
  .PWRITE (PWRITE),
  .PADDR  (PADDR),
  .PWDATA (PWDATA),
  .PSTRB  (PSTRB),
  .PPROT  (PPROT),
  .PRDATA (PRDATA),
  .PREADY (PREADY),
  .PSLVERR(PSLVERR)
);
