// Simulator configuration of the command processor unit test builds (read through the file
// lists).
`verilator_config

// The testbench classes compute with int and longint and compare with the include files'
// narrower localparams and record fields; the widening and the truncation to field widths are
// intended (every field is masked to its width where it is packed or unpacked).
lint_off -rule WIDTHEXPAND -file "*dv/unit/sched/*"
lint_off -rule WIDTHTRUNC -file "*dv/unit/sched/*"
