// fv_venc_reset_test: reset smoke test of the top level, for either configuration.
// Sequence: all three resets asserted at time zero (the DUT starts from random state); each is
// released at its own random time, off the clock edges; after the synchronizers settle every
// output must be known and idle (no AXI request valid, irq low) for IdleCycles core cycles while
// the AXI ready inputs and response payloads toggle at random. Then every register of the map
// (global block and every channel) is read and must complete within ApbTimeout PCLK cycles
// without PSLVERR and with its reset value (fv_venc_reg_model, from the register description
// sw/regs/fv_venc_regs.csv and the configuration; TIMER runs and is only read); a read and a
// write of unmapped addresses must complete with PSLVERR. The outputs stay idle throughout,
// and are also checked while the resets are asserted. The "known" checks (no X or Z) can fail
// only in a four-state simulator; Verilator is two-state and starts from random values instead.
// A watchdog on core_clk ends the test as failed if it has not finished.
// The test prints 'TEST PASSED <name>' or 'TEST FAILED <name>: ...' as its last line.
class fv_venc_reset_test;

  localparam int unsigned WatchdogCycles = 200000;  // core cycles before the test is a hang
  localparam int unsigned IdleCycles = 400;  // core cycles checked idle after reset
  localparam int unsigned ApbTimeout = 16;  // PCLK cycles for PREADY in the access phase
  localparam int unsigned SyncCycles = 8;  // PCLK cycles for every reset synchronizer
  // Unmapped register addresses: the register map occupies the lowest 4 KB of the 16-bit APB
  // space (fv_regs.vh), so the first word above it and the last word of the space are free.
  localparam int unsigned NumUnmapped = 2;
  localparam logic [31:0] UnmappedAddr[NumUnmapped] = '{32'h0000_1000, 32'h0000_FFFC};

  virtual tb_fv_venc_if vif;
  fv_venc_top_cfg       cfg;
  fv_venc_reg_model     rm;
  string                name;
  int unsigned          errors;
  bit                   randomize_ready;
  bit                   monitor_idle;
  string                phase;

  function new(virtual tb_fv_venc_if vif, string name);
    this.vif    = vif;
    this.name   = name;
    this.errors = 0;
    cfg         = new();
    rm          = new(cfg);
  endfunction

  // Record a failed check; the first few are printed.
  function void fail(string msg);
    errors++;
    if (errors <= 10) $display("%t ERROR %s: %s", $time, name, msg);
  endfunction

  // Check the outputs that must be idle while no register has been written.
  function void check_idle(string phase);
    if (vif.out_known !== 1'b1) fail({phase, ": an output is not known"});
    if (vif.awvalid !== 1'b0) fail({phase, ": m_axi_awvalid is not low"});
    if (vif.wvalid !== 1'b0) fail({phase, ": m_axi_wvalid is not low"});
    if (vif.arvalid !== 1'b0) fail({phase, ": m_axi_arvalid is not low"});
    if (vif.irq !== 1'b0) fail({phase, ": irq is not low"});
  endfunction

  // Inputs at their idle values; AXI responses never valid (no request is outstanding).
  task automatic drive_idle();
    vif.test_en = 1'b0;
    vif.PSEL    = 1'b0;
    vif.PENABLE = 1'b0;
    vif.PWRITE  = 1'b0;
    vif.PADDR   = 32'd0;
    vif.PWDATA  = 32'd0;
    vif.PSTRB   = 4'd0;
    vif.PPROT   = 3'd0;
    vif.awready = 1'b0;
    vif.wready  = 1'b0;
    vif.arready = 1'b0;
    vif.bvalid  = 1'b0;
    vif.rvalid  = 1'b0;
  endtask

  // Random AXI ready inputs on every AXI clock edge.
  task automatic toggle_ready();
    forever begin
      @(posedge vif.axi_aclk);
      if (randomize_ready) begin
        vif.awready <= 1'($urandom);
        vif.wready  <= 1'($urandom);
        vif.arready <= 1'($urandom);
      end
    end
  endtask

  task automatic watchdog();
    repeat (WatchdogCycles) @(posedge vif.core_clk);
    $display("TEST FAILED %s: watchdog expired after %0d core cycles", name, WatchdogCycles);
    $finish;
  endtask

  // Assert the three resets, hold them, then release each at a random time off the edges. At
  // time zero a two-state simulator starts every flop at a random value, the reset
  // synchronizers included: a synchronized reset may start released while its input is low
  // from the start, with no falling edge to clear it, and it would then stay released until the
  // first clock edge, where the bound checkers already sample it. So test_en = 1 at first
  // (doc/integration.rst, design for test: every reset synchronizer bypassed): every reset net
  // is low at once; test_en returns to 0 after the synchronizers have been cleared by clock
  // edges, before any reset is released.
  task automatic reset_phase();
    vif.core_rst_n  = 1'b0;
    vif.axi_aresetn = 1'b0;
    vif.PRESETn     = 1'b0;
    drive_idle();
    vif.test_en = 1'b1;
    repeat (2) @(posedge vif.PCLK);
    vif.test_en = 1'b0;
    repeat (2 + $urandom_range(0, 8)) @(posedge vif.PCLK);
    check_idle("in reset");
    fork
      begin
        #($urandom_range(1, 199) * 0.1ns);
        vif.core_rst_n = 1'b1;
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
    repeat (SyncCycles) @(posedge vif.PCLK);
  endtask

  // Once enabled, check the idle outputs on every core cycle, APB accesses included.
  task automatic idle_monitor();
    forever begin
      @(negedge vif.core_clk);
      if (monitor_idle) check_idle(phase);
    end
  endtask

  task automatic wait_core_cycles(int unsigned cycles);
    repeat (cycles) @(posedge vif.core_clk);
  endtask

  // One APB4 transfer: setup phase, access phase, wait for PREADY. Returns PSLVERR and PRDATA.
  task automatic apb_access(input bit write, input logic [31:0] addr, input logic [31:0] wdata,
                            output bit slverr, output logic [31:0] rdata, output bit timeout);
    int unsigned waited;
    @(posedge vif.PCLK);
    vif.PSEL    <= 1'b1;
    vif.PENABLE <= 1'b0;
    vif.PWRITE  <= write;
    vif.PADDR   <= addr;
    vif.PWDATA  <= write ? wdata : 32'd0;
    vif.PSTRB   <= write ? 4'hF : 4'h0;
    vif.PPROT   <= 3'd0;
    @(posedge vif.PCLK);
    vif.PENABLE <= 1'b1;
    waited  = 0;
    timeout = 1'b0;
    // PREADY, PSLVERR and PRDATA are sampled in the low phase before the completing edge,
    // where they are stable, so that no sample races the DUT's updates at that edge.
    forever begin
      @(negedge vif.PCLK);
      if (vif.PREADY === 1'b1) break;
      waited++;
      if (waited >= ApbTimeout) begin
        timeout = 1'b1;
        break;
      end
    end
    slverr = (vif.PSLVERR === 1'b1);
    rdata  = vif.PRDATA;
    @(posedge vif.PCLK);
    vif.PSEL    <= 1'b0;
    vif.PENABLE <= 1'b0;
  endtask

  // Every register of the map reads its reset value without PSLVERR.
  task automatic apb_reset_value_checks();
    foreach (rm.regs[i]) begin
      fv_venc_reg_model::reg_t r = rm.regs[i];
      for (int unsigned ch = 0; ch < (r.chan ? cfg.num_ch : 1); ch++) begin
        logic  [31:0] a = rm.addr(r, ch);
        logic  [31:0] expv = rm.reset_value(r, a);
        bit           slverr;
        bit           timeout;
        logic  [31:0] rdata;
        string        where = $sformatf("APB read of %s at 0x%08h", r.name, a);
        if (r.chan) where = $sformatf("APB read of %s[%0d] at 0x%08h", r.name, ch, a);
        apb_access(1'b0, a, 32'd0, slverr, rdata, timeout);
        if (timeout) fail({where, ": no PREADY"});
        else if (slverr) fail({where, ": completed with PSLVERR"});
        else if ($isunknown(rdata)) fail({where, ": PRDATA not known"});
        else if (r.name != "TIMER" && rdata !== expv)
          fail($sformatf("%s: reset value 0x%08h, expected 0x%08h", where, rdata, expv));
      end
    end
  endtask

  task automatic apb_unmapped_checks();
    bit           slverr;
    bit           timeout;
    logic  [31:0] rdata;
    string        where;
    for (int i = 0; i < NumUnmapped; i++) begin
      where = $sformatf("APB read of unmapped address 0x%08h", UnmappedAddr[i]);
      apb_access(1'b0, UnmappedAddr[i], 32'd0, slverr, rdata, timeout);
      if (timeout) fail({where, ": no PREADY"});
      else if (!slverr) fail({where, ": completed without PSLVERR"});
      if ($isunknown(rdata)) fail({where, ": PRDATA not known"});
      where = $sformatf("APB write of unmapped address 0x%08h", UnmappedAddr[i]);
      apb_access(1'b1, UnmappedAddr[i], $urandom, slverr, rdata, timeout);
      if (timeout) fail({where, ": no PREADY"});
      else if (!slverr) fail({where, ": completed without PSLVERR"});
    end
  endtask

  task automatic run();
    $display("%s: starting", name);
    foreach (rm.msgs[i]) fail({"register map: ", rm.msgs[i]});
    randomize_ready = 1'b0;
    monitor_idle    = 1'b0;
    fork
      watchdog();
      toggle_ready();
      idle_monitor();
    join_none
    reset_phase();
    randomize_ready = 1'b1;
    phase           = "after reset";
    monitor_idle    = 1'b1;
    wait_core_cycles(IdleCycles);
    phase = "during APB accesses";
    apb_reset_value_checks();
    apb_unmapped_checks();
    phase = "after APB accesses";
    wait_core_cycles(IdleCycles / 4);
    if (errors == 0) $display("TEST PASSED %s", name);
    else $display("TEST FAILED %s: %0d errors", name, errors);
    $finish;
  endtask

endclass
