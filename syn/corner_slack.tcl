# Worst slack per corner

# Write the worst setup and hold slack of every corner after global routing
set report [file join $::env(REPORTS_DIR) 5_global_route_corner_slack.rpt]
set handle [open $report w]
foreach corner $::env(CORNERS) {
  puts $handle "Corner: $corner"
  foreach check {max min} {
    puts $handle "worst slack $check [format %.4f [sta::worst_slack -corner $corner -$check]]"
  }
}
close $handle
puts "Wrote the worst slack of each corner to $report"
