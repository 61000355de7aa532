# Worst slack per corner

# Find the worst slack of the paths from the reset input to the outputs, or none
proc reset_output_slack {corner check} {
  set paths [find_timing_paths -from [get_ports rst_ni] -to [all_outputs] -corner $corner \
    -path_delay $check]
  if {[llength $paths] == 0} {
    return none
  }
  return [format %.4f [get_property [lindex $paths 0] slack]]
}

# Take the worst setup and hold slack of every corner, on the parasitics extracted from the routed wires
set slacks [dict create]
foreach corner $::env(CORNERS) {
  foreach check {max min} {
    dict set slacks $corner $check [format %.4f [sta::worst_slack -corner $corner -$check]]
  }
}

# Time the reset through the asynchronous clears of the flops to the outputs
# OpenSTA leaves the clear and preset arcs out of the timing graph unless this variable is set, so
# without it no path leads from rst_ni to an output. It is set for this check alone, because with
# it every flop with a clear also launches paths into the logic behind it, which are false.
set ::sta_preset_clear_arcs_enabled 1
set paths_report [file join $::env(REPORTS_DIR) 6_finish_reset_paths.rpt]
file delete $paths_report
foreach corner $::env(CORNERS) {
  foreach check {max min} {
    dict set slacks $corner reset_$check [reset_output_slack $corner $check]
  }
  report_checks -from [get_ports rst_ni] -to [all_outputs] -corner $corner -path_delay min_max \
    -format full_clock_expanded >> $paths_report
}
set ::sta_preset_clear_arcs_enabled 0

# Write the report
set report [file join $::env(REPORTS_DIR) 6_finish_corner_slack.rpt]
set handle [open $report w]
foreach corner $::env(CORNERS) {
  puts $handle "Corner: $corner"
  puts $handle "worst slack max [dict get $slacks $corner max]"
  puts $handle "worst slack min [dict get $slacks $corner min]"
  puts $handle "reset to outputs slack max [dict get $slacks $corner reset_max]"
  puts $handle "reset to outputs slack min [dict get $slacks $corner reset_min]"
}
close $handle
puts "Wrote the worst slack of each corner to $report and the reset paths to $paths_report"
