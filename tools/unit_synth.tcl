# Unit synthesis for layout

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
puts "unit_synth: $top from [llength $sources] sources, defines $defines"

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

# Buffer wide nets ahead of layout, as in the full-size run
set_layout_estimate -figures {pin_trees 8}

# Read the unit alone and keep every register in its own polarity for the equivalence check
set rtl_options [list -top $top]
foreach dir $includes { lappend rtl_options -include $dir }
foreach define $defines { lappend rtl_options -define $define }
read_rtl {*}$rtl_options {*}$sources
set_design_rules -same_polarity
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
