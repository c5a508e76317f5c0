// fv_ime_ut_trk: the MBs in flight in the unit under test, shared by the testbench's drivers
// and responders, each queue in coding order: MBs accepted from the source queue (until their
// record transfers), P and B MBs whose predictor has not been answered with FIN = 1, whose
// lease is not granted, and whose lease is granted and whose record is not loaded yet (the MB
// being scanned is the first of these); records transferred and awaiting their ME-final
// write-back in the predictor responder. A reset flushes them all.
class fv_ime_ut_trk;
  fv_ime_ut_mb acc_q       [$];
  fv_ime_ut_mb nbr_q       [$];
  fv_ime_ut_mb lease_q     [$];
  fv_ime_ut_mb scan_q      [$];
  fv_ime_ut_mb wb_q        [$];
  int          leases_held;
  longint      cyc;

  function void accept(fv_ime_ut_mb mb);
    acc_q.push_back(mb);
    if (mb.inter()) begin
      nbr_q.push_back(mb);
      lease_q.push_back(mb);
    end
  endfunction

  // Reset: every MB in flight is discarded, its frame ended; returns the number discarded
  function int flush();
    int n;
    n = acc_q.size();
    foreach (acc_q[i]) acc_q[i].frame.aborted = 1'b1;
    foreach (wb_q[i]) wb_q[i].frame.aborted = 1'b1;
    acc_q.delete();
    nbr_q.delete();
    lease_q.delete();
    scan_q.delete();
    wb_q.delete();
    leases_held = 0;
    return n;
  endfunction

  function bit idle();
    return acc_q.size() == 0 && wb_q.size() == 0;
  endfunction
endclass
