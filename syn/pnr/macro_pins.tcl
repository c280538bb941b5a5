# M5 fences over the macro pin columns
#
# Where a free M5 track crosses a macro's pin column, the router drops its via
# onto the pin and pads the M4 around it towards lower x. On a macro mirrored
# in x the pins face right, so that pad lands on the macro's own M4
# obstruction and supply stubs just inside the column, and the router never
# clears it. Wherever a supply strap of the grid already lay over such a
# column, the wires left the pins on M4 first and routed clean. We block M5
# over the other columns with a fence as wide as a strap, so that every pin
# is reached that way.
set block [ord::get_db_block]
set metal5 [[[ord::get_db] getTech] findLayer M5]
set dbu [$block getDefUnits]
set column [expr {round(0.024 * $dbu)}]
set fence [expr {round(0.12 * $dbu)}]

# Straps of the grid on M5
set straps {}
foreach net [$block getNets] {
  if {[$net getSigType] ni {POWER GROUND}} {
    continue
  }
  foreach swire [$net getSWires] {
    foreach box [$swire getWires] {
      if {[$box getTechLayer] eq $metal5} {
        lappend straps [list [$box xMin] [$box xMax] [$box yMin] [$box yMax]]
      }
    }
  }
}

# MACRO_PIN_FENCE all fences the columns on the left side too. Those mostly
# routed clean with the via on the pin, but the reorder buffer still left a
# few end-of-line faults on M5 between the vias of neighbouring pins there.
set every_column [expr {![info exists ::env(MACRO_PIN_FENCE)] || $::env(MACRO_PIN_FENCE) ne "mirrored"}]

set fenced 0
set covered 0
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set box [$inst getBBox]
  if {[$inst getOrient] in {MY R180}} {
    set center [expr {[$box xMax] - $column / 2}]
  } elseif {$every_column} {
    set center [expr {[$box xMin] + $column / 2}]
  } else {
    continue
  }
  set left [expr {$center - $fence / 2}]
  set right [expr {$center + $fence / 2}]

  set strap_over 0
  foreach strap $straps {
    lassign $strap x0 x1 y0 y1
    if {$x0 < $right && $x1 > $left && $y0 < [$box yMax] && $y1 > [$box yMin]} {
      set strap_over 1
      break
    }
  }
  if {$strap_over} {
    incr covered
    continue
  }

  odb::dbObstruction_create $block $metal5 $left [$box yMin] $right [$box yMax]
  incr fenced
}
puts "M5 fence over the pin columns of $fenced macros, $covered already under a strap"
