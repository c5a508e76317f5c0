// fv_apb_txn: one APB4 transfer: direction, address, write data and strobes, protection, and
// the completion: read data, PSLVERR, wait states (access-phase cycles with PREADY low) and
// whether the driver gave up waiting for PREADY.
class fv_apb_txn;

  bit                 write;
  bit          [31:0] addr;
  bit          [31:0] wdata;
  bit          [ 3:0] strb;
  bit          [ 2:0] prot;
  bit          [31:0] rdata;
  bit                 slverr;
  int unsigned        wait_states;
  bit                 timed_out;
  time                start_time;
  time                end_time;

  function new(bit write = 1'b0, bit [31:0] addr = '0, bit [31:0] wdata = '0,
               bit [3:0] strb = 4'hF);
    this.write = write;
    this.addr  = addr;
    this.wdata = write ? wdata : 32'd0;
    // APB4: PSTRB is low for reads
    this.strb  = write ? strb : 4'h0;
    this.prot  = 3'd0;
  endfunction

  function string to_string();
    if (write)
      return $sformatf(
        "write 0x%08h data 0x%08h strb %b: slverr %0d, %0d wait states",
        addr,
        wdata,
        strb,
        slverr,
        wait_states
      );
    return $sformatf(
      "read 0x%08h: data 0x%08h slverr %0d, %0d wait states", addr, rdata, slverr, wait_states
    );
  endfunction

endclass
