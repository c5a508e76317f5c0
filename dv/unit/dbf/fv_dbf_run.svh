// fv_dbf_run: one run of the deblocking test: the groups of one frame handed over between two
// switch points, under a tag of its own (a resumed frame takes a new tag with RUNR = 1,
// doc/architecture.rst, frame tags), its MBs in coding order, how many were handed over and
// whether the run-done event has come.
class fv_dbf_run;
  fv_dbf_frm frm;
  int        k;  // run index in the frame
  int        tag;
  fv_dbf_mbx mbs                          [$];
  int        sent;
  bit        done;

  function new(fv_dbf_frm frm, int k);
    int g1;
    this.frm = frm;
    this.k   = k;
    g1       = k + 1 < frm.nruns() ? frm.run_g0[k+1] : frm.groups();
    // The frame's MBs of groups run_g0[k] .. g1 - 1, in coding order
    foreach (frm.coded[i]) begin
      if (frm.coded[i].mby / 4 >= frm.run_g0[k] && frm.coded[i].mby / 4 < g1) begin
        mbs.push_back(frm.coded[i]);
      end
    end
  endfunction

  function bit last();
    return k == frm.nruns() - 1;
  endfunction
endclass
