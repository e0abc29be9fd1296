# Synthesis at the slow corner of one unit alone, or of the top level around its units

lassign $argv top file_list sdc_file out_dir threads
set boxes [lrange $argv 5 end]

set step synth
source [file join [file dirname [info script]] synth_setup.tcl]

# Read the design. A unit alone is flattened. The top level leaves the units synthesized on
# their own as black boxes and keeps bw_host as a module, because bw_gnn sets its parameters.
set rtl_options [list -top $top]
foreach dir $includes { lappend rtl_options -include $dir }
foreach define $defines { lappend rtl_options -define $define }
foreach box $boxes { lappend rtl_options -blackbox $box }
read_rtl {*}$rtl_options {*}$sources
if {[llength $boxes] > 0} {
  set_keep_hierarchy bw_host
}
set_design_rules -same_polarity

# Constrain and build; the constraints see the unit's name
set unit $top
read_sdc $sdc_file
puts "synth: synthesizing $top with [llength $boxes] black boxes"
synthesize

# Write the netlist first, then the reports
puts "synth: writing the netlist and reports to $out_dir"
write_netlist $out_dir/$top.v
report_results > $out_dir/results.rpt
report_cell_usage > $out_dir/cells.rpt
report_memories > $out_dir/memories.rpt
if {[llength $boxes] == 0} {
  report_worst_slack -max > $out_dir/worst_slack.rpt
  report_tns -max > $out_dir/tns.rpt
  report_checks -path_count 20 > $out_dir/paths.rpt
  report_checks -group_count 1000000 -slack_max 0 -format end > $out_dir/violations.rpt
  report_checks -to [all_outputs] -format end > $out_dir/worst_ports.rpt

  # Time the paths between registers and macros alone, which no port budget touches
  set state [concat [all_registers] [get_cells -quiet -filter is_macro==true *]]
  report_checks -from $state -to $state -format end > $out_dir/internal_worst.rpt
  report_checks -from $state -to $state -path_count 20 > $out_dir/internal_paths.rpt
  report_checks -from $state -to $state -group_count 1000000 -slack_max 0 -format end > $out_dir/internal_violations.rpt
}
puts "synth: done"
