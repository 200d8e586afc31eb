# =============================================================================
# synth.tcl : gatesyn synthesis of one build with timing summary
# =============================================================================

# Words are name=value: top, out, sdc, files, libs, params, dont_use,
# threads, stages, keep (modules built apart with the ports of their text)
# and power_up (clocks after reset that an unreset first value may outlast)

array set opt {params {} dont_use {} threads 1 stages {} keep {} power_up {}}
foreach word $argv {
  set split_at [string first = $word]
  set opt([string range $word 0 [expr {$split_at - 1}]]) [string range $word [expr {$split_at + 1}] end]
}
foreach name {top out sdc files libs} {
  if {![info exists opt($name)]} {
    error "synth.tcl: $name= is missing"
  }
}

# -----------------------------------------------------------------------------
# File lists
# -----------------------------------------------------------------------------

proc expand_list {path} {
  set sources {}
  set channel [open $path r]
  set words [regsub -all {//[^\n]*} [read $channel] {}]
  close $channel
  set pending_list 0
  foreach word $words {
    if {$pending_list} {
      lappend sources {*}[expand_list $word]
      set pending_list 0
    } elseif {$word eq "-f"} {
      set pending_list 1
    } elseif {[string index $word 0] eq "+" || [string index $word 0] eq "-"} {
      error "synth.tcl: option $word in $path is not supported"
    } else {
      lappend sources $word
    }
  }
  return $sources
}

set sources {}
foreach list_file $opt(files) {
  lappend sources {*}[expand_list $list_file]
}

# -----------------------------------------------------------------------------
# Read
# -----------------------------------------------------------------------------

set_thread_count $opt(threads)
foreach lib $opt(libs) {
  read_liberty $lib
}
foreach pattern $opt(dont_use) {
  set_dont_use $pattern
}

set read_args [list -top $opt(top)]
foreach param $opt(params) {
  lappend read_args -parameter $param
}
set_reset_inputs rst_n
if {$opt(power_up) ne ""} {
  set_design_rules -same_polarity -keep_power_up $opt(power_up)
} else {
  set_design_rules -same_polarity
}
if {$opt(keep) ne ""} {
  set_keep_hierarchy -ports {*}$opt(keep)
}
read_rtl {*}$read_args {*}$sources
link_design $opt(top)
read_sdc $opt(sdc)

# -----------------------------------------------------------------------------
# Synthesize
# -----------------------------------------------------------------------------

if {$opt(stages) ne ""} {
  synthesize -stages $opt(stages)
} else {
  synthesize
}

file mkdir $opt(out)
write_netlist $opt(out)/$opt(top).v

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------

report_results
report_cell_usage
report_checks -path_count 10 -format full

set setup_slack  [worst_slack -max]
set setup_tns    [total_negative_slack -max]
set clock_period [get_property [get_clocks clk] period]

set cell_count 0
set cell_area  0.0
foreach cell [get_cells *] {
  incr cell_count
  set cell_area [expr {$cell_area + [get_property $cell area]}]
}

set summary [open $opt(out)/summary.txt w]
puts $summary [format "%-18s %s" top $opt(top)]
puts $summary [format "%-18s %s" parameters [expr {$opt(params) eq "" ? "default" : $opt(params)}]]
puts $summary [format "%-18s %.0f ps" clock_period $clock_period]
puts $summary [format "%-18s %.1f ps (ideal clock, before buffering)" worst_setup_slack $setup_slack]
puts $summary [format "%-18s %.1f ps (ideal clock, before buffering)" total_neg_slack $setup_tns]
puts $summary [format "%-18s %d" cells $cell_count]
puts $summary [format "%-18s %.1f um2" area $cell_area]
close $summary
