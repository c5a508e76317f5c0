// Simulator configuration of the motion compensation unit test builds (read through the file
// lists).
`verilator_config

// The testbench classes compute with int and longint and compare with the include files'
// narrower localparams and record fields; the widening and the truncation to field widths are
// intended (every field is masked to its width where it is packed or unpacked).
lint_off -rule WIDTHEXPAND -file "*dv/unit/mc/*"
lint_off -rule WIDTHTRUNC -file "*dv/unit/mc/*"
// The bound checker of fv_mc takes the client ID FV_CLI_CFETCH (4 bits) into an int parameter
lint_off -rule WIDTHEXPAND -file "*dv/assert/tq/fv_mc_bind.sv"
lint_off -rule WIDTHEXPAND -file "*dv/assert/tq/fv_mc_chk.sv"
// Class members and interface signals that only other classes read through the virtual
// interface, statistics read only in messages, and int sample variables of which the
// testbench packs the low byte: reported as unused by -Wall, intended.
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/mc/*"
// rst_n is a testbench variable: the unit takes it as its asynchronous reset, the bound
// checkers sample it at the clock; both are intended
lint_off -rule SYNCASYNCNET -file "*dv/unit/mc/fv_mc_tb.sv"
// Constructor arguments carry the names of the members they set (this.vif = vif)
lint_off -rule VARHIDDEN -file "*dv/unit/mc/*"
