# =============================================================================
# chn_lpm6.sdc : clock and port constraints of the IPv6 engine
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
set port_latency_early 205
set port_latency_late  560

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_transition $clock_transition [get_clocks clk]

# Until the clock tree is built, clk arrives with about the insertion delay
# that the tree gives it at WC, so the port paths are timed before the tree
# much as after it. The propagated clock replaces this latency once the tree
# is in.
set_clock_latency $clock_insertion [get_clocks clk]

# Port clock. The flop beyond every port sits on a clock tree like this
# block's, so the port delays, minimum and maximum, are referenced to a
# virtual clock whose source latency spans that tree's arrival at the flops
# over both corners. The span is the one an earlier reduced lpm4 layout was
# checked against, and no tree of this block has been routed yet. The layout
# check fails if a routed tree of this block leaves it. Source latency stays
# after the tree is built.
#
# The early value launches inputs at hold and captures outputs at setup, and
# the late value launches inputs at setup and captures outputs at hold, so no
# port check is optimistic at either corner. Registered ports pay for this in
# hold padding. A path from an input port straight to an output port has
# 262 ps left for setup and needs 305 ps for hold, so it cannot meet both.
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
