# OpenSTA timing report of the synthesized netlist (make synth), at the corner of FV_LIBS: the
# slow corner for setup, the fast corner for hold.
# Environment: FV_LIBS (liberty files of one corner), FV_NETLIST, FV_TOP, FV_SDC, FV_REPORT.
# Before placement the clock and reset networks are ideal and unbuffered, so this report times
# the data paths only: the recovery and removal checks of the asynchronous resets, whose nets
# are buffered only in the layout flow, are left out here; the layout flow gives the final
# figures for them.
foreach lib $::env(FV_LIBS) {
  read_liberty $lib
}
read_verilog $::env(FV_NETLIST)
link_design $::env(FV_TOP)
read_sdc $::env(FV_SDC)
set sta_recovery_removal_checks_enabled 0

set report $::env(FV_REPORT)
puts "Writing $report"
report_checks -path_delay max -group_path_count 5 -fields {slew cap input_pins} \
  -digits 1 > $report
report_checks -path_delay min -group_path_count 2 -digits 1 >> $report
# Ports or register pins without a constraint are listed here (none expected).
check_setup -verbose -unconstrained_endpoints -no_input_delay -no_clock >> $report
report_tns -digits 1 >> $report
report_worst_slack -max -digits 1 >> $report
report_worst_slack -min -digits 1 >> $report
set fv_slack_out [open $report a]
# Worst slack per capturing clock, setup (max) and hold (min), one line each:
#   FV_SLACK <setup|hold> <clock> <slack|none>
foreach clk [all_clocks] {
  foreach {kind delay} {setup max hold min} {
    set worst none
    foreach path [find_timing_paths -path_delay $delay -to $clk -group_path_count 1 \
        -endpoint_path_count 1] {
      set s [get_property $path slack]
      if {$worst eq "none" || $s < $worst} {
        set worst $s
      }
    }
    if {$worst ne "none"} {
      set worst [format "%.1f" $worst]
    }
    puts $fv_slack_out "FV_SLACK $kind [get_name $clk] $worst"
  }
}
close $fv_slack_out
