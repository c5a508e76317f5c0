`verilator_config
// Coverage configuration of every Verilator build of the tests (dv/run_tests.py,
// dv/unit/tq/fv_ut_dpi_run.sh, dv/tests/fv_env_run.sh): line and branch points for the RTL only.
// The testbench, checkers and environment (dv/) and Verilator's standard library get none;
// covergroups (--coverage-user) are not affected.
// UNOPTFLAT (a simulation-speed warning) is off: the coverage counters in the RTL's always
// blocks keep Verilator from splitting some vectors whose bits feed each other (e.g. fv_dbf
// dbf_rd_cur_row, fv_ime_sarr sa_rot, fv_rfn_setup en), which it then reports as circular
// logic; the same builds without --coverage-line report none, and make elab checks that the
// design has no combinational loop.
lint_off -rule UNOPTFLAT
coverage_off -file "dv/*"
coverage_off -file "*/verilated_std.sv"
