set clk_period 2350
create_clock -name clk -period $clk_period [get_ports clk_i]

# port budgets
# The maximum delays give the unit on the far side of every port 40% of the
# period, which leaves 60% for a path between a port and a flop and 20% for a
# path straight through the unit. A path that crosses units is timed against
# these budgets on each side, not whole.
# The minimum input delay (20 ps) stays below the fastest clock-to-Q in the
# tables of the ASAP7 fast-corner flops (about 32 ps), and the minimum output
# delay (-35 ps) is minus the largest hold time of its rising-edge flops
# (34.6 ps), so a hold check at a port assumes a neighbour flop next to it.
set max_io_delay [expr {$clk_period * 0.4}]
set min_input_delay 20
set min_output_delay -35

# The neighbour flop sits on the same balanced clock tree, so every port delay
# counts from the clock at a flop of this unit. Counted from the clock root,
# each input would need hold buffers worth the whole insertion delay at the
# slow corner (about 180 ps), which the flow refuses past its buffer limit.
set reference [lindex [get_pins -quiet [all_registers -edge_triggered -clock_pins] \
  -filter "name == CLK"] 0]
set reference_args {}
if {$reference ne ""} {
  set reference_args [list -reference_pin $reference]
}

set inputs [all_inputs -no_clocks]
set_input_delay -max $max_io_delay -clock clk {*}$reference_args $inputs
set_input_delay -min $min_input_delay -clock clk {*}$reference_args $inputs
set_output_delay -max $max_io_delay -clock clk {*}$reference_args [all_outputs]
set_output_delay -min $min_output_delay -clock clk {*}$reference_args [all_outputs]
