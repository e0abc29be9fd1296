# Full-size synthesis at the slow corner

lassign $argv top file_list sdc_file out_dir threads

set platform $env(FLOW_HOME)/platforms/asap7
set lib_dir $platform/lib/NLDM

# Collect sources, include folders and defines from a file list
proc read_file_list {path} {
  global sources includes defines
  set channel [open $path r]
  set text [read $channel]
  close $channel
  set words [regsub -all {//[^\n]*} $text ""]
  set index 0
  while {$index < [llength $words]} {
    set word [lindex $words $index]
    if {$word eq "-f"} {
      incr index
      read_file_list [lindex $words $index]
    } elseif {[string match +incdir+* $word]} {
      foreach dir [lrange [split $word +] 2 end] {
        if {$dir ne ""} { lappend includes $dir }
      }
    } elseif {[string match +define+* $word]} {
      foreach define [lrange [split $word +] 2 end] {
        if {$define ne ""} { lappend defines $define }
      }
    } else {
      lappend sources $word
    }
    incr index
  }
}

set sources {}
set includes {}
set defines {}
read_file_list $file_list
puts "synth: [llength $sources] sources from $file_list, defines $defines"

# Read the slow-corner cells, macros last
set cell_libs {}
foreach group {AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz
               OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib
               SIMPLE_RVT_SS_nldm_211120.lib.gz} {
  lappend cell_libs $lib_dir/asap7sc7p5t_$group
}
set macro_libs {}
foreach macro {fakeram7_256x256 fakeram7_2048x39 fakeram7_256x32 fakeregfile_128x64} {
  lappend macro_libs $lib_dir/$macro.lib
}
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {*}$cell_libs {*}$macro_libs
set_thread_count $threads

# Buffer nets that reach many register and macro pins, such as the address of a tiled RAM,
# because the timing reports take wires by fan-out alone and leave such nets unbuffered
set_layout_estimate -figures {pin_trees 8}

# Name the design and keep one module per unit
set rtl_options [list -top $top]
foreach dir $includes { lappend rtl_options -include $dir }
foreach define $defines { lappend rtl_options -define $define }
read_rtl {*}$rtl_options {*}$sources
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
