# Ashtabula-TL layout constraints (ASAP7, times in ps)

# The flow reads this file again before the clock tree. We create each clock
# only once, because a new clock would drop what the flow has set on the old.
set clock_period 3000
if {[llength [get_clocks -quiet clk]] == 0} {
  create_clock -name clk -period $clock_period [get_ports clk]
}

# Port budgets, as in synthesis
#
# The neighbours' flops sit on the same clock tree as ours, so the port
# delays are given on a virtual copy of clk, and the flow aligns its latency
# with the arrival of our tree. Against the ideal clk every input would
# otherwise carry the whole insertion delay (about 600 ps) as a hold miss.
if {[llength [get_clocks -quiet clk_ports]] == 0} {
  create_clock -name clk_ports -period $clock_period
}
set port_max [expr {0.4 * $clock_period}]
set port_min 0.0
set data_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[get_name $port] ne "rst_n"} {
    lappend data_inputs $port
  }
}

set_input_delay -max $port_max -clock clk_ports $data_inputs
set_input_delay -min $port_min -clock clk_ports $data_inputs
set_output_delay -max $port_max -clock clk_ports [all_outputs]
set_output_delay -min $port_min -clock clk_ports [all_outputs]

# Reset budget once placed
#
# rst_n reaches every control register. The flow takes its buffer tree apart
# before placement and builds it again once the cells have places, so timing
# it earlier would steer placement and repair at one net with thousands of
# loads. We give rst_n its budget only when the cells on its port are placed.
# The flow reads this file again before the clock tree, when that holds.
proc reset_port_is_placed {} {
  if {[info commands ord::get_db_block] eq ""} {
    return 0
  }
  set term [[ord::get_db_block] findBTerm rst_n]
  if {$term eq "NULL"} {
    return 0
  }
  foreach load [[$term getNet] getITerms] {
    if {![[$load getInst] isPlaced]} {
      return 0
    }
  }
  return 1
}

if {[reset_port_is_placed]} {
  set_input_delay -max $port_max -clock clk_ports [get_ports rst_n]
  set_input_delay -min $port_min -clock clk_ports [get_ports rst_n]
}
