// fv_apb_agent: APB4 master agent: driver and monitor on one fv_apb_if, with read and write
// tasks that return PRDATA and PSLVERR. start() drives the bus idle and forks the monitor.
class fv_apb_agent;

  virtual fv_apb_if vif;
  fv_apb_driver     driver;
  fv_apb_monitor    monitor;

  function new(virtual fv_apb_if vif);
    this.vif = vif;
    driver   = new(vif);
    monitor  = new(vif);
  endfunction

  task start();
    driver.drive_idle();
    fork
      monitor.run();
    join_none
  endtask

  task write(bit [31:0] addr, bit [31:0] data, output bit slverr, input bit [3:0] strb = 4'hF);
    fv_apb_txn t = new(1'b1, addr, data, strb);
    driver.transfer(t);
    slverr = t.slverr;
  endtask

  task read(bit [31:0] addr, output bit [31:0] data, output bit slverr);
    fv_apb_txn t = new(1'b0, addr);
    driver.transfer(t);
    data   = t.rdata;
    slverr = t.slverr;
  endtask

endclass
