# Bushbaby home macro placement

# Every snoop-filter macro has its pins along its bottom edge. Ways 0 to 3 sit in a row along the
# top edge with their pins down (R0), and ways 4 to 7 in a row along the bottom edge with their
# pins up (MX), so the logic between the rows reaches every pin.
set die        [[ord::get_db_block] getDieArea]
set die_width  [ord::dbu_to_microns [$die xMax]]
set die_height [ord::dbu_to_microns [$die yMax]]
set edge_gap   50
set macro_gap  60
set halo       20
set width      685.49
set height     219.77

# Find a macro by a pattern of its instance name
proc macro_named {pattern} {
  set found {}
  foreach inst [[ord::get_db_block] getInsts] {
    if {[[$inst getMaster] isBlock] && [regexp $pattern [string map {\\ {}} [$inst getName]]]} {
      lappend found [$inst getName]
    }
  }
  if {[llength $found] != 1} {
    error "macro placement: [llength $found] macros match $pattern"
  }
  return [lindex $found 0]
}

# Place a macro by its lower left corner and keep standard cells a halo away from it
proc place_at {pattern x y orientation} {
  global halo
  set name [macro_named $pattern]
  place_macro -macro_name $name -location [list $x $y] -orientation $orientation
  set box [[[ord::get_db_block] findInst $name] getBBox]
  set region {}
  foreach corner {xMin yMin xMax yMax} sign {-1 -1 1 1} {
    lappend region [expr {[ord::dbu_to_microns [$box $corner]] + $sign * $halo}]
  }
  create_blockage -region $region
  puts "macro placement: $name at $x $y $orientation"
}

# Place the two rows, centred
set row_width [expr {4 * $width + 3 * $macro_gap}]
set x [expr {round(($die_width - $row_width) / 2)}]
for {set column 0} {$column < 4} {incr column} {
  place_at "^u_dir\\..*g_way\\\[$column\\\]\\." $x [expr {$die_height - $edge_gap - $height}] R0
  place_at "^u_dir\\..*g_way\\\[[expr {$column + 4}]\\\]\\." $x $edge_gap MX
  set x [expr {$x + $width + $macro_gap}]
}
