// fv_sch_ut_log: error reporting of the command processor testbench. Normally every error goes
// to fv_ut_report (which fails the test). A self-test run names the fault it injects on purpose
// (+fv_break=<fault>) and the message text its check must give (+fv_expect=<text>, '~' for a
// space, as the test list splits its lines at spaces): errors
// that contain the text are counted as caught, not as failures; any other error still fails the
// test, and a self-test that catches nothing fails at its end.
class fv_sch_ut_log;
  static string expect_txt = "";
  static string brk        = "";
  static int    caught     = 0;
  static bit    parsed     = 1'b0;

  static function void parse();
    if (parsed) return;
    parsed = 1'b1;
    void'($value$plusargs("fv_break=%s", brk));
    void'($value$plusargs("fv_expect=%s", expect_txt));
    for (int i = 0; i < expect_txt.len(); i++) if (expect_txt[i] == "~") expect_txt[i] = " ";
  endfunction

  static function bit breaking(string fault);
    parse();
    return brk == fault;
  endfunction

  static function bit contains(string s, string sub);
    if (sub.len() == 0 || sub.len() > s.len()) return 1'b0;
    for (int i = 0; i + sub.len() <= s.len(); i++) begin
      if (s.substr(i, i + sub.len() - 1) == sub) return 1'b1;
    end
    return 1'b0;
  endfunction

  static function void error(string msg);
    parse();
    if (brk != "" && contains(msg, expect_txt)) begin
      caught++;
      if (caught <= 3) $display("[%0t] caught (+fv_break=%s): %s", $time, brk, msg);
      return;
    end
    fv_ut_report::error(msg);
  endfunction

  // End of a self-test: the injected fault must have been caught
  static function void check_caught();
    parse();
    if (brk == "") return;
    if (caught == 0) begin
      fv_ut_report::fail($sformatf("fault %s injected, no error with '%s'", brk, expect_txt));
    end
    $display("fault %s caught %0d times", brk, caught);
  endfunction
endclass
