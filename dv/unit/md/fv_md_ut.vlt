// Simulator configuration of the mode-decision unit test builds (read through the file lists).
`verilator_config

// The testbench classes compute with int and longint and compare with the include files'
// narrower localparams and record fields; the widening and the truncation to field widths are
// intended (every field is masked to its width where it is packed or unpacked).
lint_off -rule WIDTHEXPAND -file "*dv/unit/md/*"
lint_off -rule WIDTHTRUNC -file "*dv/unit/md/*"
// Class members read only in messages or by other classes through the virtual interface:
// reported as unused by -Wall, intended.
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/md/*"
// rst_n is a testbench variable: the unit takes it as its asynchronous reset, the bound
// checkers sample it at the clock; both are intended
lint_off -rule SYNCASYNCNET -file "*dv/unit/md/fv_md_tb.sv"
// Constructor arguments carry the names of the members they set (this.vif = vif)
lint_off -rule VARHIDDEN -file "*dv/unit/md/*"
// The Intra4x4 loop checker compares tq's reconstruction with its input 12 cycles earlier
// ($past with 12 ticks); the cost in simulation speed is accepted
lint_off -rule TICKCOUNT -file "*dv/assert/md/fv_md_chk.sv"
