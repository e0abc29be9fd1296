# Unit timing constraints

# Set the core clock, in picoseconds
set clock_period 2353
create_clock -name clk -period $clock_period [get_ports clk]

# Time the ports against a register of a neighbouring unit on the same clock tree. The
# virtual clock clk_far arrives at that register after the insertion delay of the tree,
# which a source latency keeps through the propagated-clock stages of the flow. Until the
# tree is built, the core clock is given the same latency as an ideal network latency,
# so synthesis and placement see the ports as they will be after the tree. The units' trees
# measured 137 to 205 ps at WC and 76 to 119 ps at BC, and one latency serves both corners.
set tree_latency 155
create_clock -name clk_far -period $clock_period
set_clock_latency -source $tree_latency [get_clocks clk_far]
set_clock_latency $tree_latency [get_clocks clk]

# Take 50 ps from every setup check for jitter and for the skew before the tree is built.
# A hold check compares an edge with itself, so it carries no jitter, and the skew is timed
# once the tree is built, so hold keeps 20 ps for variation alone.
set_clock_uncertainty -setup 50 [get_clocks {clk clk_far}]
set_clock_uncertainty -hold 20 [get_clocks {clk clk_far}]

# Collect the ports
set inputs [all_inputs -no_clocks]
set outputs [all_outputs]

# Budget the far side of every port. The far register and its logic take up to 40% of the
# period on either side. An input changes no earlier than 5% after the far clock edge,
# the clock to output time and wire of the far register, and an output may change 5%
# before that edge, the wire and logic ahead of the far register.
set input_delay_max [expr {0.40 * $clock_period}]
set input_delay_min [expr {0.05 * $clock_period}]
set output_delay_max [expr {0.40 * $clock_period}]
set output_delay_min [expr {0.05 * $clock_period}]
set_input_delay -max $input_delay_max -clock clk_far $inputs
set_input_delay -min $input_delay_min -clock clk_far $inputs
set_output_delay -max $output_delay_max -clock clk_far $outputs
set_output_delay -min $output_delay_min -clock clk_far $outputs

# Drive and load the ports
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 2.0 $outputs
