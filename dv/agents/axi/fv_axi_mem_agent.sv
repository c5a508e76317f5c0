// fv_axi_mem_agent: the AXI4 memory agent of a test: configuration, sparse store, slave memory
// model and monitor on one fv_axi_if. start() forks the model and the monitor; the store's
// backdoor methods give the test direct access to memory (preloading inputs, reading results).
class fv_axi_mem_agent #(
  int DATA_W = 128,
  int ADDR_W = 40,
  int ID_W   = 4
);

  virtual fv_axi_if #(.DATA_W(DATA_W), .ADDR_W(ADDR_W), .ID_W(ID_W)) vif;
  fv_axi_mem_cfg                                                     cfg;
  fv_axi_mem_store                                                   store;
  fv_axi_mem_slave #(DATA_W, ADDR_W, ID_W)                           slave;
  fv_axi_monitor #(DATA_W, ADDR_W, ID_W)                             monitor;

  function new(
  virtual fv_axi_if #(
    .DATA_W(DATA_W),
    .ADDR_W(ADDR_W),
    .ID_W  (ID_W)
  ) vif,
               fv_axi_mem_cfg cfg = null, string name = "axi_mem");
    this.vif = vif;
    if (cfg == null) this.cfg = new();
    else this.cfg = cfg;
    store   = new();
    slave   = new(vif, this.cfg, store, name);
    monitor = new(vif);
  endfunction

  task start();
    fork
      slave.run();
      monitor.run();
    join_none
  endtask

  // Backdoor access
  function void write_bytes(longint unsigned addr, const ref bit [7:0] bytes[$]);
    store.write_bytes(addr, bytes);
  endfunction

  function void read_bytes(longint unsigned addr, int unsigned count, ref bit [7:0] bytes[$]);
    store.read_bytes(addr, count, bytes);
  endfunction

  // Wait until the model has nothing in flight, or give up after max_cycles AXI cycles.
  task wait_idle(int unsigned max_cycles, output bit timed_out);
    timed_out = 1'b0;
    for (int unsigned i = 0; i < max_cycles; i++) begin
      @(posedge vif.aclk);
      if (slave.idle()) return;
    end
    timed_out = 1'b1;
  endtask

endclass
