# =============================================================================
# corner_report.tcl : worst paths and clock latency by corner
# =============================================================================

# Sourced after the final report of the layout flow, with the routed design
# and its parasitics loaded.

set corner_report $::env(REPORTS_DIR)/6_corners.rpt
file delete -force $corner_report

foreach corner [sta::corners] {
  set name [$corner name]
  set channel [open $corner_report a]
  puts $channel "corner $name"
  close $channel
  report_checks -path_delay max -corner $name -format end -group_path_count 1 -digits 1 >> $corner_report
  report_checks -path_delay min -corner $name -format end -group_path_count 1 -digits 1 >> $corner_report
  report_clock_latency -clock clk -corner $name -digits 1 >> $corner_report
}

# Flop clock arrival over all corners

# The far side of every port is a flop, so the port clock's span is checked
# against the flops alone. The RAM macros take their clock up to 45 ps
# before the earliest flop at BC and are left out.
set earliest_arrival 1e9
set latest_arrival -1e9
foreach pin [all_registers -edge_triggered -clock_pins] {
  set cell [get_property [get_property $pin instance] liberty_cell]
  if { [get_property $cell is_macro] || [get_property $cell is_memory] } {
    continue
  }
  set earliest_arrival [expr { min($earliest_arrival, [get_property $pin arrival_min_rise]) }]
  set latest_arrival [expr { max($latest_arrival, [get_property $pin arrival_max_rise]) }]
}
set channel [open $corner_report a]
puts $channel [format "flop clock arrival %.1f %.1f" $earliest_arrival $latest_arrival]
close $channel
