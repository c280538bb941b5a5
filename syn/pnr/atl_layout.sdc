# Ashtabula-TL layout constraints (ASAP7, times in ps)

set clock_period 3000
create_clock -name clk -period $clock_period [get_ports clk]

# Port budgets, as in synthesis
#
# The neighbours' flops sit on the same clock tree as ours, so the port
# delays are given on a virtual copy of clk, and the flow aligns its latency
# with the arrival of our tree. Against the ideal clk every input would
# otherwise carry the whole insertion delay (about 600 ps) as a hold miss.
create_clock -name clk_ports -period $clock_period
set port_max [expr {0.4 * $clock_period}]
set port_min 0.0
set data_inputs [all_inputs -no_clocks]

set_input_delay -max $port_max -clock clk_ports $data_inputs
set_input_delay -min $port_min -clock clk_ports $data_inputs
set_output_delay -max $port_max -clock clk_ports [all_outputs]
set_output_delay -min $port_min -clock clk_ports [all_outputs]
