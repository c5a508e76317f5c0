// fv_ut_report: pass/fail reporting of the common-cell unit tests.
// A failure prints "TEST FAILED <name>: <reason>" and ends the simulation with $fatal.
class fv_ut_report;
  static string test_name = "unnamed";
  static int    error_count = 0;

  // Test name: the default of the testbench, or +test_name=<name> for a variant build.
  static function void set_name(string default_name);
    string plusarg_name;
    test_name = default_name;
    if ($value$plusargs("test_name=%s", plusarg_name)) begin
      test_name = plusarg_name;
    end
  endfunction

  static function void error(string reason);
    error_count++;
    $display("[%0t] ERROR %s: %s", $time, test_name, reason);
    if (error_count >= 10) begin
      fail($sformatf("%0d errors, last: %s", error_count, reason));
    end
  endfunction

  static function void fail(string reason);
    $display("TEST FAILED %s: %s", test_name, reason);
    $fatal(1, "TEST FAILED %s: %s", test_name, reason);
  endfunction

  // Ends the test: passes only without errors and with every expectation met.
  static function void finish(string summary);
    if (error_count != 0) begin
      fail($sformatf("%0d errors", error_count));
    end
    $display("%s", summary);
    $display("TEST PASSED %s", test_name);
    $finish(0);
  endfunction
endclass
