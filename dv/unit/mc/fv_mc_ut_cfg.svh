// fv_mc_ut_cfg: traffic knobs of one phase of the motion compensation testbench: the
// back-pressure and latency of the belt and memory models, md's offer gaps and the tq
// consumer's period and readiness. Percentages are per cycle.
class fv_mc_ut_cfg;
  int brd_ready_pct    = 100;  // belt takes a block read
  int brd_slow_pct     = 0;  // a response one cycle late (fill write won the arbitration)
  int ar_ready_pct     = 100;  // memory takes a CFETCH request
  int mem_lat_min      = 100;  // cycles from request to first beat
  int mem_lat_max      = 100;
  int beat_gap_pct     = 0;  // a cycle without a beat inside a burst
  int err_pct          = 0;  // a burst answered with SLVERR or DECERR (data intact)
  int md_gap_max       = 0;  // cycles md waits before offering the next header
  int tq_per_min       = 106;  // tq cycles per MB
  int tq_per_max       = 106;
  int tq_hdr_ready_pct = 100;  // tq takes md's header when it has room
  int mc_hdr_ready_pct = 100;  // tq takes mc's header when it has room
  int mc_rel_lag_pct   = 0;  // tq releases mc's half after md's half
  int mc_rel_lag_max   = 0;  // cycles between the two releases at most

  // Random traffic: back-pressure, random latencies and gaps everywhere
  function void set_random();
    brd_ready_pct    = 70;
    brd_slow_pct     = 30;
    ar_ready_pct     = 60;
    mem_lat_min      = 8;
    mem_lat_max      = 140;
    beat_gap_pct     = 20;
    err_pct          = 5;
    md_gap_max       = 6;
    tq_per_min       = 10;
    tq_per_max       = 160;
    tq_hdr_ready_pct = 60;
    mc_hdr_ready_pct = 60;
    mc_rel_lag_pct   = 40;
    mc_rel_lag_max   = 150;
  endfunction

  // Measurement (doc/mc.rst, Cycles per MB): tq stand-in at 106 cycles per MB, CFETCH latency
  // 100 cycles, belt latency 7 cycles, no back-pressure
  function void set_measure();
    brd_ready_pct    = 100;
    brd_slow_pct     = 0;
    ar_ready_pct     = 100;
    mem_lat_min      = 100;
    mem_lat_max      = 100;
    beat_gap_pct     = 0;
    err_pct          = 0;
    md_gap_max       = 0;
    tq_per_min       = 106;
    tq_per_max       = 106;
    tq_hdr_ready_pct = 100;
    mc_hdr_ready_pct = 100;
    mc_rel_lag_pct   = 0;
    mc_rel_lag_max   = 0;
  endfunction

  // A random int in [lo, hi]
  static function int urand(int hi, int lo);
    return int'($urandom_range(unsigned'(hi), unsigned'(lo)));
  endfunction

  static function bit chance(int pct);
    return urand(99, 0) < pct;
  endfunction
endclass
