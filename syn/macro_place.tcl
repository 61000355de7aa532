# Bushbaby-L1D macro placement

# Every macro has its pins along its bottom edge, and each is turned so that its pins face the logic
# and no other macro. The four tags sit back to back in pairs at the centre of the die, because
# their read data decides the hit of the same cycle for the whole block. The data banks and the
# duplicate tags sit in a row along the top edge with their pins down (R0) and in a row along the
# bottom edge with their pins up (MX), and the fill buffer halves sit back to back at the left edge.
set die        [[ord::get_db_block] getDieArea]
set die_width  [ord::dbu_to_microns [$die xMax]]
set die_height [ord::dbu_to_microns [$die yMax]]
set edge_gap   50
set macro_gap  60
set pair_gap   10
set halo       20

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

# Place a pair back to back, the lower one with its pins down and the upper one with its pins up
proc place_pair {lower upper x middle height} {
  global pair_gap
  place_at $lower $x [expr {$middle - $pair_gap / 2.0 - $height}] R0
  place_at $upper $x [expr {$middle + $pair_gap / 2.0}] MX
}

# Place the rows, left to right: instance pattern, top way, bottom way, width, height
set slots {
  u_snoop_ctrl\..*g_way  0 2 416.64 118.78
  u_arrays\..*g_bank     0 2 784.48 336.46
  u_arrays\..*g_bank     1 3 784.48 336.46
  u_snoop_ctrl\..*g_way  1 3 416.64 118.78
}
set row_width [expr {3 * $macro_gap}]
foreach {pattern top_way bottom_way width height} $slots {
  set row_width [expr {$row_width + $width}]
}
set x [expr {($die_width - $row_width) / 2}]
foreach {pattern top_way bottom_way width height} $slots {
  place_at "^$pattern\\\[$top_way\\\]\\." $x [expr {$die_height - $edge_gap - $height}] R0
  place_at "^$pattern\\\[$bottom_way\\\]\\." $x $edge_gap MX
  set x [expr {$x + $width + $macro_gap}]
}

# Place the tags in two pairs at the centre
set tag_width 416.64
set x [expr {($die_width - $macro_gap) / 2 - $tag_width}]
place_pair {^u_arrays\..*g_tag\[2\]\.} {^u_arrays\..*g_tag\[0\]\.} $x [expr {$die_height / 2}] 118.78
set x [expr {($die_width + $macro_gap) / 2}]
place_pair {^u_arrays\..*g_tag\[3\]\.} {^u_arrays\..*g_tag\[1\]\.} $x [expr {$die_height / 2}] 118.78

# Place the fill buffer halves at the middle of the left edge
place_pair {^u_mshr_file\..*g_half\[1\]\.} {^u_mshr_file\..*g_half\[0\]\.} $edge_gap [expr {$die_height / 2}] 74.87
