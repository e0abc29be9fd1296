# Synthesis set-up shared by the full-size and unit runs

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
if {$file_list ne ""} {
  read_file_list $file_list
  puts "$step: [llength $sources] sources from $file_list, defines $defines"
}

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

# Let register arrays of up to 12,288 bits through, because the gather read stage keeps twelve
# staged 1,024-bit words in an array written from four ports. In the macro build every array
# behind a RAM wrapper is a macro, so the limit only meets such register arrays.
set_memory_limit 12288

# Buffer nets that reach many register and macro pins, such as the address of a tiled RAM,
# because the timing reports take wires by fan-out alone and leave such nets unbuffered
set_layout_estimate -figures {pin_trees 8}

# Read the design named by the caller
proc read_design {top} {
  global sources includes defines
  set rtl_options [list -top $top]
  foreach dir $includes { lappend rtl_options -include $dir }
  foreach define $defines { lappend rtl_options -define $define }
  read_rtl {*}$rtl_options {*}$sources
}
