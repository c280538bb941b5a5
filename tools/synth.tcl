# gatesyn script: one build or one unit, macros mapped, slow corner
#   gatesyn tools/synth.tcl TOP FILELIST SDC OUTDIR THREADS UNITS PARAMETERS LIB.. -- MACRO_LIB..
# UNITS and PARAMETERS (NAME=VALUE of the top) are lists split by commas, and
# may be empty.

lassign $argv top file_list sdc_file out_dir threads units parameters
set units [split $units ,]
set parameters [split $parameters ,]
set rest [lrange $argv 7 end]
set split [lsearch -exact $rest --]
set cell_libs [lrange $rest 0 [expr {$split - 1}]]
set macro_libs [lrange $rest [expr {$split + 1}] end]

# Sources from the file list, one path a line
proc read_file_list {path} {
  set files {}
  set channel [open $path]
  foreach line [split [read $channel] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
      continue
    }
    lappend files $line
  }
  close $channel
  return $files
}

file mkdir $out_dir
set_thread_count $threads

# Standard cells first, since the first file sets the time unit
foreach lib $cell_libs {
  read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF*} $lib
}
foreach lib $macro_libs {
  read_liberty $lib
}

set parameter_options {}
foreach parameter $parameters {
  lappend parameter_options -parameter $parameter
}
read_rtl -top $top -define ATL_SYNTH_MACROS -ignore_assertions {*}$parameter_options \
  {*}[read_file_list $file_list]

# Units stay modules with the ports of the RTL, so each can be laid out and
# proved alone. Every other module, the core wrapper and the reset included,
# is flattened into its parent.
if {[llength $units] > 0} {
  set_keep_hierarchy -in_place {*}$units
}

# Registers keep the polarity of the RTL, so equivalence checks can pair them.
# Registers without a reset also keep their power-up value: otherwise a stage
# register that can only ever load 0 (s3.addr[63] of the ingress pipeline) is
# tied to 0, and a unit proof from reset sees it differ from the RTL, whose
# register may power up as 1, at a macro's write data pin.
set_design_rules -same_polarity -keep_power_up 4

read_sdc $sdc_file

synthesize -effort medium

write_netlist $out_dir/$top.v

# Reports
report_results > $out_dir/results.rpt
report_design_area > $out_dir/area.rpt
report_cell_usage >> $out_dir/area.rpt
report_wns -max > $out_dir/slack.rpt
report_tns -max >> $out_dir/slack.rpt
report_checks -path_count 10 -format end > $out_dir/worst_ends.rpt
report_checks -path_count 500 -format end > $out_dir/endpoints.rpt
report_checks -path_count 10 > $out_dir/worst_paths.rpt
report_memories > $out_dir/memories.rpt
report_estimate -path_count 4 > $out_dir/estimate.rpt

# Paths from an input port to an output port, which the design must not have
report_checks -from [all_inputs -no_clocks] -to [all_outputs] -unconstrained -path_count 100 -format end \
  > $out_dir/io_paths.rpt
