# Bushbaby-L1D flow report reader

set stage [lindex $argv 0]
set failures 0

proc say {text} {
  puts "reports: $text"
  flush stdout
}

proc fail {text} {
  global failures
  say "FAIL: $text"
  incr failures
}

# Read one report, log or metrics file of the flow into text, false when it is missing
proc read_file {name text_var} {
  upvar $text_var text
  set folder [expr {[regexp {\.(log|json)$} $name] ? $::env(LOG_DIR) : $::env(REPORTS_DIR)}]
  set path [file join $folder $name]
  if {![file isfile $path]} {
    fail "$path is missing"
    return 0
  }
  set handle [open $path]
  set text [read $handle]
  close $handle
  return 1
}

# Cut the section titled "<stage> <title>" out of a report_metrics report, false when it is missing
proc section {text name title lines_var} {
  upvar $lines_var lines
  set lines {}
  set inside 0
  foreach line [split $text "\n"] {
    if {[string match "=====*" $line]} {
      if {$inside} {
        break
      }
    } elseif {!$inside && [string match "* $title" $line]} {
      set inside 1
    } elseif {$inside && ![string match "-----*" $line]} {
      lappend lines $line
    }
  }
  if {!$inside} {
    fail "$name has no section \"$title\""
  }
  return $inside
}

# Find the worst slack of a report_checks section and the corner it is at
proc worst_slack {text name title} {
  set worst ""
  set corner ""
  set path_corner ""
  if {![section $text $name $title lines]} {
    return {}
  }
  foreach line $lines {
    if {[string match "*Corner:*" $line]} {
      if {![regexp {^Corner: (\S+)$} $line -> path_corner]} {
        fail "$name: cannot parse \"$line\""
      }
    } elseif {[string match "*slack*" $line]} {
      if {![regexp {^\s*(-?[0-9]+\.[0-9]+)\s+slack \((MET|VIOLATED)\)$} $line -> slack]} {
        fail "$name: cannot parse \"$line\""
      } elseif {$worst eq "" || $slack < $worst} {
        set worst $slack
        set corner $path_corner
      }
    }
  }
  if {$worst eq ""} {
    fail "$name: no slack under \"$title\""
    return {}
  }
  if {$corner eq ""} {
    fail "$name: no corner under \"$title\""
  }
  return [list $worst $corner]
}

# Read one number from a metrics file, the last if it is written more than once
proc metric {text name key} {
  set matches [regexp -all -inline -line "^\\s*\"$key\": (\[^,\]*),?\$" $text]
  if {$matches eq ""} {
    fail "$name has no metric $key"
    return ""
  }
  set value [string trim [lindex $matches end]]
  # Take plain numbers only, because Tcl also reads nan and inf as doubles
  if {![regexp {^-?[0-9]+(\.[0-9]+)?([eE][-+]?[0-9]+)?$} $value]} {
    fail "$name: cannot parse $key value \"$value\""
    return ""
  }
  return $value
}

# Print a figure and check it against its bound
proc figure {label value unit bound} {
  if {$value eq ""} {
    return
  }
  switch $bound {
    zero {
      set target "= 0"
      set verdict [expr {$value == 0 ? "met" : "VIOLATED"}]
    }
    slack {
      set target ">= 0"
      set verdict [expr {$value >= 0 ? "met" : "VIOLATED"}]
    }
    default {
      set target ""
      set verdict ""
    }
  }
  say [format "%-42s %12s %-3s %-5s %s" $label $value $unit $target $verdict]
  if {$verdict eq "VIOLATED"} {
    fail [string trim "$label is out of bounds, $value $unit"]
  }
}

# Report the worst setup and hold paths of one report_metrics report
# The flow reports the worst path over both corners and names its corner; the other corner's
# figure is not in its reports and is bounded by this one.
proc timing {name bound} {
  if {![read_file $name text]} {
    return
  }
  foreach {check title} {setup {report_checks -path_delay max} hold {report_checks -path_delay min}} {
    lassign [worst_slack $text $name $title] slack corner
    if {$slack ne ""} {
      figure "worst $check slack, $corner corner" $slack ns $bound
    }
  }
}

# Report the worst setup and hold slack of every corner, written by the flow's hook
proc corner_timing {name metrics_name stage} {
  if {![read_file $name text]} {
    return
  }
  set corner ""
  foreach line [split [string trim $text] "\n"] {
    if {[regexp {^Corner: (\S+)$} $line -> corner]} {
      continue
    }
    if {$corner eq "" || ![regexp {^worst slack (max|min) (-?[0-9]+\.[0-9]+)$} $line -> check slack]} {
      fail "$name: cannot parse \"$line\""
    } elseif {[info exists slacks($corner,$check)]} {
      fail "$name gives the $check slack of corner $corner twice"
    } elseif {abs($slack) > 1e6} {
      fail "$name: corner $corner has no timed $check path"
    } else {
      set slacks($corner,$check) $slack
    }
  }

  # Both corners must be there, and their worst must be the flow's own figure
  set have_metrics [read_file $metrics_name metrics]
  foreach {check label key} [list max setup ${stage}__timing__setup__ws min hold ${stage}__timing__hold__ws] {
    set worst ""
    foreach corner {slow fast} {
      if {![info exists slacks($corner,$check)]} {
        fail "$name has no $check slack for corner $corner"
        continue
      }
      figure "worst $label slack, $corner corner" $slacks($corner,$check) ns slack
      if {$worst eq "" || $slacks($corner,$check) < $worst} {
        set worst $slacks($corner,$check)
      }
    }
    if {!$have_metrics || $worst eq ""} {
      continue
    }
    set flow_worst [metric $metrics $metrics_name $key]
    if {$flow_worst ne "" && abs($flow_worst - $worst) > 0.001} {
      fail "worst $label slack of the corners, $worst ns, is not the flow's $flow_worst ns in $metrics_name"
    }
  }
}

