// fv_rfn_ut_trk: state shared by the refinement testbench classes: the cycle count (clock
// edges since the start) and every MB of the test in coding order, each with its index.
class fv_rfn_ut_trk;
  longint      cyc;
  fv_rfn_ut_mb mbs [$];

  function void add(fv_rfn_ut_mb mb);
    mb.idx = mbs.size();
    mbs.push_back(mb);
  endfunction
endclass
