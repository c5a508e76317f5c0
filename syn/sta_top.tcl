# OpenSTA timing of a configuration assembled from its unit netlists (syn/fv_synth.py): the
# top-level netlist instantiates each unit's synthesized netlist, so the paths between units are
# timed with syn/fv_venc.sdc as one design, at the corner of FV_LIBS (the slow corner for setup,
# the fast corner for hold).
# Environment: FV_LIBS (liberty files of one corner), FV_NETLISTS (unit netlists and the
# top-level netlist), FV_TOP, FV_SDC, FV_REPORT (full report), FV_SUMMARY (lines for the script),
# FV_PATH_COUNT (endpoints per path group in the summary).
# Before placement the clock and reset networks are ideal and unbuffered: data paths only; the
# recovery and removal checks of the asynchronous resets are left to the layout flow.
foreach lib $::env(FV_LIBS) {
  read_liberty $lib
}
foreach netlist $::env(FV_NETLISTS) {
  read_verilog $netlist
}
link_design $::env(FV_TOP)
read_sdc $::env(FV_SDC)
set sta_recovery_removal_checks_enabled 0

set report $::env(FV_REPORT)
puts "Writing $report"
report_checks -path_delay max -group_path_count 10 -fields {slew cap input_pins} \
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

# Summary lines, one record a line (parsed by syn/fv_synth.py):
#   FV_PATH <slack> <end clock> <start clock> <start pin> <end pin>
#       the worst setup path to each of the worst FV_PATH_COUNT endpoints of every path group
#   FV_XING <slack> <from clock> <to clock> <start pin> <end pin>
#       a path between two clocks that does not start at a register of the crossing cells
#   FV_XCON <name> <objects at the start> <objects at the end>
#       one crossing constraint of the SDC (fv_xing_report)
#   FV_END
set summary [open $::env(FV_SUMMARY) w]
proc fv_pin {pin} {
  return [string map {" " "_"} [get_full_name $pin]]
}
proc fv_clk {clk} {
  if {$clk eq "" || $clk eq "NULL"} {
    return none
  }
  return [get_name $clk]
}
foreach path [find_timing_paths -path_delay max -group_path_count $::env(FV_PATH_COUNT) \
    -endpoint_path_count 1] {
  puts $summary [format "FV_PATH %.1f %s %s %s %s" [get_property $path slack] \
    [fv_clk [get_property $path endpoint_clock]] [fv_clk [get_property $path startpoint_clock]] \
    [fv_pin [get_property $path startpoint]] [fv_pin [get_property $path endpoint]]]
}
# Registers that launch the crossings of the crossing cells (fv_fifo_async: Gray pointers, the
# binary pointers' most significant bits that synthesis shares with them, the data array;
# fv_sync_handshake: request and acknowledge toggles, payload).
set xing_src {(wr_gray_q|rd_gray_q|wr_bin_q|rd_bin_q|fifo_mem_q|src_req_q|dst_ack_q|src_data_q)}
foreach from_clk [all_clocks] {
  foreach to_clk [all_clocks] {
    if {[get_name $from_clk] eq [get_name $to_clk]} {
      continue
    }
    foreach path [find_timing_paths -path_delay max -from $from_clk -to $to_clk \
        -group_path_count 100000 -endpoint_path_count 1] {
      set start [fv_pin [get_property $path startpoint]]
      if {![regexp $xing_src $start]} {
        puts $summary [format "FV_XING %.1f %s %s %s %s" [get_property $path slack] \
          [get_name $from_clk] [get_name $to_clk] $start [fv_pin [get_property $path endpoint]]]
      }
    }
  }
}
foreach con $fv_xing_report {
  puts $summary "FV_XCON [join $con { }]"
}
puts $summary "FV_END"
close $summary
