// fv_tq_blk4_gen: stimulus generator of the block pipeline: random blocks, with a sweep that
// presents every QP in both rounding modes before the random phase.
class fv_tq_blk4_gen;
  int seq;
  int sweep_left = 2 * 52;

  function fv_tq_blk4_txn next();
    fv_tq_blk4_txn t = new();
    if (sweep_left > 0) begin
      sweep_left--;
      t.fill(sweep_left % 52, sweep_left >= 52 ? 1 : 0);
    end else begin
      t.fill($urandom_range(0, 51), $urandom_range(0, 1));
    end
    t.seq = seq++;
    return t;
  endfunction
endclass
