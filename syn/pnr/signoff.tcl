# Sign-off figures of the finished layout

# Worst setup and hold end at each corner
#
# The flow has cleared CORNERS by this step, so we take the corners that the
# timer holds.
foreach corner [lmap defined [sta::corners] {$defined name}] {
  report_checks -path_delay max -corner $corner -group_path_count 1 -format end \
    > $::env(REPORTS_DIR)/atl_setup_$corner.rpt
  report_checks -path_delay min -corner $corner -group_path_count 1 -format end \
    > $::env(REPORTS_DIR)/atl_hold_$corner.rpt
}

# Signal nets with two or more pins and no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
set channel [open $::env(REPORTS_DIR)/atl_unrouted.rpt w]
puts $channel "unrouted nets: $unrouted"
close $channel

# Signal ports and their delays
#
# The timer writes its port delays back out as constraints, and the report
# script pairs them with this list of ports. The power grid adds the supply
# ports, which carry no delay.
set channel [open $::env(REPORTS_DIR)/atl_ports.rpt w]
foreach port [get_ports *] {
  set direction [get_property $port direction]
  if {$direction in {power ground}} {
    continue
  }
  puts $channel "[get_name $port] $direction"
}
close $channel
write_sdc $::env(REPORTS_DIR)/atl_port_delays.sdc
