set top $env(SYNTH_TOP)
set out $env(SYNTH_OUT)

# LIBRARIES
# Standard cells come first, because the first library sets the time unit.
set_thread_count $env(SYNTH_THREADS)
read_liberty $env(SYNTH_LIBS)
read_liberty $env(SYNTH_MACRO_LIBS)
set_dont_use $env(SYNTH_DONT_USE)

# DESIGN
# Every module is kept so area can be counted per unit, and logic is still
# optimised across the borders, so timing is close to that of a flat build.
set_design_rules -same_polarity
set_keep_hierarchy -all -across
read_rtl -top $top {*}$env(SYNTH_FILES)
link_design $top

set before_placement 1
read_sdc $env(SYNTH_SDC)
set reset_stage_count [llength [get_cells -quiet */u_reset_stage]]

synthesize
write_netlist $out/$top.v

# FULL REPORTS
report_results > $out/results.rpt
report_checks -group_path_count 10 > $out/paths.rpt
report_checks -group_path_count 10 -format end > $out/worst_endpoints.rpt
report_checks -slack_max 0 -group_path_count 1000000 -format end > $out/failing_endpoints.rpt
report_cell_usage > $out/cells.rpt
report_estimate -path_count 4 > $out/estimate.rpt

# RESET RELEASE
# Recovery from the second synchronizer flop to the reset stage of every
# unit, which the summary compares with the stages of the source. The paths
# behind the stages are cut before placement.
set release_start [get_cells -quiet u_reset_sync/stage_second_q*]
set release_report $out/reset_release.rpt
if {[llength $release_start] == 1} {
  report_checks -from $release_start -to [all_registers -async_pins] -group_path_count 1000000 -format end > $release_report
  report_checks -from $release_start -to [all_registers -async_pins] > $out/reset_release_path.rpt
} else {
  set channel [open $release_report w]
  close $channel
}

proc read_lines {file} {
  set channel [open $file]
  set lines [split [read $channel] "\n"]
  close $channel
  return $lines
}

# Endpoint lines read "Endpoint PIN, slack S, from START".
proc endpoints {file} {
  set result {}
  foreach line [read_lines $file] {
    if {[regexp {^Endpoint (\S+), slack (\S+), from (\S+)} $line -> end slack start]} {
      lappend result [list $slack $start $end]
    }
  }
  return $result
}

# Instances of a generate loop count as one unit (g_slice[*].u_slice_port).
proc unit_of {name} {
  set slash [string first / $name]
  if {$slash < 0} {
    return "(top level)"
  }
  regsub -all {\[[0-9]+\]} [string range $name 0 [expr {$slash - 1}]] {[*]} unit
  return $unit
}

# CELLS AND AREA PER UNIT
array set unit_cells {}
array set unit_area {}
array set unit_instances {}
foreach cell [get_cells *] {
  set name [get_full_name $cell]
  set unit [unit_of $name]
  if {![info exists unit_cells($unit)]} {
    set unit_cells($unit) 0
    set unit_area($unit) 0.0
  }
  incr unit_cells($unit)
  set unit_area($unit) [expr {$unit_area($unit) + [get_property $cell area]}]
  set slash [string first / $name]
  if {$slash > 0} {
    set unit_instances($unit,[string range $name 0 [expr {$slash - 1}]]) 1
  }
}

# WORST PATH PER UNIT
# One full path into each instance, in units/<instance>.rpt.
array set unit_slack {}
file mkdir $out/units
foreach key [array names unit_instances] {
  lassign [split $key ,] unit instance
  set report $out/units/$instance.rpt
  report_checks -to $instance/* -group_path_count 1 > $report
  foreach line [read_lines $report] {
    if {[regexp {^Endpoint \S+, slack (\S+)} $line -> slack]} {
      if {![info exists unit_slack($unit)] || $slack < $unit_slack($unit)} {
        set unit_slack($unit) $slack
      }
    }
  }
}

array set unit_failing {}
set failing [endpoints $out/failing_endpoints.rpt]
foreach path $failing {
  set unit [unit_of [lindex $path 2]]
  if {![info exists unit_failing($unit)]} {
    set unit_failing($unit) 0
  }
  incr unit_failing($unit)
}

set release [endpoints $release_report]

# SUMMARY
set worst [worst_slack]
set summary [open $out/summary.txt w]
puts $summary "top                   $top"
puts $summary "clock period          [format %.0f [lindex [get_property [get_clocks clk] period] 0]] ps, slow corner"
puts $summary "worst setup slack     [format %.1f $worst] ps"
puts $summary "total negative slack  [format %.1f [total_negative_slack]] ps"
puts $summary "failing endpoints     [llength $failing]"
if {[llength $release] > 0} {
  set release_worst [lindex [lsort -real -index 0 $release] 0 0]
  puts $summary "reset release recovery [format %.1f $release_worst] ps over [llength $release] of $reset_stage_count reset stages"
}
puts $summary ""
puts $summary [format "%-32s %9s %12s %15s %9s" unit cells "area (um2)" "worst slack" failing]
set total_cells 0
set total_area 0.0
foreach unit [lsort [array names unit_cells]] {
  set slack "-"
  if {[info exists unit_slack($unit)]} {
    set slack [format %.1f $unit_slack($unit)]
  }
  set failed 0
  if {[info exists unit_failing($unit)]} {
    set failed $unit_failing($unit)
  }
  puts $summary [format "%-32s %9d %12.1f %15s %9d" $unit $unit_cells($unit) $unit_area($unit) $slack $failed]
  incr total_cells $unit_cells($unit)
  set total_area [expr {$total_area + $unit_area($unit)}]
}
puts $summary [format "%-32s %9d %12.1f" total $total_cells $total_area]
puts $summary ""
puts $summary "Ten worst endpoints (slack in ps, startpoint, endpoint)"
foreach path [endpoints $out/worst_endpoints.rpt] {
  lassign $path slack start end
  puts $summary [format "%10.1f  %s  ->  %s" $slack $start $end]
}
close $summary