switch $stage {
  synth {
    # Read the cells and area of the whole netlist from the synthesis statistics
    set name synth_stat.txt
    set top $::env(DESIGN_NAME)
    if {[read_file $name text]} {
      set heading [expr {[string match "*=== design hierarchy ===*" $text] ? "design hierarchy" : $top}]
      set start [string first "=== $heading ===" $text]
      if {$start < 0} {
        fail "$name has no section for $top"
      } elseif {![regexp -start $start {\n\s*([0-9]+)\s+\S+\s+cells\n} $text -> cells]} {
        fail "$name: cannot parse the cell count of $top"
      } elseif {![regexp -start $start "Chip area for (?:top )?module '\\\\$top': (\[0-9.\]+)" $text -> area]} {
        fail "$name: cannot parse the area of $top"
      } else {
        set buffers 0
        foreach {match count} [regexp -all -inline -line -start $start \
            {^\s*([0-9]+)\s+\S+\s+sg13g2_buf_[0-9]+$} $text] {
          incr buffers $count
        }
        figure "cells, macros included" $cells "" none
        figure "of which buffers" $buffers "" none
        figure "cell area" $area um2 none
      }
    }

    # Report the flow's post-synthesis timing, taken before placement and reset buffering
    timing 1_Post_synthesis.rpt none
  }
  route {
    # Count the router's DRC violations in its report and its metrics
    if {[read_file 5_route_drc.rpt text]} {
      figure "router DRC report entries" [regexp -all -line {^\s*violation type:} $text] "" zero
    }
    if {[read_file 5_2_route.json route_metrics]} {
      figure "router DRC violations" [metric $route_metrics 5_2_route.json detailedroute__route__drc_errors] "" zero
    }

    # Read the flow's check that every net is routed, which runs just before its area report
    if {[read_file 5_2_route.log text]} {
      set areas [regexp -all -inline -line {^Design area ([0-9.]+) um\^2 [0-9.]+% utilization\.$} $text]
      if {[string match "*Design has unrouted nets*" $text]} {
        fail "5_2_route.log: the flow found unrouted nets"
      } elseif {$areas eq ""} {
        fail "5_2_route.log has no result of the routed check"
      } else {
        figure "unrouted nets" 0 "" zero
        set routed_area [lindex $areas end]
      }
    }

    # Read the cells after the last timing repair, the diodes added in routing and the routed area
    if {[read_file 5_1_grt.json text]} {
      figure "cells after timing repair" [metric $text 5_1_grt.json globalroute__design__instance__count] "" none
      figure "cell area after timing repair" [metric $text 5_1_grt.json globalroute__design__instance__area] um2 none
    }
    if {[info exists route_metrics]} {
      figure "antenna diodes added in routing" [metric $route_metrics 5_2_route.json detailedroute__antenna_diodes_count] "" none
    }
    if {[info exists routed_area]} {
      figure "cell area after routing" $routed_area um2 none
    }

    # Report the worst slack over both corners after global routing, on estimated parasitics
    if {[read_file 5_1_grt.json text]} {
      figure "worst setup slack after global routing" [metric $text 5_1_grt.json globalroute__timing__setup__ws] ns none
      figure "worst hold slack after global routing" [metric $text 5_1_grt.json globalroute__timing__hold__ws] ns none
    }

    # Check the slack of each corner in the final report, on the parasitics of the routed wires
    if {[read_file 6_report.log text]
        && (![string match "*\\\[INFO RCX-0439\\\] Coupling Cap extraction*" $text]
            || [string match "*Falling back to global route-based estimates*" $text])} {
      fail "6_report.log: the final report did not extract the routed wires"
    }
    corner_timing 6_finish_corner_slack.rpt 6_report.json finish

    # Report the design-rule violations of the routed design against the Liberty limits
    if {[read_file 6_report.json text]} {
      figure "max-slew violations after routing" [metric $text 6_report.json finish__timing__drv__max_slew] "" none
      figure "max-capacitance violations after routing" [metric $text 6_report.json finish__timing__drv__max_cap] "" none
    }
  }
  default {
    fail "unknown stage \"$stage\", expected synth or route"
  }
}

if {$failures > 0} {
  say "$failures failures"
  exit 1
}
say [expr {$stage eq "route" ? "every figure read and within its bound" : "every figure read"}]
