# Bushbaby-L1D timing and layout checks

set stage $::env(TIMING_STAGE)
set report_dir $::env(TIMING_REPORT_DIR)
set path_count 10
file mkdir $report_dir

proc say {text} {
  puts "timing: $text"
  flush stdout
}

# Load the design with both corners
define_corners slow fast
foreach corner {slow fast} {
  foreach lib $::env([string toupper $corner]_LIB_FILES) {
    read_liberty -corner $corner $lib
  }
}

if {$stage eq "synth"} {
  say "reading $::env(TIMING_NETLIST)"
  read_verilog $::env(TIMING_NETLIST)
  link_design $::env(TIMING_TOP)
  read_sdc $::env(TIMING_SDC)

  # Time the synchronized reset after placement only, because its net is unbuffered before it.
  set sta_recovery_removal_checks_enabled 0
  set reset_cells [get_cells -quiet u_reset_sync.*]
  if {[llength $reset_cells] > 0} {
    set_false_path -from $reset_cells
  }
  say "recovery, removal and reset synchronizer paths are left to the layout"
} else {
  say "reading $::env(TIMING_ODB)"
  read_db $::env(TIMING_ODB)
  read_sdc $::env(TIMING_SDC)
  set_propagated_clock [all_clocks]

  # Extract the routed parasitics
  define_process_corner -ext_model_index 0 X
  extract_parasitics -ext_model_file $::env(RCX_RULES)
  write_spef $report_dir/route.spef
  read_spef $report_dir/route.spef
}

# Count cells and area
set figures [dict create]
set cell_count 0
set macro_count 0
set area 0.0
foreach cell [get_cells *] {
  set lib_cell [get_property $cell liberty_cell]
  if {$lib_cell eq ""} {
    continue
  }
  incr cell_count
  set area [expr {$area + [get_property $lib_cell area]}]
  if {[string match RM_IHPSG13_* [get_name $lib_cell]]} {
    incr macro_count
  }
}
dict set figures cells $cell_count
dict set figures area [format %.1f $area]

# Collect worst slacks
foreach corner {slow fast} {
  dict set figures "setup_$corner" [format %.3f [sta::worst_slack -max -scene $corner]]
  dict set figures "hold_$corner" [format %.3f [sta::worst_slack -min -scene $corner]]
}

# Check routing
if {$stage eq "route"} {
  set unrouted 0
  foreach net [[ord::get_db_block] getNets] {
    if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
      continue
    }
    if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
      continue
    }
    if {[$net getWire] eq "NULL"} {
      incr unrouted
    }
  }
  dict set figures unrouted $unrouted

  set drc_report $::env(TIMING_DRC_REPORT)
  if {[file exists $drc_report]} {
    set handle [open $drc_report]
    dict set figures drc [regexp -all -line {^\s*violation type:} [read $handle]]
    close $handle
  } else {
    say "router DRC report $drc_report is missing"
  }
}

# Write the detailed path reports
foreach corner {slow fast} {
  report_checks -path_delay max -scenes $corner -group_path_count $path_count \
    -fields {slew cap fanout} -digits 3 > $report_dir/${stage}_setup_${corner}.rpt
  report_checks -path_delay min -scenes $corner -group_path_count $path_count \
    -digits 3 > $report_dir/${stage}_hold_${corner}.rpt
}

# Print the worst setup paths at the slow corner
say "worst $path_count setup paths at the slow corner (slack ns, start, end)"
set rows {}
foreach path_end [find_timing_paths -path_delay max -scenes slow -sort_by_slack \
    -group_path_count $path_count -endpoint_path_count 1] {
  lappend rows [list [get_property $path_end slack] \
    [get_full_name [get_property $path_end startpoint]] \
    [get_full_name [get_property $path_end endpoint]]]
}

# Sort across path groups, since each group returns its own worst paths
foreach row [lrange [lsort -real -index 0 $rows] 0 [expr {$path_count - 1}]] {
  lassign $row slack start end
  say [format "  %8.3f  %s -> %s" $slack $start $end]
}
say "path details are in $report_dir"

# Print each figure against its target
set targets {
  cells      {none  {cells, macros included}}
  area       {none  {um2, cell area from Liberty}}
  setup_slow {slack {ns setup slack, slow corner}}
  hold_slow  {slack {ns hold slack, slow corner}}
  setup_fast {slack {ns setup slack, fast corner}}
  hold_fast  {slack {ns hold slack, fast corner}}
  unrouted   {zero  {unrouted signal nets}}
  drc        {zero  {router DRC violations}}
}
set missing 0
set failed 0
dict for {name entry} $targets {
  lassign $entry rule label
  if {$stage eq "synth" && $name in {unrouted drc}} {
    continue
  }
  if {![dict exists $figures $name] || ![string is double -strict [dict get $figures $name]]} {
    say [format "%-11s missing or unparsed" $name]
    incr missing
    continue
  }
  set value [dict get $figures $name]
  switch $rule {
    none  { set verdict ""; set target "" }
    slack { set target ">= 0 at 12.5 ns"; set verdict [expr {$value >= 0 ? "met" : "VIOLATED"}] }
    zero  { set target "= 0"; set verdict [expr {$value == 0 ? "met" : "VIOLATED"}] }
  }
  if {$verdict eq "VIOLATED"} {
    incr failed
  }
  say [format "%-11s %12s  %-32s %-16s %s" $name $value $label $target $verdict]
}
say "$macro_count of the cells are SRAM macros"

if {$missing > 0} {
  say "FAIL: $missing figures missing"
  exit 1
}
if {$stage eq "route" && $failed > 0} {
  say "FAIL: $failed figures miss their target"
  exit 1
}
if {$failed > 0} {
  say "$failed figures miss their target"
}
say "done"
exit 0
