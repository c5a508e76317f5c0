# Instances of the units in one configuration, with the parameters they are instantiated with
# (syn/fv_synth.py). Yosys elaborates the configuration's top level with read_slang, the units
# and the memory macros read as black boxes, and writes the design as JSON: each unit instance is
# then a cell whose type is the unit's module and whose parameters are the instance's values.
# Environment: FV_TOP (top module), FV_FILELIST (file list, paths relative to the directory Yosys
# runs in), FV_UNITS (unit module names), FV_MACRO_LIBS (liberty files of the macros), FV_JSON.
set bb_args {}
foreach lib $::env(FV_MACRO_LIBS) {
  yosys read_liberty -lib $lib
  set name [file rootname [file tail $lib]]
  lappend bb_args --blackboxed-module $name
}
foreach unit $::env(FV_UNITS) {
  lappend bb_args --blackboxed-module $unit
}
yosys read_slang -D SYNTHESIS -D FV_ASAP7 --keep-hierarchy --compat=vcs --ignore-assertions \
  -f $::env(FV_FILELIST) --top $::env(FV_TOP) {*}$bb_args
yosys hierarchy -check -top $::env(FV_TOP)
yosys write_json $::env(FV_JSON)
