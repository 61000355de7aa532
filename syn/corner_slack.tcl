# Worst slack per corner

# Write the worst setup and hold slack of every corner, on the parasitics extracted from the routed wires
set report [file join $::env(REPORTS_DIR) 6_finish_corner_slack.rpt]
set handle [open $report w]
foreach corner $::env(CORNERS) {
  puts $handle "Corner: $corner"
  foreach check {max min} {
    puts $handle "worst slack $check [format %.4f [sta::worst_slack -corner $corner -$check]]"
  }
}
close $handle
puts "Wrote the worst slack of each corner to $report"
