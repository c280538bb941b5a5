# Hold repair after the clock tree, with room for more buffers
#
# Every port has a min delay of 0 against the virtual clock, whose latency
# spans the soonest arrival of the tree at the fast corner to the latest at
# the slow one, so every path from an input into a register needs up to that
# spread as delay. In a unit with thousands of inputs that takes more buffers
# than the flow allows (a fifth of the cells), and we let repair go further,
# to 60% of the cells or HOLD_BUFFER_PERCENT.
# Repair stops with an error where even that is not enough. We carry on then,
# with the buffers placed so far, and leave the verdict to the sign-off
# reports.
set buffer_percent 60
if {[info exists ::env(HOLD_BUFFER_PERCENT)]} {
  set buffer_percent $::env(HOLD_BUFFER_PERCENT)
}
if {[catch {repair_timing -hold -hold_margin 0 -max_buffer_percent $buffer_percent -verbose} message]} {
  puts "hold repair after the clock tree ended early: $message"
}
detailed_placement
