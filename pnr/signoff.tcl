# Routed unit figures

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef

set report_dir $::env(REPORTS_DIR)

# Put the port paths of the virtual clock and the core paths in one group
group_path -name unit -from [all_clocks]

# Report the worst setup and hold endpoint at each corner
foreach corner $::env(CORNERS) {
  puts "signoff: timing at corner $corner"
  foreach {check delay} {setup max hold min} {
    report_checks -path_delay $delay -corner $corner -group_count 1 -format end -digits 2 \
      > $report_dir/signoff_${check}_$corner.rpt
  }
}

# Count signal nets with pins on two or more cells or ports and no wire
set block [ord::get_db_block]
set total 0
set open {}
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr total
  if {[$net getWire] eq "NULL"} {
    lappend open [$net getName]
  }
}
set channel [open $report_dir/signoff_nets.rpt w]
puts $channel "signal nets $total"
puts $channel "unrouted nets [llength $open]"
foreach name [lrange $open 0 19] {
  puts $channel "unrouted $name"
}
close $channel
puts "signoff: $total signal nets, [llength $open] without a wire"
