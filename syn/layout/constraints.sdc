# CLOCK
set clock_period 2083
create_clock -name clk -period $clock_period [get_ports clk]

# Port delays refer to a virtual copy of the clock. The router gives it the
# arrival of the unit's own tree, because the neighbours on the far side of
# every port sit on the same tree in the block. Against the ideal clock, the
# 470 ps tree of the classify path made every input a hold violation, and the
# hold buffers then broke setup.
create_clock -name clk_ports -period $clock_period

# PORT BUDGETS
# Every unit is laid out as its own top with the block's port budgets, so a
# unit keeps 40% of the period for paths that pass straight through it.
# Paths between units are timed whole by the full synthesis.
set input_max [expr {0.30 * $clock_period}]
set input_min 40
set output_max [expr {0.30 * $clock_period}]
set output_min 0

set clock_ports [get_ports clk]
set data_inputs [delete_from_list [all_inputs] $clock_ports]

# A unit's rst_n reaches only its reset stage flop, so it takes the same
# delays as every other input. Recovery at that flop is timed from the maximum
# and removal from the minimum.
set_input_delay -clock clk_ports -max $input_max $data_inputs
set_input_delay -clock clk_ports -min $input_min $data_inputs

set_output_delay -clock clk_ports -max $output_max [all_outputs]
set_output_delay -clock clk_ports -min $output_min [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# EXCEPTIONS
# Before placement the reset stage drives the reset pin of every flop in the
# unit as one net, which synthesis leaves unbuffered for the layout, so the
# recovery checks from that flop are cut in the unit synthesis. The layout
# buffers the net and times these paths at both corners.
if {[info exists before_placement] && $before_placement} {
  set reset_stages [get_cells -quiet u_reset_stage.release_q*]
  if {[llength $reset_stages] > 0} {
    set_false_path -from $reset_stages -to [all_registers -async_pins]
  }
}
