# Monzonite-PP timing constraints

# Clock of 80 MHz
create_clock -name clk -period 12.5 [get_ports clk]
set_clock_transition 0.15 [get_clocks clk]

# Uncertainty: jitter, skew and margin for setup, skew alone for hold
set_clock_uncertainty -setup 0.25 [get_clocks clk]
set_clock_uncertainty -hold 0.10 [get_clocks clk]

# Port delays, as the share of the period that the logic outside the block takes
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -clock clk -max 3.0 $inputs
set_input_delay -clock clk -min 0.5 $inputs
set_output_delay -clock clk -max 3.0 [all_outputs]
set_output_delay -clock clk -min -0.5 [all_outputs]

# Port electrical environment
set_driving_cell -lib_cell sg13g2_buf_4 -pin X $inputs
set_load 0.02 [all_outputs]

# The reset input is asynchronous to the clock. It only reaches the two flops of the reset
# synchronizer, which assert at once and release on the clock, so its timing is not checked.
set_false_path -from [get_ports rst_n]
