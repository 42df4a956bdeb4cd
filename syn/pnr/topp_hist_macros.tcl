# HISTOGRAM REGISTER FILES
# The sixteen register files stand in four columns of four, two pairs back to
# back, so that every pin edge faces a wide channel of cells: the two outer
# columns face the core's left and right quarters and the two inner ones the
# middle half. Columns hold lanes 0 to 3, 4 to 7, 8 to 11 and 12 to 15 from the
# left. With the macro placer's own arrangements the router left up to 1,900
# violations at the pin edges of a few files.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_left [expr {[$core xMin] / double($dbu)}]
set core_bottom [expr {[$core yMin] / double($dbu)}]
set core_width [expr {[$core dx] / double($dbu)}]
set core_height [expr {[$core dy] / double($dbu)}]

# Pins lie on the horizontal M4 tracks only when a macro's lower edge does.
set track_pitch 0.048

set macros {}
foreach inst [find_macros] {
  set name [$inst getName]
  if {![regexp {g_lane\\?\[(\d+)} $name -> lane]} {
    error "register file outside a histogram lane: $name"
  }
  lappend macros [list $lane $inst]
}
if {[llength $macros] != 16} {
  error "expected 16 register files, found [llength $macros]"
}

set master [[lindex $macros 0 1] getMaster]
set macro_width [expr {[$master getWidth] / double($dbu)}]
set macro_height [expr {[$master getHeight] / double($dbu)}]
set gap [expr {($core_height - 4 * $macro_height) / 5.0}]
if {$gap < 0} {
  error "the core is too short for four register files in a column"
}

# Pins sit on the left edge at R0 and on the right edge at MY.
# Each pair meets at a centre on the database grid, so that the two files
# abut exactly. A centre off the grid rounded the two edges apart by 1 nm,
# which left metal-spacing violations between the pair.
set pair_centres {}
foreach share {0.25 0.75} {
  lappend pair_centres [expr {round(($core_left + $share * $core_width) * $dbu) / double($dbu)}]
}
foreach entry [lsort -integer -index 0 $macros] {
  lassign $entry lane inst
  set column [expr {$lane / 4}]
  set row [expr {$lane % 4}]
  set centre [lindex $pair_centres [expr {$column / 2}]]
  if {$column % 2 == 0} {
    set x [expr {$centre - $macro_width}]
    set orientation R0
  } else {
    set x $centre
    set orientation MY
  }
  set y [expr {$core_bottom + $gap + $row * ($macro_height + $gap)}]
  set y [expr {round($y / $track_pitch) * $track_pitch}]
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation $orientation
  $inst setPlacementStatus FIRM
}
