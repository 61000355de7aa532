# Bushbaby-L1D flow report reader

set stage [lindex $argv 0]
set failures 0

proc fail {text} {
  incr ::failures
  puts "reports: FAIL: $text"
}

# Read a file of the flow, logs and metrics from LOG_DIR and reports from REPORTS_DIR
proc slurp {name} {
  set folder [expr {[regexp {\.(log|json)$} $name] ? $::env(LOG_DIR) : $::env(REPORTS_DIR)}]
  if {[catch {open [file join $folder $name]} handle]} {
    fail "$name is missing from $folder"
    return ""
  }
  set text [read $handle]
  close $handle
  return $text
}

# Take the last value of a metric, because the router writes its metrics again after each repair
proc metric {name key} {
  set values [regexp -all -inline -line "^\\s*\"$key\": (\[^,\]*),?$" [slurp $name]]
  return [string trim [lindex $values end]]
}

# Check a figure against its bound. Only plain numbers pass, because Tcl also reads nan and inf,
# and a corner with no timed path gives a slack of about 1e30.
proc figure {label value bound} {
  if {$bound eq "na"} {
    puts [format "reports: %-48s %14s" $label $value]
    if {$value ne "n/a"} {
      fail "$label: expected n/a for $::env(DESIGN_NAME), read \"$value\""
    }
    return
  }
  if {![regexp {^-?[0-9]+(\.[0-9]+)?([eE][-+]?[0-9]+)?$} $value]} {
    fail "$label: missing or not a plain number \"$value\""
    return
  }
  set met [expr [dict get {zero {$value == 0} slack {$value >= 0 && $value < 1e6} none 1} $bound]]
  puts [format "reports: %-48s %14s %s" $label $value [expr {$met ? "" : "VIOLATED"}]]
  if {!$met} {
    fail "$label is out of bounds"
  }
}

switch $stage {
  synth {
    # Read the cells and area of the netlist, macros included
    set text [slurp synth_stat.txt]
    set cells [regexp -inline -line {^\s*([0-9]+)\s+\S+\s+cells$} $text]
    set area [regexp -inline {Chip area for (?:top )?module '[^']*': ([0-9.]+)} $text]
    figure "cells after synthesis" [lindex $cells 1] none
    figure "area after synthesis, um2" [lindex $area 1] none
  }
  route {
    # Count the router's DRC violations in its report and its metrics
    set entries [regexp -all -line {^\s*violation type:} [slurp 5_route_drc.rpt]]
    figure "router DRC report entries" $entries zero
    figure "router DRC violations" [metric 5_2_route.json detailedroute__route__drc_errors] zero

    # Read the routed check, which stops the flow on unrouted nets and is followed by the area
    set text [slurp 5_2_route.log]
    set routed [expr {[regexp -line {^Design area } $text] && ![string match "*unrouted nets*" $text]}]
    figure "routed check failed or absent" [expr {!$routed}] zero

    # Check that the final report timed the design on the extracted wires
    set text [slurp 6_report.log]
    set extracted [expr {[string match "*RCX-0439*" $text] && ![string match "*Falling back*" $text]}]
    figure "final report without extracted wires" [expr {!$extracted}] zero

    # Check the worst slack of each corner and of the reset paths to the outputs, written by the
    # hook of the final report
    set text [slurp 6_finish_corner_slack.rpt]
    foreach corner {slow fast} {
      lassign {"" "" "" ""} setup hold reset_setup reset_hold
      set pattern [join [list "Corner: $corner" "worst slack max (\\S+)" "worst slack min (\\S+)" \
        "reset to outputs slack max (\\S+)" "reset to outputs slack min (\\S+)" ""] \n]
      regexp $pattern $text -> setup hold reset_setup reset_hold
      figure "worst setup slack, $corner corner, ns" $setup slack
      figure "worst hold slack, $corner corner, ns" $hold slack
      set reset_bound [expr {$::env(DESIGN_NAME) eq "bb_l1d" ? "slack" : "na"}]
      figure "reset to outputs setup slack, $corner corner, ns" $reset_setup $reset_bound
      figure "reset to outputs hold slack, $corner corner, ns" $reset_hold $reset_bound
    }

    # Check the electrical rules of the routed design against the Liberty limits
    figure "max-slew violations after routing" [metric 6_report.json finish__timing__drv__max_slew] zero
    figure "max-capacitance violations after routing" [metric 6_report.json finish__timing__drv__max_cap] zero
    figure "max-fanout violations after routing" [metric 6_report.json finish__timing__drv__max_fanout] none
  }
  default {
    fail "unknown stage \"$stage\", expected synth or route"
  }
}

if {$failures > 0} {
  puts "reports: $failures failures"
  exit 1
}
puts "reports: every figure read and within its bound"
