# bw_rob macro placement

# Place the two register file macros along the bottom edge with their pin edges about 2.9 um
# from a power stripe of M5. Where the macro placer left a pin edge 0.3 um from a stripe, the
# router left 304 spacing faults on M4 along that edge.
set locations {{16.24 2.736 MY} {65.4 2.52 R180}}
set macros [lsort [lmap inst [[ord::get_db_block] getInsts] {
  expr {[[$inst getMaster] isBlock] ? [$inst getName] : [continue]}
}]]
foreach name $macros location $locations {
  lassign $location x y orientation
  puts "bw_rob_macros: $name at $x $y $orientation"
  place_macro -macro_name $name -location [list $x $y] -orientation $orientation
}
