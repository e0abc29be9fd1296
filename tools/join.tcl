# Timing of the block joined from the netlists of its units

lassign $argv top sdc_file out_dir threads
set netlists [lrange $argv 4 end]

set step join
set file_list ""
source [file join [file dirname [info script]] synth_setup.tcl]

# Link the netlists as written, one level per instance
set_flatten_separator /
read_rtl -top $top {*}$netlists
link_design -as_written $top
read_sdc $sdc_file
puts "join: timing $top from [llength $netlists] netlists"

# Write the block reports
report_results > $out_dir/results.rpt
report_worst_slack -max > $out_dir/worst_slack.rpt
report_tns -max > $out_dir/tns.rpt
report_checks -path_count 20 > $out_dir/paths.rpt
report_checks -group_count 1000000 -slack_max 0 -format end > $out_dir/violations.rpt
report_checks -to [all_outputs] -format end > $out_dir/worst_ports.rpt

# Write the worst endpoint and path of each unit instance
foreach instance {u_host u_mpu u_marb u_rob0 u_rob1 u_cmd u_edge u_gather u_agg u_pipe u_comb u_post} {
  puts "join: reporting $instance"
  report_checks -to [get_cells $instance/*] -format end > $out_dir/worst_$instance.rpt
  report_checks -to [get_cells $instance/*] > $out_dir/path_$instance.rpt
}
puts "join: done"
