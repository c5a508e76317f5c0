# Fulmar-VENC timing constraints (ASAP7: time in picoseconds).
# Clocks: core 500 MHz, AXI 400 MHz, APB 100 MHz, one port each.
current_design [current_design]

create_clock -name core_clk -period 2000 [get_ports core_clk]
create_clock -name axi_aclk -period 2500 [get_ports axi_aclk]
create_clock -name PCLK -period 10000 [get_ports PCLK]

# The three clocks are unrelated. Every signal between their domains passes through the common
# crossing cells: fv_fifo_async (Gray pointers, core and AXI domains, in fv_mem_xing) and
# fv_sync_handshake (two-phase request/acknowledge with a held payload, APB and core domains, in
# fv_sch_regs); the resets through fv_rst_sync. The paths these cells launch into the other
# domain get a maximum delay below, datapath only: the phase between the clocks is unknown, so
# the bound replaces the clock edges and the clock latencies are ignored (the datapath-only form
# that SDC and OpenSTA spell -ignore_clock_latency). The bound is one period of the faster clock
# of the pair, which every rule below needs at most:
#   - Gray pointer to the first synchronizer stage (wr_gray_q, rd_gray_q): one bit changes per
#     update of the pointer. While the bits' delays differ by less than a period of either
#     clock, the first stage samples the old or the new pointer, never a mix of the two.
#   - FIFO data array to the read domain (fifo_mem_q through the read port): an entry is written
#     on the same write edge that advances the Gray pointer, and the read side sees the pointer
#     only after SYNC_STAGES (two) of its own edges; a data delay below one read period keeps
#     the entry stable before it is read.
#   - Handshake request and acknowledge toggles to the first synchronizer stage (src_req_q,
#     dst_ack_q): single bits; the bound keeps the crossing latency that doc/sched_regs.rst
#     states (one destination period of flight, then the synchronizer).
#   - Handshake payload (src_data_q to dst_data_q): the payload is held from before the request
#     toggle until the acknowledge; the destination captures it SYNC_STAGES edges after the
#     toggle, so it must arrive within (SYNC_STAGES - 1) destination periods (fv_sync_handshake).
# A path between the domains that none of these covers is timed as a synchronous path against
# the nearest edges of the two clocks; syn/sta_top.tcl lists every such path (a crossing outside
# the crossing cells, which the design does not expect). Hold is not checked between the
# domains: with an unknown phase every arrival order occurs, and the crossing cells tolerate any.
foreach clk_a {core_clk axi_aclk PCLK} {
  foreach clk_b {core_clk axi_aclk PCLK} {
    if {$clk_a ne $clk_b} {
      set_false_path -hold -from [get_clocks $clk_a] -to [get_clocks $clk_b]
    }
  }
}
# Each constraint is recorded with the number of objects it found at each end
# (fv_xing_report), so that a timing script can check that none found nothing.
set fv_xing_report {}
proc fv_xing_max_delay {name delay from_list to_list} {
  global fv_xing_report
  lappend fv_xing_report [list $name [llength $from_list] [llength $to_list]]
  if {[llength $from_list] > 0 && [llength $to_list] > 0} {
    set_max_delay -ignore_clock_latency $delay -from $from_list -to $to_list
  }
}
proc fv_xing_cells {pattern} {
  return [get_cells -hierarchical -quiet $pattern]
}
proc fv_xing_outputs {pattern} {
  set cells [fv_xing_cells $pattern]
  if {[llength $cells] == 0} {
    return {}
  }
  return [get_pins -of_objects $cells -filter "direction == output"]
}
# Bounds: one period of the faster clock of the domains each cell connects (ps). The
# asynchronous FIFOs connect the core (2 ns) and AXI (2.5 ns) domains, the handshakes the APB
# (10 ns) and core domains.
set fifo_bound 2000
set handshake_bound 2000
# Gray pointers to their synchronizer's stages (a pointer register reaches only the first stage
# of its own synchronizer). The most significant bit of a Gray code equals that of the binary
# pointer, so synthesis keeps one flip-flop for both, named after the binary pointer: the
# binary pointers are named as starting points as well.
fv_xing_max_delay wr_gray $fifo_bound [fv_xing_cells *wr_gray_q*] [fv_xing_cells *u_sync_wr_ptr*]
fv_xing_max_delay rd_gray $fifo_bound [fv_xing_cells *rd_gray_q*] [fv_xing_cells *u_sync_rd_ptr*]
fv_xing_max_delay wr_msb $fifo_bound [fv_xing_cells *wr_bin_q*] [fv_xing_cells *u_sync_wr_ptr*]
fv_xing_max_delay rd_msb $fifo_bound [fv_xing_cells *rd_bin_q*] [fv_xing_cells *u_sync_rd_ptr*]
# FIFO data array through the read port to the read domain's registers: launched by the write
# clock, captured by the read clock (the array's own hold path stays a single-clock path).
set fifo_mem_q [fv_xing_outputs *fifo_mem_q*]
lappend fv_xing_report [list fifo_mem [llength $fifo_mem_q] 1]
if {[llength $fifo_mem_q] > 0} {
  foreach {wr_clk rd_clk} {core_clk axi_aclk axi_aclk core_clk} {
    set_max_delay -ignore_clock_latency $fifo_bound -from [get_clocks $wr_clk] \
      -through $fifo_mem_q -to [get_clocks $rd_clk]
  }
}
# Handshake toggles to their synchronizer's stages, and the held payload
fv_xing_max_delay req $handshake_bound [fv_xing_cells *src_req_q*] [fv_xing_cells *u_sync_req*]
fv_xing_max_delay ack $handshake_bound [fv_xing_cells *dst_ack_q*] [fv_xing_cells *u_sync_ack*]
# The destination payload register may carry the name of the output it drives (dst_data).
fv_xing_max_delay payload $handshake_bound [fv_xing_cells *src_data_q*] \
  [fv_xing_cells *dst_data*]

