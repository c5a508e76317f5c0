// fv_env_ring_emu: the env self-test's stand-in for the NAL packer's ring writes, written from
// doc/formats.rst (bitstream ring): the stream goes to offsets W, W + 1, ... modulo the ring size
// in write bursts of at most 256 bytes that never cross a 256-byte boundary (split at random
// lengths), only while the burst fits the free space (RD_PTR - W - 1) mod S; WR_PTR is published
// after each whole slice. Faults for the scoreboard's fault-injection tests: wrap_size other
// than the ring size (the writer wraps at the wrong offset and publishes that pointer), and
// ptr_skew added to the first published WR_PTR (not a slice end).
class fv_env_ring_emu;

  fv_axi_pkg::fv_axi_mem_store store;
  fv_env_addr_t                base;
  int                          size;
  int                          wrap_size;
  int                          ptr_skew;
  int                          w;
  int                          n_bursts;
  int                          n_boundary_bursts;
  int                          n_wraps;

  function new(fv_axi_pkg::fv_axi_mem_store mem_store, fv_env_addr_t ring_base, int ring_size,
               int start);
    store             = mem_store;
    base              = ring_base;
    size              = ring_size;
    wrap_size         = ring_size;
    ptr_skew          = 0;
    w                 = start;
    n_bursts          = 0;
    n_boundary_bursts = 0;
    n_wraps           = 0;
  endfunction

  // Writes one slice; returns -1 (nothing written) when it does not fit the free space.
  function int write_slice(const ref byte unsigned bytes[$], input int rd_ptr);
    int free;
    int k;
    free = (rd_ptr - w - 1 + size) % size;
    if (bytes.size() > free) return -1;
    k = 0;
    while (k < bytes.size()) begin
      int n;
      n = 256 - (w % 256);
      if (n > bytes.size() - k) n = bytes.size() - k;
      n = int'($urandom_range(unsigned'(n), 1));
      for (int i = 0; i < n; i++) begin
        store.write_byte(base + fv_env_addr_t'(w), bytes[k+i]);
        w = w + 1;
        if (w == wrap_size) begin
          w = 0;
          n_wraps++;
        end
      end
      if (w % 256 == 0) n_boundary_bursts++;
      k += n;
      n_bursts++;
    end
    return 0;
  endfunction

  // WR_PTR after the slices written so far.
  function int publish();
    int p = w + ptr_skew;
    ptr_skew = 0;
    return p;
  endfunction

endclass
