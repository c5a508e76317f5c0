// fv_chk_log_pkg: violation log shared by the bound protocol checkers and the device models.
// Every detected rule violation goes through fv_chk_log::report(rule, msg). The log counts it
// under its rule name and reports it with $error, which fails the test and stops the simulation,
// unless the rule is listed in the plusarg +fv_expect_violation=<rule>[,<rule>...]. A listed
// rule is counted and printed as a note only: a test that injects a fault on purpose reads
// count(rule) and passes only when the fault was detected. Without the plusarg every violation is
// an error, so a checker's failure can never let a normal run pass.
package fv_chk_log_pkg;

  class fv_chk_log;

    static int unsigned counts[string];
    static bit          expected[string];
    static bit          parsed            = 1'b0;

    // Read the plusarg once: a comma-separated list of rule names.
    static function void parse_plusarg();
      string list;
      int    start;
      if (parsed) return;
      parsed = 1'b1;
      if (!$value$plusargs("fv_expect_violation=%s", list)) return;
      start = 0;
      for (int i = 0; i <= list.len(); i++) begin
        if (i == list.len() || list[i] == ",") begin
          if (i > start) expected[list.substr(start, i - 1)] = 1'b1;
          start = i + 1;
        end
      end
    endfunction

    static function bit is_expected(string rule);
      parse_plusarg();
      return expected.exists(rule);
    endfunction

    // Count one violation of rule; an unexpected one is an error.
    static function void report(string rule, string msg);
      if (counts.exists(rule)) counts[rule]++;
      else counts[rule] = 1;
      if (is_expected(rule)) begin
        if (counts[rule] <= 4) $display("%t NOTE expected violation [%s] %s", $time, rule, msg);
      end else begin
        $error("[%s] %s", rule, msg);
      end
    endfunction

    static function int unsigned count(string rule);
      return counts.exists(rule) ? counts[rule] : 0;
    endfunction

    // Violations of rules that were not listed as expected.
    static function int unsigned unexpected_total();
      int unsigned total = 0;
      foreach (counts[rule]) if (!is_expected(rule)) total += counts[rule];
      return total;
    endfunction

    // The rules listed in the plusarg.
    static function void expected_rules(ref string rules[$]);
      parse_plusarg();
      rules.delete();
      foreach (expected[rule]) rules.push_back(rule);
    endfunction

  endclass

endpackage
