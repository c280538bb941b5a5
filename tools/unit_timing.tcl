# gatesyn script: one unit netlist timed alone at the slow corner
#   gatesyn tools/unit_timing.tcl UNIT NETLIST SDC OUTDIR LIB..
#
# SDC sets the unit's port delays from the variable unit_name. Beside the
# reports under those delays, every port is also timed with zero port delays,
# which gives the unit's own share of each path through the port.

lassign $argv unit_name netlist sdc_file out_dir
set libs [lrange $argv 4 end]

file mkdir $out_dir
foreach lib $libs {
  read_liberty $lib
}
read_verilog $netlist
link_design -as_written $unit_name

# Cells by kind; the macros also count among the registers here
set cells [get_cells *]
set macros [llength [get_cells -quiet -filter {is_macro == true} *]]
set registers [expr {[llength [all_registers -cells]] - $macros}]
set clock_gates [llength [get_cells -quiet -filter {ref_name =~ ICG*} *]]
set area 0.0
foreach cell $cells {
  set area [expr {$area + [get_property $cell area]}]
}
set channel [open $out_dir/$unit_name.counts w]
puts $channel [format "%s\t%d\t%d\t%d\t%d\t%.1f" $unit_name [llength $cells] $registers $macros $clock_gates $area]
close $channel

# Synthesis leaves the trees of nets with many readers to the layout, which
# builds them anew. Unbuffered they would count as nanoseconds, so such nets
# count as ideal here; the layout times their trees.
set period 3000
create_clock -name clk -period $period [get_ports clk]
set wide_nets {}
foreach net [get_nets *] {
  if {[get_property $net fanout] > 64} {
    lappend wide_nets $net
  }
}
if {[llength $wide_nets] > 0} {
  set_ideal_network $wide_nets
}
puts "[llength $wide_nets] nets of more than 64 readers taken as ideal"

# Own share of each port: time from the launching clock edge to an output,
# and from an input to the capturing register with its setup
set_input_delay 0 -clock clk [all_inputs -no_clocks]
set_output_delay 0 -clock clk [all_outputs]
proc port_delays {period} {
  set delays [dict create]
  foreach port [get_ports *] {
    set slack [get_property $port slack_max]
    if {$slack > 1e20} {
      dict set delays [get_full_name $port] untimed
    } else {
      dict set delays [get_full_name $port] [format %.1f [expr {$period - $slack}]]
    }
  }
  return $delays
}
set delays [port_delays $period]

# The same without the paths straight through the unit, which a delay of
# minus one period at the ports pushes out of the way
set_input_delay [expr {-$period}] -clock clk [all_inputs -no_clocks]
set_output_delay [expr {-$period}] -clock clk [all_outputs]
set own_delays [port_delays $period]
set_input_delay 0 -clock clk [all_inputs -no_clocks]
set_output_delay 0 -clock clk [all_outputs]

set channel [open $out_dir/$unit_name.ports.tsv w]
puts $channel "port\tdirection\tdelay\town"
foreach port [get_ports *] {
  set name [get_full_name $port]
  set own [dict get $own_delays $name]
  if {$own ne "untimed"} {
    set own [format %.1f [expr {max(0.0, $own + $period)}]]
  }
  puts $channel "$name\t[get_property $port direction]\t[dict get $delays $name]\t$own"
}
close $channel

# Paths from an input straight to an output, the worst to each output from
# each input bus
set channel [open $out_dir/$unit_name.through.rpt w]
close $channel
set buses [dict create]
foreach port [all_inputs -no_clocks] {
  dict lappend buses [regsub {\[[0-9]+\]$} [get_full_name $port] {}] $port
}
dict for {bus ports} $buses {
  report_checks -from $ports -to [all_outputs] -path_count 10000 -format end >> $out_dir/$unit_name.through.rpt
}

# The budgets
set port_clock clk
set clock_period $period
read_sdc $sdc_file
report_wns -max > $out_dir/$unit_name.budget.rpt
report_tns -max >> $out_dir/$unit_name.budget.rpt
report_checks -path_count 20 -format end >> $out_dir/$unit_name.budget.rpt
report_checks -path_count 3 > $out_dir/$unit_name.budget_paths.rpt
