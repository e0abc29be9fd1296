# Butwal-GNN timing constraints for one unit alone

# Set the core clock, in picoseconds
set clock_period 2353
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Ports that reach the block's ports keep the NoC budgets of bw_gnn.sdc
set block_share 0.40

# A port between units is budgeted by its driver. An output of another unit that comes
# straight from a flip-flop arrives after 15% of the period, which covers the clock to
# output time and the wire, so the receiving unit gets the rest. An output formed by logic
# may take half of the period and leaves the other half to the receiver. Every output of
# this unit is held to that half, which a registered output meets at once.
set registered_share 0.15
set logic_share 0.50
set min_share 0.05

# Name the unit's ports by kind
set block_pattern {s_axil_* m_axi_* irq}
source [file join [file dirname [info script]] unit_inputs.sdc]
set logic_names {}
if {[info exists logic_inputs_$unit]} {
  set logic_names [set logic_inputs_$unit]
}
set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
set block_inputs [get_ports -quiet $block_pattern -filter "direction == input"]
set block_outputs [get_ports -quiet $block_pattern -filter "direction == output"]
set logic_inputs [get_ports -quiet $logic_names]

# Budget every port as registered at the driver, then override the logic-driven and
# block ports; a later delay on the same port replaces the earlier one
set_input_delay -max [expr {$registered_share * $clock_period}] -clock clk $inputs
set_input_delay -min [expr {$min_share * $clock_period}] -clock clk $inputs
set_output_delay -max [expr {(1.0 - $logic_share) * $clock_period}] -clock clk $outputs
set_output_delay -min [expr {$min_share * $clock_period}] -clock clk $outputs
if {[llength $logic_inputs] > 0} {
  set_input_delay -max [expr {$logic_share * $clock_period}] -clock clk $logic_inputs
}
if {[llength $block_inputs] > 0} {
  set_input_delay -max [expr {$block_share * $clock_period}] -clock clk $block_inputs
}
if {[llength $block_outputs] > 0} {
  set_output_delay -max [expr {$block_share * $clock_period}] -clock clk $block_outputs
}

# Drive and load the ports
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 2.0 $outputs

# The reset is untimed as in bw_gnn.sdc, because it has no buffer tree before placement
set_false_path -from [get_ports rst_n]
