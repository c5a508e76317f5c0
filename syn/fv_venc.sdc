# Fulmar-VENC timing constraints (ASAP7: time in picoseconds).
# Clocks: core 500 MHz, AXI 400 MHz, APB 100 MHz, one port each.
current_design [current_design]

create_clock -name core_clk -period 2000 [get_ports core_clk]
create_clock -name axi_aclk -period 2500 [get_ports axi_aclk]
create_clock -name PCLK -period 10000 [get_ports PCLK]

# The three clocks are unrelated. Every signal between their domains passes through the common
# crossing cells (asynchronous FIFOs with Gray pointers, request/acknowledge handshake, two-flop
# synchronizers), whose timing does not depend on the phase between the clocks, so no path
# between the domains is timed.
set_clock_groups -asynchronous -group {core_clk} -group {axi_aclk} -group {PCLK}

# Port delays: a quarter of the period outside the block on each side, relative to the clock of
# the port's domain. Resets and test_en are timed as inputs of their domain as well.
set io_fraction 0.25
proc fv_io_delays {clk period inputs outputs} {
  global io_fraction
  set delay [expr {$period * $io_fraction}]
  if {[llength $inputs] > 0} {
    set_input_delay $delay -clock $clk $inputs
  }
  if {[llength $outputs] > 0} {
    set_output_delay $delay -clock $clk $outputs
  }
}

# Core domain: its reset and the DFT enable
fv_io_delays core_clk 2000 [get_ports {core_rst_n test_en}] {}
# AXI domain: the AXI4 master and its reset
fv_io_delays axi_aclk 2500 \
  [get_ports {axi_aresetn m_axi_awready m_axi_wready m_axi_bid* m_axi_bresp* m_axi_bvalid
    m_axi_arready m_axi_rid* m_axi_rdata* m_axi_rresp* m_axi_rlast m_axi_rvalid}] \
  [get_ports {m_axi_awid* m_axi_awaddr* m_axi_awlen* m_axi_awsize* m_axi_awburst* m_axi_awlock
    m_axi_awcache* m_axi_awprot* m_axi_awqos* m_axi_awvalid m_axi_wdata* m_axi_wstrb* m_axi_wlast
    m_axi_wvalid m_axi_bready m_axi_arid* m_axi_araddr* m_axi_arlen* m_axi_arsize* m_axi_arburst*
    m_axi_arlock m_axi_arcache* m_axi_arprot* m_axi_arqos* m_axi_arvalid m_axi_rready}]
# APB domain: the register port, its reset and the interrupt
fv_io_delays PCLK 10000 \
  [get_ports {PRESETn PSEL PENABLE PWRITE PADDR* PWDATA* PSTRB* PPROT*}] \
  [get_ports {PRDATA* PREADY PSLVERR irq}]
