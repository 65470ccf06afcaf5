# Core clock and unit port budgets

set clk_period 2780
set clk_uncertainty 60
set hold_uncertainty 20
create_clock -name core_clk -period $clk_period [get_ports clk_i]
set_clock_uncertainty -setup $clk_uncertainty [get_clocks core_clk]

# Keep the hold margin for skew alone, because jitter does not move one edge against itself
set_clock_uncertainty -hold $hold_uncertainty [get_clocks core_clk]

# Split each cycle between units and the wire
# A signal that crosses from one unit to the next spends the driver's share in the driver, the
# wire share in the repeated route between the two units' pins, and the receiver's share in the
# receiver. An input delay is the driver's share plus the wire, and an output delay the wire
# plus the receiver's share, so every unit sees the same split and the three shares plus the
# uncertainty fill exactly one period. The wire share is four repeater stages, a route of about
# 565 um between pins, sized from the floorplan estimate of the physical design document.
set wire_share 420
set receiver_share [expr {($clk_period - $clk_uncertainty - $wire_share) / 2}]
set driver_share [expr {$clk_period - $clk_uncertainty - $wire_share - $receiver_share}]

# Repeaters of the route between units
# The route is repeated every repeater_pitch um by the repeater cell, and the wire share holds
# the repeaters' stages. A unit output drives the first segment of the route and the pin of the
# first repeater, outside the wire share, and a unit input is driven by the last repeater.
set repeater_cell BUFx4_ASAP7_75t_R
set repeater_pin_cap 0.51
set repeater_pitch 113
set wire_cap_per_um 0.173
set output_load [expr {$repeater_pin_cap + $repeater_pitch * $wire_cap_per_um}]

# Hold budget across a boundary
# The driver keeps its output steady for hold_share after the edge at its registers, and the
# receiver counts on exactly that much. The ports see the ideal edge, while the registers on
# both sides see it one clock tree later, so the minimum delays add the tree's expected
# latency. A path across the boundary is then hold-safe when both units are.
set hold_share 20
set clock_tree_latency 100
set input_min [expr {$clock_tree_latency + $hold_share}]
set output_min [expr {-($clock_tree_latency + $hold_share)}]

# Budget every input and output
set data_inputs [delete_from_list [all_inputs] [get_ports clk_i]]
set_input_delay -max [expr {$driver_share + $wire_share}] -clock core_clk $data_inputs
set_input_delay -min $input_min -clock core_clk $data_inputs
set_output_delay -max [expr {$wire_share + $receiver_share}] -clock core_clk [all_outputs]
set_output_delay -min $output_min -clock core_clk [all_outputs]

# Drive every input from a repeater and load every output with a route segment
set_driving_cell -lib_cell $repeater_cell -pin Y $data_inputs
set_load $output_load [all_outputs]

# Untime the reset until it is buffered
# The reset reaches the unit unbuffered, so synthesis and placement time data pins only. The
# layout's clock tree step lifts this exception and times recovery and removal from then on.
set_false_path -from [get_ports rst_ni]
