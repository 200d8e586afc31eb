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
