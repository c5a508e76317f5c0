// fv_ut_pkg: classes shared by the common-cell unit tests (one class per included file).
package fv_ut_pkg;
  `include "fv_ut_report.svh"
  `include "fv_ut_txn.svh"
  `include "fv_ut_scoreboard.svh"
  `include "fv_ut_source.svh"
  `include "fv_ut_sink.svh"
  `include "fv_ut_rr_model.svh"
  `include "fv_ut_credit_model.svh"
endpackage
