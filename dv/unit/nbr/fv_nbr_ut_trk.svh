// fv_nbr_ut_trk: shared state of the neighbor-context testbench: the cycle count (advanced at
// the falling edge, so that every thread reads the same value at a rising edge), the frames in
// submission order and the MBs of the started frames in pipeline order (the order in which the
// MB sequencer dispatches them; every client serves them in that order), and the indices of the
// next MB of each client thread (md and tq each query in one thread and write back in another,
// so that write-backs can follow each other as closely as nbr accepts them).
class fv_nbr_ut_trk;
  longint         cyc;
  fv_nbr_ut_frame frames                                                                   [$];
  fv_nbr_ut_mb    pipe                                                                     [$];
  int             ime_next;
  int             md_next;  // next MB of md's queries
  int             wm_next;  // next MB of md's ME-final write-back
  int             nq_next;  // next MB of tq's query
  int             tq_next;  // next MB of tq's coding-final write-back
  int             epoch;  // reset count: a thread that sees it change drops its MB
  int             window;  // MBs between ime's next and tq's next at most (pipeline depth)

  function new();
    window = 12;
  endfunction

  function void add_run(fv_nbr_ut_frame f);
    foreach (f.mbs[i]) begin
      pipe.push_back(f.mbs[i]);
    end
  endfunction
endclass
