// fv_axi_txn: one AXI4 burst, read or write, as seen on the bus: the address-channel fields,
// the data bytes in beat order (beat i, byte lane j at index i * bus bytes + j), the write
// strobes, the response of every beat (reads) or of the burst (writes) and the cycles of the
// address handshake and of the last response. The memory model and the monitor also keep their
// progress through the burst in it (beat, ready_cycle).
class fv_axi_txn;

  bit is_write;
  int unsigned id;
  longint unsigned addr;
  int unsigned len;  // AxLEN: beats - 1
  int unsigned size;  // AxSIZE: log2 of the bytes per beat
  bit [1:0] burst;
  bit lock;
  bit [3:0] cache;
  bit [2:0] prot;
  bit [3:0] qos;
  bit [7:0] data[$];
  bit strb[$];
  bit [1:0] resp[$];  // reads: one per beat; writes: one entry
  longint unsigned seq;  // acceptance order among bursts of the same direction
  longint unsigned addr_cycle;  // cycle of the address handshake
  longint unsigned done_cycle;  // cycle of the last beat or of the write response
  // Progress of the memory model or the monitor
  int unsigned beat;
  longint unsigned ready_cycle;
  bit reject;  // illegal burst type or size: answered with SLVERR, no access
  bit stray;  // response injected without a request

  function new();
    beat   = 0;
    reject = 1'b0;
    stray  = 1'b0;
  endfunction

  function int unsigned beats();
    return len + 1;
  endfunction

  // Address of the first byte lane of beat i (aligned to the beat size after the first beat).
  function longint unsigned beat_base(int unsigned i, int unsigned bus_bytes);
    longint unsigned aligned = addr - (addr % longint'(bus_bytes));
    return aligned + longint'(i) * bus_bytes;
  endfunction

  // First byte lane that carries data in beat i (non-zero only in an unaligned first beat).
  function int unsigned first_lane(int unsigned i, int unsigned bus_bytes);
    return (i == 0) ? int'(addr % longint'(bus_bytes)) : 0;
  endfunction

  // Address one past the last byte of the burst, for INCR bursts of full-width beats.
  function longint unsigned end_addr(int unsigned bus_bytes);
    return beat_base(len + 1, bus_bytes);
  endfunction

  // An INCR burst whose bytes span two 4 KB pages.
  function bit crosses_4k();
    longint unsigned last = addr - (addr % (longint'(1) << size)) +
        (longint'(len) + 1) * (longint'(1) << size) - 1;
    return (addr / FV_AXI_BOUNDARY) != (last / FV_AXI_BOUNDARY);
  endfunction

  // Worst response of the burst: the largest code (DECERR above SLVERR above EXOKAY and OKAY).
  function bit [1:0] worst_resp();
    bit [1:0] worst = FV_AXI_RESP_OKAY;
    foreach (resp[i]) if (resp[i] > worst) worst = resp[i];
    return worst;
  endfunction

  function string to_string();
    return $sformatf(
      "%s id %0d addr 0x%0h len %0d size %0d burst %0d",
      is_write ? "write" : "read",
      id,
      addr,
      len,
      size,
      burst
    );
  endfunction

endclass
