# Ashtabula-TL timing constraints (ASAP7, times in ps)

set clock_period 3000
create_clock -name clk -period $clock_period [get_ports clk]

# Port budgets
#
# The AXI fabric, the APB bus and the link layer all run on clk. We let the
# neighbour's logic between its flop and our pin take 40% of the period (max
# delay 1200 ps) and keep 60% for our own side of every port. Min delays are
# 0 because a neighbour flop may sit right at the pin, so hold is checked
# against a bare wire. rst_n is an ordinary synchronous input and is timed
# like the rest.
set port_max [expr {0.4 * $clock_period}]
set port_min 0.0
set data_inputs [all_inputs -no_clocks]

set_input_delay -max $port_max -clock clk $data_inputs
set_input_delay -min $port_min -clock clk $data_inputs
set_output_delay -max $port_max -clock clk [all_outputs]
set_output_delay -min $port_min -clock clk [all_outputs]
