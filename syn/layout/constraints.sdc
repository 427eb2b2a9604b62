# CLOCK
set clock_period 2083
create_clock -name clk -period $clock_period [get_ports clk]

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

set_input_delay -clock clk -max $input_max $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# EXCEPTIONS
# A unit's rst_n comes from the block's reset synchronizer, so its release is
# timed like any other input once the layout has buffered it. Until then the
# recovery checks are cut, as in the full synthesis.
if {[info exists before_placement] && $before_placement} {
  set_false_path -to [all_registers -async_pins]
}
