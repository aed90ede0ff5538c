set clock_period 2350
create_clock -name clk -period $clock_period [get_ports clk_i]

# port budgets
# The far side of every port takes 40% of the period, which leaves 60% for a
# path between a port and a flop and 20% for a path straight through the unit.
# Paths that cross units are timed again when the whole build is synthesized.
# The minimum input delay stays below the fastest clock-to-Q in the ASAP7
# fast-corner library (23 ps). The minimum output delay is minus the largest
# flop hold time in that library (35 ps).
set max_io_delay [expr {$clock_period * 0.4}]
set min_input_delay 20
set min_output_delay -35

set inputs [all_inputs -no_clocks]
set_input_delay -max $max_io_delay -clock clk $inputs
set_input_delay -min $min_input_delay -clock clk $inputs
set_output_delay -max $max_io_delay -clock clk [all_outputs]
set_output_delay -min $min_output_delay -clock clk [all_outputs]
