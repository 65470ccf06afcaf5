# Core clock and unit port budgets

set clk_period 2780
create_clock -name core_clk -period $clk_period [get_ports clk_i]
set_clock_uncertainty 60 [get_clocks core_clk]

# Inputs come from other units' logic, outputs feed it
set data_inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set_input_delay -max 700 -clock core_clk $data_inputs
set_input_delay -min 40 -clock core_clk $data_inputs
set_output_delay -max 700 -clock core_clk [all_outputs]
set_output_delay -min 40 -clock core_clk [all_outputs]

# The reset leaves the synchronizer unbuffered, so only data pins are timed before placement
set_false_path -from [get_ports rst_ni]
