# Monzonite-PP unit constraints

# Clock of 80 MHz
create_clock -name clk -period 12.5 [get_ports clk]
set_clock_transition 0.15 [get_clocks clk]

# Uncertainty: jitter, skew and margin for setup, skew alone for hold
set_clock_uncertainty -setup 0.25 [get_clocks clk]
set_clock_uncertainty -hold 0.10 [get_clocks clk]

# Port delays as at the top, so that a unit alone sees the share the top leaves it
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -clock clk -max 3.0 $inputs
set_input_delay -clock clk -min 0.5 $inputs
set_output_delay -clock clk -max 3.0 [all_outputs]
set_output_delay -clock clk -min -0.5 [all_outputs]

# Port electrical environment
set_driving_cell -lib_cell sg13g2_buf_4 -pin X $inputs
set_load 0.02 [all_outputs]

# The layout wrapper puts the reset synchronizer of the top in front of the unit. The reset
# input is asynchronous to the clock and only reaches the two flops of the synchronizer, so
# its timing is not checked. The synchronized reset of the unit is timed flop to flop.
set_false_path -from [get_ports rst_n]
