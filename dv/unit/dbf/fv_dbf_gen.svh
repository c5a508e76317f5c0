// fv_dbf_gen: run schedule of the deblocking test. Frames come in pairs on two channels; their
// runs either interleave as the scheduler's switches make them (A0 B0 A1 B1 ...), so that
// another frame's rows pass through the filter between the runs of a preempted frame, or
// follow each other (A0 A1 ... B0 B1 ...), so that a resumed run comes right behind the save
// of the run before it. In perf mode
// (throughput) every frame is one run of 8 x 8 MBs. In late mode (withheld write responses)
// the frames take the shapes of that mode (fv_dbf_frm) and three pairs in four interleave, so
// that two runs save before either resumes.
class fv_dbf_gen;
  fv_dbf_run sched  [$];
  int        frames;
  bit        perf;
  bit        late;

  local function void new_pair();
    fv_dbf_frm f                [2];
    int        n = perf ? 1 : 2;
    int        left;
    for (int i = 0; i < n; i++) begin
      f[i] = new();
      f[i].build(frames, frames % CFG_NUM_CH, perf, late);
      f[i].run_model();
      frames++;
    end
    if (late ? $urandom_range(0, 3) != 0 : $urandom_range(0, 1) == 0) begin
      // Interleaved: A0 B0 A1 B1 ...
      for (int k = 0; k < 3; k++) begin
        for (int i = 0; i < n; i++) begin
          fv_dbf_run r;
          if (k >= f[i].nruns()) continue;
          r = new(f[i], k);
          sched.push_back(r);
        end
      end
    end else begin
      // Back to back: A0 A1 ... B0 B1 ... (a resumed run right behind the run that saves)
      for (int i = 0; i < n; i++) begin
        for (int k = 0; k < f[i].nruns(); k++) begin
          fv_dbf_run r = new(f[i], k);
          sched.push_back(r);
        end
      end
    end
  endfunction

  function fv_dbf_run peek();
    if (sched.size() == 0) new_pair();
    return sched[0];
  endfunction

  function void pop();
    void'(sched.pop_front());
  endfunction

  // At a reset the frames begun are dropped with the rest of the schedule
  function void flush();
    foreach (sched[i]) sched[i].frm.free_model();
    sched.delete();
  endfunction
endclass
