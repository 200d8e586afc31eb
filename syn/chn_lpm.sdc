# =============================================================================
# chn_lpm.sdc : clock and port constraints for both builds
# =============================================================================

# Times are in picoseconds, the unit of the ASAP7 libraries.

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------

set clock_period      1667
set setup_uncertainty 50
set hold_uncertainty  10
set clock_transition  20

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_transition $clock_transition [get_clocks clk]

# Hold compares an edge with itself, so cycle-to-cycle jitter drops out of it,
# and after the clock tree the propagated clock gives the skew. The hold
# figure is kept for on-chip variation alone, to avoid padding every flop that
# feeds the next one directly.
set_clock_uncertainty -setup $setup_uncertainty [get_clocks clk]
set_clock_uncertainty -hold  $hold_uncertainty  [get_clocks clk]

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

set_input_delay  -max $input_delay_max  -clock clk $data_inputs
set_input_delay  -min $input_delay_min  -clock clk $data_inputs
set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]

set_driving_cell -lib_cell $driving_cell $data_inputs
set_load $port_load [all_outputs]

# -----------------------------------------------------------------------------
# Reset
# -----------------------------------------------------------------------------

# rst_n only reaches the asynchronous clears of the reset synchronizer, which
# absorbs its release, so the port has no timing relation to clk.
set_input_delay  -max $input_delay_max -clock clk [get_ports rst_n]
set_input_delay  -min $input_delay_min -clock clk [get_ports rst_n]
set_false_path -from [get_ports rst_n]