# Clock uncertainty: the margin for the clock source's jitter and, before clock-tree synthesis,
# for the skew between the block's clocks and the SoC's (the interconnect's flops are clocked
# by another tree): 5 % of the period for setup, 20 ps for hold. The same figures cover the
# paths inside the block, whose clock tree the layout flow builds.
foreach {clk period} {core_clk 2000 axi_aclk 2500 PCLK 10000} {
  set_clock_uncertainty -setup [expr {$period * 0.05}] [get_clocks $clk]
  set_clock_uncertainty -hold 20 [get_clocks $clk]
}

# Port delays, relative to the clock of the port's domain. Maximum (setup): a quarter of the
# period outside the block on each side. Minimum (hold): 0, the SoC's flop launching or
# capturing at the clock edge with no interconnect delay beyond it (the interconnect states no
# hold figure of its own): an input may change right at the edge, and an output must hold its
# value until the edge. Resets are timed as inputs of their domain as well.
set io_fraction 0.25
proc fv_io_delays {clk period inputs outputs} {
  global io_fraction
  set delay [expr {$period * $io_fraction}]
  if {[llength $inputs] > 0} {
    set_input_delay -max $delay -clock $clk $inputs
    set_input_delay -min 0 -clock $clk $inputs
  }
  if {[llength $outputs] > 0} {
    set_output_delay -max $delay -clock $clk $outputs
    set_output_delay -min 0 -clock $clk $outputs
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

# Port electrical environment. Every input other than the clocks is driven by the platform's
# smallest buffer (BUFx2_ASAP7_75t_R, its MIN_BUF_CELL), so input paths see a real slew and the
# block's input load counts; every output drives 3.898 fF, the platform's ABC_LOAD_IN_FF (about
# seven flip-flop D pins of 0.52 fF, or a short wire and a few gates). The clock ports stay
# ideal until the layout flow builds the clock trees.
set fv_clock_ports [get_ports {core_clk axi_aclk PCLK}]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y \
  [delete_from_list [all_inputs] $fv_clock_ports]
set_load 3.898 [all_outputs]

# Mission mode: test_en is tied to 0 (doc/integration.rst, design for test). Held at 0 here, so
# that the reset-synchronizer bypass multiplexers and the clock-gate enables are timed with the
# synchronized resets and the functional enables only; a switching test_en would otherwise
# appear as a core_clk input reaching the clear pins of the AXI and APB domains' flops.
set_case_analysis 0 [get_ports test_en]
