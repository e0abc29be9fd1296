# Macro pin alignment

# Move each macro by less than one track so that its pin column lies midway between two
# M5 tracks. Where an M5 track crossed the 24 nm pins of a register file, detailed routing
# left hundreds of spacing violations and shorts at that pin column and none at the others.
set block [ord::get_db_block]
set layer [[ord::get_db_tech] findLayer M5]
set grid [$block findTrackGrid $layer]
lassign [$grid getGridPatternX 0] origin count step

# Block the first two M5 tracks inside each pin column. The pins lie 24 nm from the macro's
# M4 supply straps, and the M4 of a via dropped from the inner track reached the straps,
# which left shorts at the pin columns of a few macros in bw_cmd.
set inner_width [expr {2 * $step}]

set moved 0
set blocked 0
foreach inst [$block getInsts] {
  if {![$inst isBlock]} {
    continue
  }

  # Find the pin column from the first signal pin
  set pin_box ""
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] eq "SIGNAL"} {
      set pin_box [$iterm getBBox]
      break
    }
  }
  if {$pin_box eq ""} {
    continue
  }

  # Shift the column centre to half a track, the shorter way
  set centre [expr {([$pin_box xMin] + [$pin_box xMax]) / 2}]
  set shift [expr {($step / 2 - ($centre - $origin) % $step + $step) % $step}]
  if {$shift > $step / 2} {
    set shift [expr {$shift - $step}]
  }
  if {$shift != 0} {
    lassign [$inst getLocation] x y
    set status [$inst getPlacementStatus]
    $inst setPlacementStatus PLACED
    $inst setLocation [expr {$x + $shift}] $y
    $inst setPlacementStatus $status
    incr moved
  }

  # Block M5 over the strip between the pins and the straps
  set box [$inst getBBox]
  set left [expr {[$pin_box xMin] + $shift}]
  set right [expr {[$pin_box xMax] + $shift}]
  if {[$pin_box xMin] + $shift == [$box xMin]} {
    set strip [list $right [expr {$right + $inner_width}]]
  } else {
    set strip [list [expr {$left - $inner_width}] $left]
  }
  odb::dbObstruction_create $block $layer [lindex $strip 0] [$box yMin] [lindex $strip 1] [$box yMax]
  incr blocked
}
puts "macro_snap: moved $moved macros to half an M5 track, blocked M5 inside $blocked pin columns"
