# Monzonite-PP timing constraints

# Clock
create_clock -name clk -period 12.5 [get_ports clk]
set_clock_uncertainty 0.25 [get_clocks clk]

# Port delays, as a share of the period left to the logic outside the block
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -clock clk -max 3.0 $data_inputs
set_input_delay -clock clk -min 0.5 $data_inputs
set_output_delay -clock clk -max 3.0 [all_outputs]
set_output_delay -clock clk -min 0.5 [all_outputs]

# The reset enters through a synchronizer, so its input path is not timed
set_false_path -from [get_ports rst_n]

set_load 0.02 [all_outputs]
