# Bushbaby snoop filter macro placement

# The snoop filter laid out alone has its eight macros in four rows of two. Each macro has its pins
# along its bottom edge, so the rows face each other in pairs across two channels of logic: ways 0
# and 1 at the top with their pins down (R0) over ways 2 and 3 with their pins up (MX), and ways 4
# and 5 (R0) over ways 6 and 7 (MX) at the bottom. The backs of ways 2 and 3 meet those of 4 and 5.
set die        [[ord::get_db_block] getDieArea]
set die_width  [ord::dbu_to_microns [$die xMax]]
set die_height [ord::dbu_to_microns [$die yMax]]
set edge_gap   50
set macro_gap  60
set back_gap   40
set halo       20
set width      685.49
set height     219.77

# Find a macro by its way
proc way_macro {way} {
  set found {}
  foreach inst [[ord::get_db_block] getInsts] {
    if {[[$inst getMaster] isBlock] &&
        [regexp "^g_way\\\[$way\\\]\\." [string map {\\ {}} [$inst getName]]]} {
      lappend found [$inst getName]
    }
  }
  if {[llength $found] != 1} {
    error "macro placement: [llength $found] macros for way $way"
  }
  return [lindex $found 0]
}

# Place a macro by its lower left corner and keep standard cells a halo away from it
# The halo is blocked as four strips, because the macro placer of the flow counts a blockage over a
# macro as area lost twice and then finds no room for the cells.
proc place_way {way x y orientation} {
  global halo
  set name [way_macro $way]
  place_macro -macro_name $name -location [list $x $y] -orientation $orientation
  set box [[[ord::get_db_block] findInst $name] getBBox]
  lassign [lmap corner {xMin yMin xMax yMax} {ord::dbu_to_microns [$box $corner]}] x0 y0 x1 y1
  create_blockage -region [list [expr {$x0 - $halo}] [expr {$y0 - $halo}] [expr {$x1 + $halo}] $y0]
  create_blockage -region [list [expr {$x0 - $halo}] $y1 [expr {$x1 + $halo}] [expr {$y1 + $halo}]]
  create_blockage -region [list [expr {$x0 - $halo}] $y0 $x0 $y1]
  create_blockage -region [list $x1 $y0 [expr {$x1 + $halo}] $y1]
  puts "macro placement: $name at $x $y $orientation"
}

# Place the four rows, centred across the die and the back-to-back pair centred along it
set x0   [expr {round(($die_width - 2 * $width - $macro_gap) / 2)}]
set x1   [expr {$x0 + round($width) + $macro_gap}]
set mid  [expr {round($die_height / 2)}]
set rows [list \
  [list 0 1 [expr {$die_height - $edge_gap - $height}] R0] \
  [list 2 3 [expr {$mid + $back_gap / 2}] MX] \
  [list 4 5 [expr {$mid - $back_gap / 2 - $height}] R0] \
  [list 6 7 $edge_gap MX]]
foreach row $rows {
  lassign $row left right y orientation
  place_way $left $x0 $y $orientation
  place_way $right $x1 $y $orientation
}
