// fv_axi_mem_store: sparse byte memory of the AXI4 model (associative array by address) with
// backdoor access for tests. A byte never written reads as fill_value(addr), a fixed function of
// the address, and the read is counted in uninit_reads so that a test can require none.
class fv_axi_mem_store;

  bit          [7:0] mem[longint unsigned];
  int unsigned       uninit_reads;

  function new();
    uninit_reads = 0;
  endfunction

  // Value of a byte that was never written.
  function bit [7:0] fill_value(longint unsigned addr);
    return addr[7:0] ^ addr[15:8] ^ addr[23:16] ^ 8'hA5;
  endfunction

  function void write_byte(longint unsigned addr, bit [7:0] value);
    mem[addr] = value;
  endfunction

  function bit [7:0] read_byte(longint unsigned addr);
    if (mem.exists(addr)) return mem[addr];
    uninit_reads++;
    return fill_value(addr);
  endfunction

  function bit written(longint unsigned addr);
    return mem.exists(addr);
  endfunction

  // Backdoor block write and read.
  function void write_bytes(longint unsigned addr, const ref bit [7:0] bytes[$]);
    foreach (bytes[i]) mem[addr+longint'(i)] = bytes[i];
  endfunction

  function void read_bytes(longint unsigned addr, int unsigned count, ref bit [7:0] bytes[$]);
    bytes.delete();
    for (int unsigned i = 0; i < count; i++) bytes.push_back(read_byte(addr + longint'(i)));
  endfunction

  // Backdoor: fill [addr, addr + count) with random bytes.
  function void fill_random(longint unsigned addr, int unsigned count);
    for (int unsigned i = 0; i < count; i++) mem[addr+longint'(i)] = 8'($urandom);
  endfunction

  function void clear();
    mem.delete();
    uninit_reads = 0;
  endfunction

endclass
