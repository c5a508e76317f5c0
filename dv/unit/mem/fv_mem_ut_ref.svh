// fv_mem_ut_ref: the testbench's reference memory image and page locks. A byte never written
// through the memory port nor initialized by the test reads as the memory model's documented
// fill value of its address (fv_axi_mem_store::fill_value). A write is applied when its client
// receives an OKAY response, with its strobes. Bursts never cross 4 KB, so each request lies in
// one page; a read is generated only on a page with no write in flight, a write only on a page
// with nothing in flight, which makes every read's expected data independent of the order in
// which mem serves the clients (the interface orders responses per client only).
class fv_mem_ut_ref;

  bit                          [7:0] img[longint unsigned];
  int unsigned                       rd_lock[longint unsigned];
  int unsigned                       wr_lock[longint unsigned];
  bit                                dut_written[longint unsigned];  // page written through mem
  fv_axi_pkg::fv_axi_mem_store       store;

  function new(fv_axi_pkg::fv_axi_mem_store store);
    this.store = store;
  endfunction

  function bit [7:0] expect_byte(longint unsigned addr);
    if (img.exists(addr)) return img[addr];
    return store.fill_value(addr);
  endfunction

  function bit can_read(longint unsigned key);
    return !(wr_lock.exists(key) && wr_lock[key] != 0);
  endfunction

  function bit can_write(longint unsigned key);
    return can_read(key) && !(rd_lock.exists(key) && rd_lock[key] != 0);
  endfunction

  function void lock(longint unsigned key, bit is_write);
    if (is_write) wr_lock[key] = (wr_lock.exists(key) ? wr_lock[key] : 0) + 1;
    else rd_lock[key] = (rd_lock.exists(key) ? rd_lock[key] : 0) + 1;
  endfunction

  function void unlock(longint unsigned key, bit is_write);
    if (is_write) wr_lock[key]--;
    else rd_lock[key]--;
  endfunction

  function bit locked(longint unsigned key);
    return !can_write(key);
  endfunction

  function void apply_write(fv_mem_ut_req r);
    foreach (r.wdata[i]) if (r.wstrb[i]) img[r.addr+longint'(i)] = r.wdata[i];
    dut_written[r.page_key] = 1'b1;
  endfunction

  // A page whose content is unknown (a write was in flight at a reset): give the store and the
  // image the same new random content.
  function void reinit_page(longint unsigned key);
    for (longint unsigned a = key * 4096; a < (key + 1) * 4096; a++) begin
      bit [7:0] v = 8'($urandom);
      img[a] = v;
      store.write_byte(a, v);
    end
  endfunction

  // After a reset: pages with writes in flight get new content; no lock remains.
  function void reset_locks();
    foreach (wr_lock[k]) if (wr_lock[k] != 0) reinit_page(k);
    rd_lock.delete();
    wr_lock.delete();
  endfunction

  function int unsigned locks_held();
    int unsigned n = 0;
    foreach (rd_lock[k]) n += rd_lock[k];
    foreach (wr_lock[k]) n += wr_lock[k];
    return n;
  endfunction

endclass
