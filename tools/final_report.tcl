# Final reports of a layout: the corner report, then the router's own wiring check.
source [file join [file dirname [file normalize [info script]]] .. syn corner_report.tcl]

# WIRING
# check_wiring compares the wires with the pins by metal alone and counts opens, dead ends,
# rings and joints. Only the first 20 faults are listed in the log.
set faults [check_wiring]
set report [open $::env(REPORTS_DIR)/6_wiring.rpt w]
puts $report "wiring faults $faults"
close $report
