# Ashtabula-TL layout constraints for one unit (ASAP7, times in ps)

set clock_period 3000
set unit $::env(DESIGN_NAME)
create_clock -name clk -period $clock_period [get_ports clk]

# The neighbours' flops sit on the same clock tree as ours, so the port
# delays are given on a virtual copy of clk, and the flow aligns its latency
# with the arrival of our tree. Against the ideal clk every input would
# otherwise carry the whole insertion delay (about 600 ps) as a hold miss.
create_clock -name clk_ports -period $clock_period

# Ports of the block
#
# These unit ports are wired straight to ports of the block and keep the
# budgets of synthesis. Every other port of a unit goes to another unit or
# to the reset register at the top.
set block_ports {
  atl_ingress   {axi.* src_node}
  atl_rob       {axi.*}
  atl_link      {tl_* lk_* lp_req lp_ack}
  atl_regs      {apb_* irq}
  atl_completer {m_axi.* src_node}
}

# Budgets as shares of the period, taken by the logic outside the port
set block_share 0.4
set crossing_share 0.5

# Uneven splits of a crossing, as a list of {pattern share} for each unit,
# the share being that of the port's own delay. The delays on the two sides
# of a crossing must add up to at least 1.
set crossing_splits {
}

# Port lists
set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
set block_inputs {}
set block_outputs {}
if {[dict exists $block_ports $unit]} {
  foreach pattern [dict get $block_ports $unit] {
    foreach port [get_ports -quiet $pattern] {
      if {[get_property $port direction] eq "input"} {
        lappend block_inputs $port
      } else {
        lappend block_outputs $port
      }
    }
  }
}

# Max delays
proc port_budget {direction ports share} {
  if {[llength $ports] == 0} {
    return
  }
  set delay [expr {$share * $::clock_period}]
  if {$direction eq "input"} {
    set_input_delay -max $delay -clock clk_ports $ports
  } else {
    set_output_delay -max $delay -clock clk_ports $ports
  }
}

port_budget input $inputs $crossing_share
port_budget output $outputs $crossing_share
port_budget input $block_inputs $block_share
port_budget output $block_outputs $block_share
if {[dict exists $crossing_splits $unit]} {
  foreach {pattern share} [dict get $crossing_splits $unit] {
    foreach port [get_ports -quiet $pattern] {
      port_budget [get_property $port direction] $port $share
    }
  }
}

# Min delays, 0 everywhere: a neighbour flop may sit right at the pin
set_input_delay -min 0 -clock clk_ports $inputs
set_output_delay -min 0 -clock clk_ports $outputs
