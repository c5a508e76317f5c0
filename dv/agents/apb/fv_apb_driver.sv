// fv_apb_driver: APB4 master driver. A transfer waits a random number of idle PCLK cycles
// (idle_min..idle_max), drives the setup phase for one cycle and the access phase until PREADY,
// then returns PRDATA and PSLVERR sampled at the completing edge. PSEL and PENABLE drop after
// the transfer; the address, control and data are held through the access phase as APB4
// requires. Transfers from concurrent threads are serialized (one at a time, as APB4 allows).
// If PREADY stays low for timeout access cycles the transfer ends, is marked timed_out and the
// driver reports an error.
class fv_apb_driver;

  virtual fv_apb_if vif;
  int unsigned      idle_min;
  int unsigned      idle_max;
  int unsigned      timeout;
  semaphore         bus;
  int unsigned      n_timeouts;

  function new(virtual fv_apb_if vif);
    this.vif   = vif;
    idle_min   = 0;
    idle_max   = 3;
    timeout    = 64;
    bus        = new(1);
    n_timeouts = 0;
  endfunction

  task drive_idle();
    vif.PSEL    <= 1'b0;
    vif.PENABLE <= 1'b0;
    vif.PWRITE  <= 1'b0;
    vif.PADDR   <= '0;
    vif.PWDATA  <= '0;
    vif.PSTRB   <= '0;
    vif.PPROT   <= '0;
  endtask

  task transfer(fv_apb_txn t);
    int unsigned waited;
    bus.get(1);
    repeat ($urandom_range(idle_max, idle_min)) @(posedge vif.PCLK);
    @(posedge vif.PCLK);
    while (vif.PRESETn !== 1'b1) @(posedge vif.PCLK);
    t.start_time = $time;
    // Setup phase
    vif.PSEL    <= 1'b1;
    vif.PENABLE <= 1'b0;
    vif.PWRITE  <= t.write;
    vif.PADDR   <= t.addr;
    vif.PWDATA  <= t.wdata;
    vif.PSTRB   <= t.strb;
    vif.PPROT   <= t.prot;
    @(posedge vif.PCLK);
    // Access phase, until PREADY at a rising edge
    vif.PENABLE <= 1'b1;
    waited      = 0;
    t.timed_out = 1'b0;
    forever begin
      @(posedge vif.PCLK);
      if (vif.PREADY === 1'b1) break;
      waited++;
      if (waited >= timeout) begin
        t.timed_out = 1'b1;
        break;
      end
    end
    t.wait_states = waited;
    t.rdata       = vif.PRDATA;
    t.slverr      = (vif.PSLVERR === 1'b1);
    t.end_time    = $time;
    vif.PSEL    <= 1'b0;
    vif.PENABLE <= 1'b0;
    if (t.timed_out) begin
      n_timeouts++;
      $error("fv_apb_driver: no PREADY within %0d access cycles: %s", timeout, t.to_string());
    end
    bus.put(1);
  endtask

endclass
