// fv_nbr_ut_brk: deliberate faults for the testbench's self-check (+fv_break=<kind>, or all for
// every kind at once, with +fv_break_at=<n>, default 20): the n-th expected value of the kind
// is corrupted before its comparison, so that the checker must report exactly that one
// mismatch. Kinds: pmv (predictor), skmv (P_Skip MV), dmv (direct MV), edge (context
// neighbor data), mvp (MVP), nnz (total_coeff), colw (colocated write data), sb (counter
// timing), mot (motion report). A mismatch of a broken kind is counted, not reported as an
// error; check() fails the test unless every broken kind counted exactly one.
class fv_nbr_ut_brk;
  static string name = "";
  static int at = 20;
  static int seen[string];
  static int caught[string];
  static string kinds[$] = '{"pmv", "skmv", "dmv", "edge", "mvp", "nnz", "colw", "sb", "mot"};

  static function void init();
    if (!$value$plusargs("fv_break=%s", name)) name = "";
    if (!$value$plusargs("fv_break_at=%d", at)) at = 20;
    if (name != "" && name != "all") begin
      int n;
      n = 0;
      foreach (kinds[i]) if (kinds[i] == name) n++;
      if (n == 0) fv_ut_report::fail({"+fv_break names no breakable check: ", name});
    end
  endfunction

  static function bit broken(string k);
    return name == "all" || name == k;
  endfunction

  // 1 for the occurrence of kind k whose expected value is to be corrupted
  static function bit fault(string k);
    if (!broken(k)) return 1'b0;
    if (!seen.exists(k)) seen[k] = 0;
    seen[k]++;
    return seen[k] == at;
  endfunction

  // A mismatch of kind k: counted when k is broken, else an error of the test
  static function void error(string k, string msg);
    if (broken(k)) begin
      if (!caught.exists(k)) caught[k] = 0;
      caught[k]++;
      $display("CAUGHT deliberate fault (%s): %s", k, msg);
    end else begin
      fv_ut_report::error(msg);
    end
  endfunction

  static function void check();
    if (name == "") return;
    foreach (kinds[i]) begin
      if (broken(kinds[i])) begin
        int c;
        c = caught.exists(kinds[i]) ? caught[kinds[i]] : 0;
        $display("deliberate fault %s: %0d mismatches caught", kinds[i], c);
        if (c != 1) begin
          fv_ut_report::error(
            $sformatf("deliberate fault %s: %0d mismatches caught, expected 1", kinds[i], c));
        end
      end
    end
  endfunction
endclass
