# Elaboration check of one configuration's whole design with Yosys (read_slang).
# Environment: FV_TOP (top module) and FV_FILELIST (file list, paths relative to the directory
# Yosys runs in: the repository root). Every failed check is an error, so Yosys exits non-zero.
#
# Checks, after hierarchy -check and proc:
#   - latches: none. The one intended latch is the enable latch of the clock-gate cell
#     fv_clk_gate (its behavioral model; the ASAP7 build maps it to the platform's integrated
#     clock gate), so that module, by name, is read as a black box and its latch is not seen.
#   - combinational loops, undriven nets and nets with more than one driver: check -assert.
#     read_slang elaborates the hierarchy into one flat module (black boxes aside), so an
#     unconnected submodule input shows up as an undriven net here.
set top $::env(FV_TOP)
set filelist $::env(FV_FILELIST)

yosys read_slang --blackboxed-module fv_clk_gate -f $filelist --top $top
yosys hierarchy -check -top $top
yosys proc

yosys log "Latch check: no latch cell outside fv_clk_gate"
yosys select -assert-none {t:$dlatch} {t:$adlatch} {t:$dlatchsr} {t:$_DLATCH_*} {t:$_DLATCHSR_*} \
  %u %u %u %u

yosys log "Structural check: no combinational loop, undriven or multiply driven net"
yosys check -assert

yosys stat
