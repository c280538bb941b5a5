# Macro pin columns on the M5 grid
#
# Each macro has its pins on M4 in a column 0.024 um wide along one side,
# between the ends of its own M4 supply stubs. Wherever the placer left that
# column at some other offset to the M5 tracks, the router reported a spacing
# violation on both sides of every stub next to a connected pin, over a
# thousand in the table alone. The one unit whose macros happened to have an
# M5 track 1 nm inside the edge of the column routed clean, so we move every
# macro by at most half a track to that offset before the rows are cut.
set block [ord::get_db_block]
set dbu [$block getDefUnits]
set pitch [expr {round(0.048 * $dbu)}]
set column [expr {round(0.024 * $dbu)}]
set target [expr {round(0.011 * $dbu)}]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }
  lassign [$inst getLocation] x y
  set width [$master getWidth]
  if {[$inst getOrient] in {MY R180}} {
    set pins [expr {$x + $width - $column}]
  } else {
    set pins $x
  }
  set shift [expr {($target - $pins) % $pitch}]
  if {$shift > $pitch / 2} {
    set shift [expr {$shift - $pitch}]
  }
  set status [$inst getPlacementStatus]
  $inst setPlacementStatus PLACED
  $inst setLocation [expr {$x + $shift}] $y
  $inst setPlacementStatus $status
}
