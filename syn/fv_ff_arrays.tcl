# Flip-flop arrays of one configuration (syn/fv_ff_arrays.py): Yosys elaborates the top level
# with read_slang, hierarchy kept (each instance its own module), the memory macros as black
# boxes, runs proc and the memory passes that the synthesis flow runs before mapping, and writes
# every flip-flop cell with the wires on its outputs as JSON. A register array that the flow
# does not map to a macro is such a group of flip-flops.
# Environment: FV_TOP, FV_FILELIST (paths relative to the directory Yosys runs in),
# FV_MACRO_LIBS (liberty files of the macros), FV_JSON.
set bb_args {}
foreach lib $::env(FV_MACRO_LIBS) {
  yosys read_liberty -lib $lib
  lappend bb_args --blackboxed-module [file rootname [file tail $lib]]
}
yosys read_slang -D SYNTHESIS -D FV_ASAP7 --keep-hierarchy --compat=vcs --ignore-assertions \
  -f $::env(FV_FILELIST) --top $::env(FV_TOP) {*}$bb_args
yosys hierarchy -check -top $::env(FV_TOP)
yosys proc
yosys opt_clean
yosys memory -nomap
yosys memory_map
yosys opt_clean
# Keep only the flip-flops (their output wires keep their names) and write the design.
yosys select -set ffs {t:$*dff*} {t:$dffsr*} %u
yosys delete {c:*} {@ffs} %d
yosys write_json -compat-int $::env(FV_JSON)
