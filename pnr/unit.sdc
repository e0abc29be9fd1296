# Unit timing constraints

# Set the core clock, in picoseconds
set clock_period 2353
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Collect the ports
set inputs [all_inputs -no_clocks]
set outputs [all_outputs]

# Budget the far side of every port
set input_delay_max [expr 0.40 * $clock_period]
set input_delay_min [expr 0.05 * $clock_period]
set output_delay_max [expr 0.40 * $clock_period]
set output_delay_min [expr 0.05 * $clock_period]
set_input_delay -max $input_delay_max -clock clk $inputs
set_input_delay -min $input_delay_min -clock clk $inputs
set_output_delay -max $output_delay_max -clock clk $outputs
set_output_delay -min $output_delay_min -clock clk $outputs

# Drive and load the ports
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 2.0 $outputs
