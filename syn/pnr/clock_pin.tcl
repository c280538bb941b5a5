# Clock pin at the middle of the top edge
#
# Left to the pin placer, clk can land near a corner, and the tree from there
# is some 100 ps deeper. The port delays' virtual clock spans the tree's
# arrival at both corners, so a deeper tree leaves less room for hold padding
# at every port.
set block [ord::get_db_block]
set die [$block getDieArea]
set dbu [$block getDbUnitsPerMicron]
place_pin -pin_name clk -layer M5 -force_to_die_boundary \
  -location [list [expr {([$die xMin] + [$die xMax]) / 2.0 / $dbu}] [expr {[$die yMax] / double($dbu)}]]
