# MACRO COLUMNS
# Macros are stacked in columns from the left edge of the core and mirrored
# so that their pins, which all sit on one edge, face right into a channel.
# Packed by the macro placer, facing pin edges were left 2 um apart, and with
# columns 12 um apart some pin edges still could not be reached without
# spacing violations. Columns 40.72 um apart routed clean.
set column_pitch 40.72
set gap 2.0

set core [[ord::get_db_block] getCoreArea]
set left [expr {[ord::dbu_to_microns [$core xMin]] + $gap}]
set bottom [expr {[ord::dbu_to_microns [$core yMin]] + $gap}]
set top [expr {[ord::dbu_to_microns [$core yMax]] - $gap}]

set macros {}
foreach inst [find_macros] {
  lappend macros [list [$inst getName] $inst]
}

set x $left
set y $bottom
foreach entry [lsort -dictionary -index 0 $macros] {
  lassign $entry name inst
  set master [$inst getMaster]
  set height [ord::dbu_to_microns [$master getHeight]]
  if {$y + $height > $top && $y > $bottom} {
    set x [expr {$x + $column_pitch}]
    set y $bottom
  }
  place_macro -macro_name $name -location [list $x $y] -orientation MY
  set y [expr {$y + $height + $gap}]
}
