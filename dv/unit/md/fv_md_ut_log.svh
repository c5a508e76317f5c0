// fv_md_ut_log: the mode-decision testbench's record of disagreements with the reference model
// and of interface-rule violations. Each one is counted by kind and printed (the first
// +md_print=N, default 60, in full), so that a run goes on to its cycle figures; the test fails
// at its end when any was recorded, and at once after +md_max=N (default 5000).
class fv_md_ut_log;
  static int n_total         = 0;
  static int n_kind[string];
  static int n_print         = -1;
  static int n_max           = -1;

  static function void bad(string kind, string msg);
    if (n_print < 0) begin
      n_print = 60;
      n_max   = 5000;
      void'($value$plusargs("md_print=%d", n_print));
      void'($value$plusargs("md_max=%d", n_max));
    end
    n_total++;
    if (n_kind.exists(kind)) n_kind[kind]++;
    else n_kind[kind] = 1;
    if (n_total <= n_print) $display("[%0t] MISMATCH %s: %s", $time, kind, msg);
    if (n_total >= n_max)
      fv_ut_report::fail($sformatf("%0d disagreements: %s", n_total, summary()));
  endfunction

  static function string summary();
    string s = "";
    foreach (n_kind[k]) s = {s, $sformatf(" %s %0d;", k, n_kind[k])};
    return s;
  endfunction

  // Called at the end of the test: any disagreement fails it
  static function void check();
    if (n_total != 0) fv_ut_report::error($sformatf("%0d disagreements:%s", n_total, summary()));
  endfunction
endclass
