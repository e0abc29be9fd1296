# Block synthesis one unit at a time

lassign $argv top file_list sdc_file out_dir threads
set boxes [lrange $argv 5 end]

set step top_synth
source [file join [file dirname [info script]] synth_setup.tcl]

# Read the design, leaving the units synthesized on their own as black boxes
set rtl_options [list -top $top]
foreach dir $includes { lappend rtl_options -include $dir }
foreach define $defines { lappend rtl_options -define $define }
foreach box $boxes { lappend rtl_options -blackbox $box }
read_rtl {*}$rtl_options {*}$sources
set_design_rules -same_polarity
read_sdc $sdc_file

# Synthesize and write the netlist
puts "top_synth: synthesizing $top with [llength $boxes] units as black boxes"
synthesize
report_results > $out_dir/results.rpt
write_netlist $out_dir/$top.v
puts "top_synth: done"
