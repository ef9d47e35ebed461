set report [open $::env(REPORTS_DIR)/6_corners.rpt w]

# ROUTING
set nets 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "nets $nets unrouted $unrouted"

# CORNERS
set reset [get_ports i_rst_n]

foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set worst [worst_slack -$delay -corner $corner]
    set total [total_negative_slack -$delay -corner $corner]
    set path [lindex [find_timing_paths -path_delay $delay -corner $corner] 0]
    set start [get_full_name [get_property $path startpoint]]
    set end [get_full_name [get_property $path endpoint]]
    puts $report [format "%s %s worst %.1f tns %.1f from %s to %s" \
      $corner $check $worst $total $start $end]

    # RESET
    set path [lindex [find_timing_paths -from $reset -path_delay $delay -corner $corner] 0]
    if {$path eq ""} {
      puts $report "$corner reset_$check untimed"
    } else {
      set end [get_full_name [get_property $path endpoint]]
      puts $report [format "%s reset_%s worst %.1f to %s" \
        $corner $check [get_property $path slack] $end]
    }
  }
}
close $report

foreach corner $::env(CORNERS) {
  report_checks -corner $corner -path_delay min_max -format full_clock_expanded \
    >> $::env(REPORTS_DIR)/6_corners_paths.rpt
}
