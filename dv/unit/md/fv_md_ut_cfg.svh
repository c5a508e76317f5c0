// fv_md_ut_cfg: traffic knobs of one phase of the mode-decision testbench: readiness of the
// neighbour models (percent of cycles), response delays, the belt's extra latency and the
// chroma read latency, fme's gaps and tq's header readiness and release delay.
class fv_md_ut_cfg;
  int fme_gap_max      = 0;  // idle cycles fme may insert between its writes and the header
  int cq_ready_pct     = 100;  // nbr takes a context query
  int cr_lat_max       = 1;  // cycles from a context query to its response, at most
  int mq_ready_pct     = 100;  // nbr takes an MVP query
  int mr_lat_max       = 1;  // cycles from an MVP query to its response, at most
  int wm_ready_pct     = 100;  // nbr takes the ME-final write-back
  int cf_lat_min       = 4;  // cycles from md's header to the coding-final write-back
  int cf_lat_max       = 4;
  int brd_ready_pct    = 100;  // the belt takes a block read
  int brd_extra_max    = 0;  // extra response cycles beyond BRD_LAT, at most
  int crd_ready_pct    = 100;  // mc takes a chroma read
  int crd_lat_min      = 40;  // cycles from a chroma read to its first beat
  int crd_lat_max      = 40;
  int crd_gap_pct      = 0;  // a cycle without a beat inside a response
  int tq_hdr_ready_pct = 100;  // tq takes md's header
  int tq_rel_max       = 0;  // cycles from a header to its release, at most
  int tq_rel_min       = 0;

  // Random traffic: back-pressure and random latencies everywhere
  function void set_random();
    fme_gap_max      = urand(8, 0);
    cq_ready_pct     = urand(100, 20);
    cr_lat_max       = urand(8, 1);
    mq_ready_pct     = urand(100, 20);
    mr_lat_max       = urand(6, 1);
    wm_ready_pct     = urand(100, 20);
    cf_lat_min       = urand(20, 1);
    cf_lat_max       = cf_lat_min + urand(120, 0);
    brd_ready_pct    = urand(100, 25);
    brd_extra_max    = urand(4, 0);
    crd_ready_pct    = urand(100, 25);
    crd_lat_min      = urand(60, 3);
    crd_lat_max      = crd_lat_min + urand(100, 0);
    crd_gap_pct      = urand(30, 0);
    tq_hdr_ready_pct = urand(100, 20);
    tq_rel_min       = 0;
    tq_rel_max       = urand(200, 0);
  endfunction

  // Measurement: every neighbour ready, block reads granted at once (BRD_LAT), chroma read
  // latency 40 cycles (+md_crd_lat=N: N cycles), tq releasing at once, coding-final write-back 4
  // cycles after the header
  function void set_measure();
    fme_gap_max   = 0;
    cq_ready_pct  = 100;
    cr_lat_max    = 1;
    mq_ready_pct  = 100;
    mr_lat_max    = 1;
    wm_ready_pct  = 100;
    cf_lat_min    = 4;
    cf_lat_max    = 4;
    brd_ready_pct = 100;
    brd_extra_max = 0;
    crd_ready_pct = 100;
    crd_lat_min   = 40;
    void'($value$plusargs("md_crd_lat=%d", crd_lat_min));
    crd_lat_max      = crd_lat_min;
    crd_gap_pct      = 0;
    tq_hdr_ready_pct = 100;
    tq_rel_min       = 0;
    tq_rel_max       = 0;
  endfunction

  function string describe();
    return $sformatf(
      "cq %0d%% mq %0d%% wm %0d%% brd %0d%% (+%0d) crd %0d%% lat %0d..%0d tq %0d%% rel <= %0d",
      cq_ready_pct,
      mq_ready_pct,
      wm_ready_pct,
      brd_ready_pct,
      brd_extra_max,
      crd_ready_pct,
      crd_lat_min,
      crd_lat_max,
      tq_hdr_ready_pct,
      tq_rel_max
    );
  endfunction

  // A random int in [lo, hi]
  static function int urand(int hi, int lo);
    return int'($urandom_range(unsigned'(hi), unsigned'(lo)));
  endfunction

  static function bit chance(int pct);
    return urand(99, 0) < pct;
  endfunction
endclass
