// fv_fme_ut_trk: state shared by the fractional-search testbench classes: the cycle count
// (clock edges since the start), every frame and every MB of the test in coding order, and
// per MB the cycles of its handoff events (-1 until seen).
class fv_fme_ut_trk;
  longint         cyc;
  fv_fme_ut_frame frames  [$];
  fv_fme_ut_mb    mbs     [$];
  longint         rfn_xfer[$];  // rfn_fme header transfer, per MB index
  longint         md_offer[$];  // first cycle of the fme_md header offer
  longint         md_xfer [$];  // fme_md header transfer

  function void add(fv_fme_ut_mb mb);
    mb.idx = mbs.size();
    mbs.push_back(mb);
    rfn_xfer.push_back(-1);
    md_offer.push_back(-1);
    md_xfer.push_back(-1);
  endfunction
endclass
