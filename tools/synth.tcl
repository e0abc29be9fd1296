# Full-size synthesis at the slow corner

lassign $argv top file_list sdc_file out_dir threads

set step synth
source [file join [file dirname [info script]] synth_setup.tcl]

# Name the design and keep one module per unit
read_design $top
set_keep_hierarchy bw_host bw_mpu bw_marb bw_rob bw_cmd bw_edge bw_gather bw_agg bw_pipe \
  bw_comb bw_post
set_design_rules -same_polarity

# Constrain and build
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
foreach instance {u_host u_mpu u_marb u_rob0 u_rob1 u_cmd u_edge u_gather u_agg u_pipe u_comb u_post} {
  report_checks -to [get_cells $instance/*] -format end > $out_dir/worst_$instance.rpt
  report_checks -to [get_cells $instance/*] > $out_dir/path_$instance.rpt
}
report_checks -to [all_outputs] -format end > $out_dir/worst_ports.rpt
report_cell_usage > $out_dir/cells.rpt
report_memories > $out_dir/memories.rpt
write_netlist $out_dir/$top.v
puts "synth: done"
