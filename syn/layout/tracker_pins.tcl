# EGRESS PINS
# The write tracker's pick index addresses the payload RAMs in the macro
# column at the left edge and leaves on the data buffer read index, and the
# slice and memory readies feed the pick. All of these pins are kept on the
# left edge, because pins placed freely put the readies on the far edge and
# the path from a ready to the read index crossed the die. They go above
# the macro column, because pins beside it crowded the tracks that lead
# around it.
set egress_pins {}
foreach pattern {sp_trk_ready* mm_trk_ready trk_dbuf_read_valid_c6 trk_dbuf_read_index_c6*
  trk_sp_pick_valid_c7* trk_mm_pick_valid_c7 trk_all_pick_c7*} {
  foreach port [get_ports $pattern] {
    lappend egress_pins [get_full_name $port]
  }
}

set block [ord::get_db_block]
set column_top [[$block getCoreArea] yMin]
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    set column_top [expr {max($column_top, [[$inst getBBox] yMax])}]
  }
}
set begin [expr {[ord::dbu_to_microns $column_top] + 5.0}]
set end [ord::dbu_to_microns [[$block getDieArea] yMax]]
set_io_pin_constraint -region left:$begin-$end -pin_names $egress_pins
