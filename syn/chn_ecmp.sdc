# =============================================================================
# chn_ecmp.sdc : clock and port constraints of the ECMP resolver
# =============================================================================

# Times are in picoseconds, the unit of the ASAP7 libraries.

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------

set clock_period       1667
set setup_uncertainty  50
set hold_uncertainty   10
set clock_transition   20
set clock_insertion    520
set port_latency_early 195
set port_latency_late  455

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_transition $clock_transition [get_clocks clk]

# Until the clock tree is built, clk arrives with about the insertion delay
# that the tree gives it at WC, so the port paths are timed before the tree
# much as after it. The propagated clock replaces this latency once the tree
# is in. A lower value here gave a deeper tree in one run, which left the
# port clock's span below.
set_clock_latency $clock_insertion [get_clocks clk]

# Port clock. The flop beyond every port sits on a clock tree like this
# block's, so the port delays, minimum and maximum, are referenced to a
# virtual clock whose source latency spans that tree's arrival at the flops
# over both corners. make pnr measured 364 to 424 ps at WC and 211 to 261 ps
# at BC on this block. Each end keeps 16 ps or more to spare, because the
# tree moves between layout runs, and the layout check fails if a routed
# tree leaves the span. Source latency stays after the tree is built.
#
# The early value launches inputs at hold and captures outputs at setup, and
# the late value launches inputs at setup and captures outputs at hold, so no
# port check is optimistic at either corner. One span serves both corners,
# so four checks are pessimistic by the other corner's part of it. At WC,
# input hold and output setup are pessimistic by up to 169 ps. At BC,
# output hold and input setup are pessimistic by up to 194 ps. The other
# four checks are within 32 ps of the measured tree. Registered ports
# pay for this in hold padding.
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
