// Lint waivers for make lint (verilator --lint-only -Wall).
// Each waiver names the file, the warning and, beside it, the reason. Waive the narrowest scope
// (file and lines, or a match on the message) and never a warning for the whole design.
//
// Deliberately unread inputs are not waived here: they are collected into a net whose name
// contains "unused", which Verilator's UNUSED check ignores by default.
`verilator_config

// The include files of rtl/include are shared tables of localparams (configuration, derived
// widths, encodings, record layouts, register map); each module that includes one uses only the
// constants it needs. Unused parameters of the modules themselves are still reported.
lint_off -rule UNUSEDPARAM -file "*rtl/include/*.vh"
