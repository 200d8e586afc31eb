# =============================================================================
# chn_lpm.sdc : clock and port constraints for both builds
# =============================================================================

# Times are in picoseconds, the unit of the ASAP7 libraries.

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------

set clock_period       1667
set setup_uncertainty  50
set hold_uncertainty   10
set clock_transition   20
set clock_insertion    550
set port_latency_early 215
set port_latency_late  600

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_transition $clock_transition [get_clocks clk]

# Ideal latency until the clock tree is built, so that the port paths are
# not timed against a clock at 0 ps during placement. A lower value gave a
# tree about 150 ps deeper in one run.
set_clock_latency $clock_insertion [get_clocks clk]

# Port clock budget. The flop beyond every port takes its clock from a tree
# like this block's, which clock tree synthesis builds with at most 80 ps of
# skew (CTS_ARGS in the layout config). The span was set from a tree that
# clocked the flops from 252 ps at BC to 550 ps at WC, with 50 ps kept above
# the late end and 35 ps below the early end. Port delays, minimum and
# maximum, are referenced to a virtual clock whose source latency spans that
# budget over both corners. Source latency stays after the tree is built.
# The layout check fails if a routed tree leaves the span.
#
# The skew limit does not hold the tree's depth. Of the layouts checked
# against these values, one clocked its latest flops at 625 ps at WC, past
# the late end, and failed the check, and two others passed with 546 and
# 565 ps (weakness.pnr_tree_depth in the known issues). Clock tree synthesis
# may also delay the tree toward the middle of this span (407.5 ps at WC),
# which lies below the depth of every tree so far.
#
# The early value launches inputs at hold and captures outputs at setup, and
# the late value launches inputs at setup and captures outputs at hold, so no
# port check is optimistic at either corner. One span serves both corners,
# so against the last tree output setup and input hold at WC are pessimistic
# by 294 ps or more, and output hold and input setup at BC by 241 ps or
# more. Registered outputs pay for this in hold padding.
create_clock -name clk_port -period $clock_period
set_clock_latency -source -early $port_latency_early [get_clocks clk_port]
set_clock_latency -source -late  $port_latency_late  [get_clocks clk_port]

# Hold compares an edge with itself, so cycle-to-cycle jitter drops out of it,
# and after the clock tree the propagated clock gives the skew. The hold
# figure is kept for on-chip variation alone, to avoid padding every flop that
# feeds the next one directly.
set_clock_uncertainty -setup $setup_uncertainty [get_clocks {clk clk_port}]
set_clock_uncertainty -hold  $hold_uncertainty  [get_clocks {clk clk_port}]

# -----------------------------------------------------------------------------
# Port budget
# -----------------------------------------------------------------------------

# Every port is registered on the far side, in the same clock domain
set input_delay_max   500
set input_delay_min   30
set output_delay_max  500
set output_delay_min  30
set port_load         2.0
set driving_cell      BUFx2_ASAP7_75t_R

set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set data_inputs [lsearch -inline -all -not -exact $data_inputs [get_ports rst_n]]

set_input_delay  -max $input_delay_max  -clock clk_port $data_inputs
set_input_delay  -min $input_delay_min  -clock clk_port $data_inputs
set_output_delay -max $output_delay_max -clock clk_port [all_outputs]
set_output_delay -min $output_delay_min -clock clk_port [all_outputs]

set_driving_cell -lib_cell $driving_cell $data_inputs
set_load $port_load [all_outputs]

# -----------------------------------------------------------------------------
# Reset
# -----------------------------------------------------------------------------

# rst_n only reaches the asynchronous clears of the reset synchronizer, which
# absorbs its release, so the port has no timing relation to clk.
set_input_delay  -max $input_delay_max -clock clk_port [get_ports rst_n]
set_input_delay  -min $input_delay_min -clock clk_port [get_ports rst_n]
set_false_path -from [get_ports rst_n]
