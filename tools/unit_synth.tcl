# Unit synthesis for layout

lassign $argv top file_list sdc_file out_dir threads

set step unit_synth
source [file join [file dirname [info script]] synth_setup.tcl]

# Read the unit alone and keep every register in its own polarity for the equivalence check
read_design $top
set_design_rules -same_polarity

# Keep the registers of the source under their own names, constant and equal ones too
# The proof pairs them one to one, and both settings have to come before read_sdc links the design.
set_register_policy keep
set_keep_registers
read_sdc $sdc_file

# Write the reference for the equivalence check
puts "unit_synth: writing the reference"
write_reference -findings $out_dir/ref.found $out_dir/ref.v

# Synthesize, keeping the inner stages as hints
puts "unit_synth: synthesizing $top"
synthesize -stages $out_dir/stages

# Write reports and the netlist
report_results > $out_dir/results.rpt
report_cell_usage > $out_dir/cells.rpt
report_memories > $out_dir/memories.rpt
write_netlist $out_dir/$top.v
puts "unit_synth: done"
