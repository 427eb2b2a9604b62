set top $env(SYNTH_TOP)
set out $env(SYNTH_OUT)

# LIBRARIES
set_thread_count $env(SYNTH_THREADS)
read_liberty $env(SYNTH_LIBS)
read_liberty $env(SYNTH_MACRO_LIBS)
set_dont_use $env(SYNTH_DONT_USE)

# DESIGN
# The unit is built flat for layout. Parameter overrides give the reduced
# sizes, and the same words must reach the equivalence reference.
set_design_rules -same_polarity
foreach parameter $env(SYNTH_PARAMETERS) {
  read_rtl -parameter $parameter
}
read_rtl -top $top {*}$env(SYNTH_FILES)
link_design $top

set before_placement 1
read_sdc $env(SYNTH_SDC)

# The stages folder guides the equivalence checker and leaves the netlist as it is.
synthesize -stages $out/stages
write_netlist -flat $out/$top.v

# REPORTS
report_cell_usage -flat > $out/cells.rpt
report_design_area > $out/area.rpt
report_checks -group_path_count 10 > $out/paths.rpt
report_worst_slack -max > $out/slack.rpt
