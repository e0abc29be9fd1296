# Macro pin alignment

# Move each macro by less than one track so that its pin column lies midway between two
# M5 tracks. Where an M5 track crossed the 24 nm pins of a register file, detailed routing
# left hundreds of spacing violations and shorts at that pin column and none at the others.
set block [ord::get_db_block]
set grid [$block findTrackGrid [[ord::get_db_tech] findLayer M5]]
lassign [$grid getGridPatternX 0] origin count step

set moved 0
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
}
puts "macro_snap: moved $moved macros to half an M5 track"
