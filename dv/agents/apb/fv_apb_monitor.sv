// fv_apb_monitor: passive APB4 monitor. At every rising edge of PCLK that completes a transfer
// (PSEL, PENABLE and PREADY high) it records the transfer in done (while record is set) and
// counts transfers, errors and wait states. It judges nothing: the rules are the bound APB
// checker's.
class fv_apb_monitor;

  virtual fv_apb_if vif;
  bit               record;
  fv_apb_txn        done     [$];
  int unsigned      n_reads;
  int unsigned      n_writes;
  int unsigned      n_slverr;
  int unsigned      n_wait;
  int unsigned      cur_wait;

  function new(virtual fv_apb_if vif);
    this.vif = vif;
    record   = 1'b1;
    n_reads  = 0;
    n_writes = 0;
    n_slverr = 0;
    n_wait   = 0;
    cur_wait = 0;
  endfunction

  task run();
    forever begin
      @(posedge vif.PCLK);
      if (vif.PRESETn !== 1'b1 || vif.PSEL !== 1'b1 || vif.PENABLE !== 1'b1) begin
        cur_wait = 0;
        continue;
      end
      if (vif.PREADY !== 1'b1) begin
        cur_wait++;
        n_wait++;
        continue;
      end
      begin
        fv_apb_txn t = new(vif.PWRITE, vif.PADDR, vif.PWDATA, vif.PSTRB);
        t.prot        = vif.PPROT;
        t.rdata       = vif.PRDATA;
        t.slverr      = (vif.PSLVERR === 1'b1);
        t.wait_states = cur_wait;
        t.end_time    = $time;
        cur_wait      = 0;
        if (t.write) n_writes++;
        else n_reads++;
        if (t.slverr) n_slverr++;
        if (record) done.push_back(t);
      end
    end
  endtask

endclass
