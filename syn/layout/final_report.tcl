# CORNER SLACK
# The flow reports the worst slack over all corners, so each corner is
# written here on its own.
set report [open $::env(REPORTS_DIR)/6_corners.rpt w]
foreach corner {WC BC} {
  puts $report "setup slack $corner [format %.1f [worst_slack -max -corner $corner]]"
  puts $report "hold slack $corner [format %.1f [worst_slack -min -corner $corner]]"
}

# RESET RECOVERY AND REMOVAL
# Only recovery and removal checks end at asynchronous pins, so the worst late
# and early paths to them give these figures. The setup and hold slacks above
# include them too. A unit without such pins writes no recovery or removal.
set async_pins [all_registers -async_pins]
puts $report "asynchronous pins [llength $async_pins]"
if {[llength $async_pins] > 0} {
  foreach corner {WC BC} {
    foreach {check delay} {recovery max removal min} {
      set paths [find_timing_paths -to $async_pins -path_delay $delay -corner $corner -group_path_count 1]
      if {[llength $paths] > 0} {
        puts $report "$check slack $corner [format %.1f [get_property [lindex $paths 0] slack]]"
      }
    }
  }
  report_checks -to $async_pins -path_delay max -corner WC > $::env(REPORTS_DIR)/6_recovery_WC.rpt
  report_checks -to $async_pins -path_delay min -corner BC > $::env(REPORTS_DIR)/6_removal_BC.rpt
}

# CELLS, AREA AND OPEN NETS
# Fill, tap and decap cells connect to no signal net and are not counted.
set block [ord::get_db_block]
set units_per_micron [$block getDbUnitsPerMicron]
set cells 0
set area 0.0
foreach inst [$block getInsts] {
  set logic 0
  foreach iterm [$inst getITerms] {
    set net [$iterm getNet]
    if {$net ne "NULL" && [$net getSigType] ni {POWER GROUND}} {
      set logic 1
      break
    }
  }
  if {$logic} {
    set master [$inst getMaster]
    incr cells
    set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $units_per_micron / $units_per_micron}]
  }
}
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "cells $cells"
puts $report "area [format %.1f $area]"
puts $report "unrouted nets $unrouted"
close $report
