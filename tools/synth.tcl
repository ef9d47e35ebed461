# ARGUMENTS
set settings [dict create threads 1 effort medium]
set libs {}
set params {}
set dont_use {}
set keep {}
foreach word $argv {
  if {![regexp {^([a-z_]+)=(.*)$} $word -> key value]} {
    error "synth.tcl: '$word' is not key=value"
  }
  switch -- $key {
    lib      { lappend libs $value }
    param    { lappend params $value }
    dont_use { lappend dont_use $value }
    keep     { lappend keep $value }
    default  { dict set settings $key $value }
  }
}
foreach key {top out list sdc} {
  if {![dict exists $settings $key]} { error "synth.tcl: $key= is missing" }
}
if {![llength $libs]} { error "synth.tcl: no lib= given" }
set out [dict get $settings out]
file mkdir $out

# LIBRARIES
# Cell libraries must come before the macros, because the first file sets the time unit and the
# macros are in ns.
set_thread_count [dict get $settings threads]
read_liberty -dont_use $dont_use {*}$libs
set_tie_cells -per_port
if {[dict exists $settings tie_high]} { set_tie_cells -high [split [dict get $settings tie_high] :] }
if {[dict exists $settings tie_low]} { set_tie_cells -low [split [dict get $settings tie_low] :] }

# SOURCES
set read_args [list -top [dict get $settings top] -ignore_assertions]
foreach param $params {
  if {$param ne ""} { lappend read_args -parameter $param }
}
set list_file [open [dict get $settings list]]
set sources {}
foreach line [split [read $list_file] \n] {
  set line [string trim $line]
  if {$line ne "" && ![string match "#*" $line] && ![string match "//*" $line]} { lappend sources $line }
}
close $list_file
read_rtl {*}$read_args {*}$sources
# Registers keep the polarity of the source, so that the netlist can be proved against the RTL.
set_design_rules -same_polarity -keep_macros
if {[dict exists $settings memory_max_bits]} { set_memory_limit [dict get $settings memory_max_bits] }
set_reset_inputs i_rst_n

# KEPT UNITS
# Each kept module is built where it stands, with the ports of its text and nothing moved across
# them, so that it can be proved against its own RTL.
if {[llength $keep]} { set_keep_hierarchy -in_place {*}$keep }

# CONSTRAINTS
read_sdc [dict get $settings sdc]

# BUILD
# The stages guide the equivalence check and leave the netlist as it is.
synthesize -effort [dict get $settings effort] -stages $out/stages

# REPORTS
report_results > $out/results.rpt
report_estimate -path_count 4 > $out/estimate.rpt
report_checks -group_count 10 -digits 1 > $out/paths.rpt
report_checks -group_count 200 -format end -digits 1 > $out/endpoints.rpt
report_checks -from [all_inputs] -group_count 10 -format end -digits 1 > $out/inputs.rpt
report_checks -to [all_outputs] -group_count 10 -format end -digits 1 > $out/outputs.rpt

# PATHS BY UNIT
# Cells are grouped by the first level of their name, which ends in a slash where the unit is kept
set units {}
foreach cell [get_cells *] {
  set parts [split [get_name $cell] ./]
  if {[llength $parts] > 1} { dict lappend units [lindex $parts 0] $cell }
}
file mkdir $out/units
dict for {unit cells} $units {
  report_checks -to $cells -group_count 10 -digits 1 > $out/units/$unit.rpt
}
report_cell_usage > $out/cells.rpt
report_memories > $out/memories.rpt
report_check_types -digits 1 > $out/design_rules.rpt
write_register_record $out/registers.tsv
write_netlist $out/netlist.v
