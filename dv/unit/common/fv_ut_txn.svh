// fv_ut_txn: one stream entry with its random payload and the idle cycles before the next.
// Randomized with $urandom (seeded by the simulator seed) rather than randomize(), for speed.
class fv_ut_txn #(int W = 32);
  bit [W-1:0] data;
  int unsigned gap;

  function void fill(int unsigned gap_pct, int unsigned gap_max);
    for (int i = 0; i < W; i += 32) begin
      data = (data << 32) | W'($urandom());
    end
    gap = ($urandom_range(99) < gap_pct) ? $urandom_range(gap_max, 1) : 0;
  endfunction
endclass
