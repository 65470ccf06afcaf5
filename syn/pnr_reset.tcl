# Time the reset once it is buffered

# Lift the reset's false path, so that recovery and removal are timed and repaired from the clock tree on
unset_path_exceptions -from [get_ports rst_ni]
puts "pnr: reset timed from the clock tree on"
