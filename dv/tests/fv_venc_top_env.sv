// fv_venc_top_env: environment of the top-level register and descriptor tests on the harness
// tb_fv_venc_top: the APB4 agent with its register helper, the AXI4 memory agent (random
// latency, cross-ID reordering, backpressure, error windows) with its monitor, the register
// expectations (fv_venc_reg_model, whose problems start() reports as failures), reset control,
// a cycle watchdog and the failure log.
// Every APB access goes through access(), which checks what holds for every access of the
// register port: PREADY within the wait-state bound at the clock ratio in use, WAIT_PCLK_CYCLES
// + ceil(WAIT_CORE_CYCLES x core period / PCLK period) with the periods measured at start()
// (doc/registers.rst, clock domains and wait states), PRDATA zero on a read with PSLVERR
// (doc/registers.rst, PSLVERR). The APB
// idle gap between accesses is random (idle_min..idle_max PCLK cycles) and PPROT random (it is
// ignored by the block).
class fv_venc_top_env #(
  int DATA_W     = 128,
  int ADDR_W     = 40,
  int ID_W       = 4,
  int MAX_RD_OUT = 32,
  int MAX_WR_OUT = 16
);

  typedef fv_axi_pkg::fv_axi_mem_agent#(DATA_W, ADDR_W, ID_W) mem_agent_t;
  typedef fv_venc_reg_model::reg_t reg_t;

  localparam int unsigned SyncPclk = 8;  // PCLK cycles for every reset synchronizer to settle

  virtual tb_fv_venc_top_if vif;
  virtual fv_axi_if #(
    .DATA_W(DATA_W),
    .ADDR_W(ADDR_W),
    .ID_W  (ID_W)
  ) axi_vif;
  virtual fv_apb_if apb_vif;
  fv_venc_top_cfg cfg;
  string name;
  fv_apb_pkg::fv_apb_agent apb;
  fv_axi_pkg::fv_axi_mem_cfg mem_cfg;
  mem_agent_t mem;
  fv_venc_reg_model rm;
  int unsigned errors;
  int unsigned max_errors_shown;
  longint core_cycle_at_reset;  // core cycle at which core_rst_n was released
  // Wait-state statistics per class of access
  int unsigned n_access;
  int unsigned max_wait_seen;
  // Clock periods measured at start() (time units of this file)
  realtime core_period;
  realtime pclk_period;

  function new(virtual tb_fv_venc_top_if vif,
               virtual fv_axi_if #(
                 .DATA_W(DATA_W),
                 .ADDR_W(ADDR_W),
                 .ID_W  (ID_W)
               ) axi_vif,
               virtual fv_apb_if apb_vif, fv_venc_top_cfg cfg, string name);
    this.vif            = vif;
    this.axi_vif        = axi_vif;
    this.apb_vif        = apb_vif;
    this.cfg            = cfg;
    this.name           = name;
    errors              = 0;
    max_errors_shown    = 100;
    n_access            = 0;
    max_wait_seen       = 0;
    core_period         = 0;
    pclk_period         = 0;
    apb                 = new(apb_vif);
    mem_cfg             = new();
    mem_cfg.max_rd_out  = MAX_RD_OUT;
    mem_cfg.max_wr_out  = MAX_WR_OUT;
    mem                 = new(axi_vif, mem_cfg, "axi_mem");
    rm                  = new(cfg);
    apb.driver.timeout  = 64;
    apb.driver.idle_min = 0;
    apb.driver.idle_max = 3;
  endfunction

  // Record a failed check; the first max_errors_shown are printed.
  function void fail(string msg);
    errors++;
    if (errors <= max_errors_shown) $display("%t ERROR %s: %s", $time, name, msg);
  endfunction

  function void note(string msg);
    $display("%t NOTE %s: %s", $time, name, msg);
  endfunction

  task automatic watchdog(longint unsigned cycles);
    for (longint unsigned i = 0; i < cycles; i++) @(posedge vif.core_clk);
    $display("TEST FAILED %s: watchdog expired after %0d core cycles (%0d errors before)", name,
             cycles, errors);
    $finish;
  endtask

  // Start the agents (the memory model follows axi_aresetn by itself).
  task automatic start();
    foreach (rm.msgs[i]) fail({"register map: ", rm.msgs[i]});
    apb.start();
    mem.start();
    fork
      measure_clocks();
    join_none
  endtask

  // Periods of the core clock and PCLK: time between two rising edges of each.
  task automatic measure_clocks();
    realtime t0;
    fork
      begin
        @(posedge vif.core_clk);
        t0 = $realtime;
        @(posedge vif.core_clk);
        core_period = $realtime - t0;
      end
      begin
        realtime p0;
        @(posedge vif.PCLK);
        p0 = $realtime;
        @(posedge vif.PCLK);
        pclk_period = $realtime - p0;
      end
    join
  endtask

  // Wait-state bound of a register access at the measured clock ratio (doc/registers.rst,
  // clock domains and wait states); 0 while a period is not yet measured.
  function int unsigned wait_bound();
    if (core_period <= 0 || pclk_period <= 0) return 0;
    return int'(rm.const_value(
      "WAIT_PCLK_CYCLES"
    )) + int'($ceil(
      real'(rm.const_value("WAIT_CORE_CYCLES")) * core_period / pclk_period
    ));
  endfunction

  // Assert the three resets together (doc/integration.rst, clocks and resets). At time zero a
  // two-state simulator starts every flop at a random value, the reset synchronizers included:
  // a synchronized reset may start released while its input is low from the start, with no
  // falling edge to clear it, and it would then stay released until the first clock edge, where
  // the bound checkers already sample it. So at time zero test_en = 1 as well (doc/integration.rst,
  // design for test: every reset synchronizer bypassed, each domain's reset straight from its
  // pin): every reset net is low at once, and release_resets() sets test_en to 0 again after
  // the synchronizers have been cleared by clock edges, before any reset is released. Later
  // resets fall from 1 with test_en = 0.
  task automatic assert_resets();
    vif.core_rst_n  = 1'b0;
    vif.axi_aresetn = 1'b0;
    vif.PRESETn     = 1'b0;
    vif.test_en     = ($time == 0);
  endtask

  // Hold the resets at least 4 PCLK cycles after the clocks run (test_en back to 0 on the way),
  // release each at its own random time off the clock edges, then let the synchronizers settle.
  task automatic release_resets();
    repeat (2) @(posedge vif.PCLK);
    vif.test_en = 1'b0;
    repeat (2 + $urandom_range(0, 4)) @(posedge vif.PCLK);
    fork
      begin
        #($urandom_range(1, 199) * 0.1ns);
        vif.core_rst_n      = 1'b1;
        core_cycle_at_reset = vif.core_cycle;
      end
      begin
        #($urandom_range(1, 199) * 0.1ns);
        vif.axi_aresetn = 1'b1;
      end
      begin
        #($urandom_range(1, 199) * 0.1ns);
        vif.PRESETn = 1'b1;
      end
    join
    repeat (SyncPclk) @(posedge vif.PCLK);
  endtask

  task automatic wait_pclk(int unsigned n);
    repeat (n) @(posedge vif.PCLK);
  endtask

  task automatic wait_core(int unsigned n);
    repeat (n) @(posedge vif.core_clk);
  endtask

  function string hex(bit [31:0] v);
    return $sformatf("0x%08h", v);
  endfunction

  // Name of the register at an address, for messages.
  function string where(bit [31:0] a);
    foreach (rm.regs[i]) begin
      if (!rm.regs[i].chan && a == 32'(rm.regs[i].ofs)) return rm.regs[i].name;
      if (rm.regs[i].chan && a >= 32'h100 && a < 32'h1000 && a[7:0] == rm.regs[i].ofs[7:0])
        return $sformatf("%s[%0d]", rm.regs[i].name, (a >> 8) - 1);
    end
    return $sformatf("address %s", hex(a));
  endfunction

  // One APB access with the checks that hold for every access.
  task automatic access (bit write, bit [31:0] a, bit [31:0] wdata, bit [3:0] strb,
                         output bit [31:0] rdata, output bit slverr, output int unsigned waits);
    fv_apb_pkg::fv_apb_txn t = new(write, a, wdata, strb);
    t.prot = 3'($urandom);
    apb.driver.transfer(t);
    rdata  = t.rdata;
    slverr = t.slverr;
    waits  = t.wait_states;
    n_access++;
    if (t.wait_states > max_wait_seen) max_wait_seen = t.wait_states;
    if (t.timed_out) fail({where(a), ": no PREADY: ", t.to_string()});
    else if (wait_bound() == 0) fail({where(a), ": clock periods not measured before an access"});
    else if (t.wait_states > wait_bound())
      fail($sformatf(
           "%s: %0d wait states, the bound at this clock ratio is %0d: %s",
           where(
             a
           ),
           t.wait_states,
           wait_bound(),
           t.to_string()
           ));
    if (!write && t.slverr && t.rdata != 0)
      fail({where(a), ": read with PSLVERR returned PRDATA ", hex(t.rdata), " (expected 0)"});
  endtask

  task automatic rd(bit [31:0] a, output bit [31:0] data, output bit slverr);
    int unsigned waits;
    access (1'b0, a, 32'd0, 4'h0, data, slverr, waits);
  endtask

  task automatic wr(bit [31:0] a, bit [31:0] data, output bit slverr, input bit [3:0] strb = 4'hF);
    int unsigned        waits;
    bit          [31:0] rdata;
    access (1'b1, a, data, strb, rdata, slverr, waits);
  endtask

  // Read that must complete without PSLVERR; returns the data.
  task automatic rd_ok(bit [31:0] a, output bit [31:0] data);
    bit slverr;
    rd(a, data, slverr);
    if (slverr) fail({where(a), ": read completed with PSLVERR (expected OKAY)"});
  endtask

  // Read and compare the bits of mask with exp.
  task automatic check(bit [31:0] a, bit [31:0] exp, bit [31:0] mask, string what);
    bit [31:0] data;
    rd_ok(a, data);
    if ((data & mask) != (exp & mask))
      fail($sformatf(
           "%s (%s): expected %s, observed %s (compared bits %s)",
           where(
             a
           ),
           what,
           hex(
             exp & mask
           ),
           hex(
             data & mask
           ),
           hex(
             mask
           )
           ));
  endtask

  // Write that must complete without PSLVERR.
  task automatic wr_ok(bit [31:0] a, bit [31:0] data, string what, input bit [3:0] strb = 4'hF);
    bit slverr;
    wr(a, data, slverr, strb);
    if (slverr)
      fail($sformatf(
           "%s (%s): write of %s strobes %b gave PSLVERR (expected OKAY)",
           where(
             a
           ),
           what,
           hex(
             data
           ),
           strb
           ));
  endtask

  // Write that must be refused with PSLVERR.
  task automatic wr_err(bit [31:0] a, bit [31:0] data, string what, input bit [3:0] strb = 4'hF);
    bit slverr;
    wr(a, data, slverr, strb);
    if (!slverr)
      fail(
        $sformatf(
        "%s (%s): write of %s strobes %b completed without PSLVERR", where(a), what, hex(data), strb
        ));
  endtask

  // Read that must be refused with PSLVERR (and PRDATA zero, checked by access()).
  task automatic rd_err(bit [31:0] a, string what);
    bit [31:0] data;
    bit        slverr;
    rd(a, data, slverr);
    if (!slverr) fail($sformatf("%s (%s): read completed without PSLVERR", where(a), what));
  endtask

  function bit [31:0] ga(string reg_name);
    return rm.addr_of(reg_name, 0);
  endfunction

  function bit [31:0] ca(string reg_name, int unsigned ch);
    return rm.addr_of(reg_name, ch);
  endfunction

  // Poll a register until (value & mask) == exp or max_reads reads; returns the last value.
  task automatic poll(bit [31:0] a, bit [31:0] mask, bit [31:0] exp, int unsigned max_reads,
                      output bit [31:0] value, output bit ok);
    bit slverr;
    ok = 1'b0;
    for (int unsigned i = 0; i < max_reads; i++) begin
      rd(a, value, slverr);
      if (!slverr && (value & mask) == (exp & mask)) begin
        ok = 1'b1;
        return;
      end
      wait_pclk(4);
    end
  endtask

  // irq must equal exp after settle PCLK cycles (irq is a register that follows the status one
  // PCLK cycle later, doc/registers.rst and interrupts).
  task automatic check_irq(bit exp, string what, int unsigned settle = 2);
    wait_pclk(settle);
    if (vif.irq !== exp) fail($sformatf("irq (%s): expected %0d, observed %b", what, exp, vif.irq));
  endtask

  // TIMER.TICK the specification allows at the current time: ticks of div + 1 core cycles since
  // the core reset was released, less a margin for the synchronizers and the read crossing.
  function longint unsigned tick_model(int unsigned div, longint since_cycle);
    return longint'(vif.core_cycle - since_cycle) / (longint'(div) + 1);
  endfunction

  function void finish();
    if (fv_chk_log_pkg::fv_chk_log::unexpected_total() != 0)
      fail($sformatf(
           "%0d protocol checker violations", fv_chk_log_pkg::fv_chk_log::unexpected_total()));
    if (errors == 0) $display("TEST PASSED %s", name);
    else $display("TEST FAILED %s: %0d errors", name, errors);
    $finish;
  endfunction

endclass
