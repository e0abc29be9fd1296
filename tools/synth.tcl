# Synthesis at the slow corner, of the block or of one unit alone

lassign $argv top file_list sdc_file out_dir threads

set step synth
source [file join [file dirname [info script]] synth_setup.tcl]

# Units kept as modules of their own in the block
set units {bw_host bw_mpu bw_marb bw_rob bw_cmd bw_edge bw_gather bw_agg bw_pipe bw_comb bw_post}
set instances {u_host u_mpu u_marb u_rob0 u_rob1 u_cmd u_edge u_gather u_agg u_pipe u_comb u_post}

# Name the design; the block keeps one module per unit, a unit alone is flattened
read_design $top
if {$top eq "bw_gnn"} {
  set_keep_hierarchy {*}$units
}
set_design_rules -same_polarity

# Constrain and build; the constraints see the unit's name
set unit $top
read_sdc $sdc_file
puts "synth: synthesizing $top"
synthesize

# Write reports
puts "synth: writing reports to $out_dir"
report_results > $out_dir/results.rpt
report_worst_slack -max > $out_dir/worst_slack.rpt
report_tns -max > $out_dir/tns.rpt
report_checks -path_count 20 > $out_dir/paths.rpt
report_checks -group_count 1000000 -slack_max 0 -format end > $out_dir/violations.rpt
report_checks -to [all_outputs] -format end > $out_dir/worst_ports.rpt
report_cell_usage > $out_dir/cells.rpt
report_memories > $out_dir/memories.rpt
write_netlist $out_dir/$top.v

# Write the per-unit reports last, because they take the most memory
if {$top eq "bw_gnn"} {
  foreach instance $instances {
    puts "synth: reporting $instance"
    report_checks -to [get_cells $instance/*] -format end > $out_dir/worst_$instance.rpt
    report_checks -to [get_cells $instance/*] > $out_dir/path_$instance.rpt
  }
}
puts "synth: done"
