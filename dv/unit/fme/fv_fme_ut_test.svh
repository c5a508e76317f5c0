// fv_fme_ut_test: what the fractional-search tests share: the environment, a drain that waits
// until every MB generated so far is handed to md and released, the cycle measurement of an
// ideal-timing frame and the coverage report. Cycle figures per MB, from the steady state on: the
// interval between FV_FMH header transfers, and the service time, from the cycle in which the MB
// can start (its rfn header transferred and the previous FV_FMH header taken, doc/fme.rst, output
// handoff) to its FV_FMH header offer. The service time is fme's own figure; the interval also
// includes the refinement stand-in's writes (one word per port and cycle: up to 64 region words
// per sensor-node MB), which can exceed a bypass MB.
class fv_fme_ut_test;
  localparam int SKIP_MEAS = 2;  // MBs of a measured frame before the steady state
  fv_fme_ut_env env;
  int           cov[string];
  string        cov_names   [$];

  function new(fv_fme_ut_env env);
    this.env = env;
  endfunction

  task drain(string what);
    while (!env.done()) @(posedge env.vif.clk);
    $display("[%0t] %s: %0d MBs checked", $time, what, env.md.checked);
  endtask

  // Reset under traffic once `after` MBs are checked, asserted between clock edges
  task reset_under_traffic(int after);
    while (env.md.checked < after) @(posedge env.vif.clk);
    repeat ($urandom_range(0, 40)) @(posedge env.vif.clk);
    #300ps;
    force_reset(1'b0);
    repeat ($urandom_range(2, 6)) @(posedge env.vif.clk);
    #300ps;
    force_reset(1'b1);
  endtask

  // The reset request of the interface drives the unit's rst_n (fv_fme_tb)
  task force_reset(bit v);
    env.vif.rst_req_n = v;
  endtask

  // Service time of MB i: from the cycle it can start to its FV_FMH header offer
  function int service(int i);
    longint s;
    s = env.trk.rfn_xfer[i];
    if (i > 0 && env.trk.md_xfer[i-1] > s) s = env.trk.md_xfer[i-1];
    return int'(env.trk.md_offer[i] - s);
  endfunction

  // Cycles of the MBs first .. first + n - 1 under ideal timing; every interval within the
  // stage budget; returns the largest service time
  function int measure(string what, int first, int n);
    longint sum_i;
    longint sum_s;
    int     cnt;
    int     mn;
    int     mx;
    int     smx;
    sum_i = 0;
    sum_s = 0;
    cnt   = 0;
    mn    = 1 << 30;
    mx    = 0;
    smx   = 0;
    for (int i = first + SKIP_MEAS; i < first + n; i++) begin
      int d;
      int s;
      d = int'(env.trk.md_xfer[i] - env.trk.md_xfer[i-1]);
      s = service(i);
      sum_i += longint'(d);
      sum_s += longint'(s);
      cnt++;
      if (d < mn) mn = d;
      if (d > mx) mx = d;
      if (s > smx) smx = s;
      if (d > UT_STAGE_BUDGET) begin
        fv_ut_report::error($sformatf(
                            "%s: %0d cycles for %s, above the %0d-cycle stage budget",
                            what,
                            d,
                            env.trk.mbs[i].describe(),
                            UT_STAGE_BUDGET
                            ));
      end
    end
    $display("%s", {$sformatf
                    ("CYCLES %s: %0d MBs, cycles per MB (FV_FMH interval) average %0.1f, min %0d, ",
                     what, cnt, real'(sum_i) / real'(cnt), mn),
                    $sformatf("max %0d; service time average %0.1f, max %0d", mx,
                              real'(sum_s) / real'(cnt), smx)});
    return smx;
  endfunction

  function void cover_add(string name, int n = 1);
    if (!cov.exists(name)) begin
      cov[name] = 0;
      cov_names.push_back(name);
    end
    cov[name] += n;
  endfunction

  function void cover_if(string name, bit c);
    cover_add(name, c ? 1 : 0);
  endfunction

  // Every kind must occur, otherwise the checks it feeds did not run
  function void cover_report();
    foreach (cov_names[i]) begin
      $display("COVER %s: %0d", cov_names[i], cov[cov_names[i]]);
      if (cov[cov_names[i]] == 0) begin
        fv_ut_report::error($sformatf("never exercised: %s", cov_names[i]));
      end
    end
  endfunction

  // Stimulus and timing kinds common to both tests, over MBs first .. last
  function void cover_common(int first, int last);
    cover_add("fme owns both rfn halves", env.rfn.both_owned);
    cover_add("rfn writes the next half before the header transfer", env.rfn.next_half_writes);
    cover_add("md owns both halves", env.md.both_owned);
    cover_add("FV_FMH header held by md back-pressure", env.md.stalls);
    cover_add("frame-parameter entry given to a new frame", env.ftab.rewrites);
    for (int i = first; i <= last; i++) begin
      fv_fme_ut_mb mb;
      mb = env.trk.mbs[i];
      cover_if("I MB", mb.ft == FT_I);
      cover_if("P MB", mb.ft == FT_P);
      cover_if("B MB", mb.ft == FT_B);
    end
  endfunction

  virtual task run();
  endtask
endclass
