# CLOCK
# ASAP7 Liberty times are in picoseconds. 2083 ps is 480 MHz.
set clock_period 2083
create_clock -name clk -period $clock_period [get_ports clk]

# PORT BUDGETS
# The block sits between registered SoC interfaces. Each side gets 30% of the
# period, which leaves 40% for the read data and ready paths that pass
# straight through the block.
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

# DESIGN RULES
# The key bits of the C1 line reach about 200 compare inputs of the TCAM and
# the scope match. Without a fan-out limit synthesis drove them through chains
# of the smallest inverters, so every net is held to 16 loads. With 24 the
# APB write data reached the tag-table macros 146 ps late.
set_max_fanout 16 [current_design]

# EXCEPTIONS
# rst_n is asserted asynchronously and only reaches the two flops of the reset
# synchronizer, which resolve its release, so no path from it is timed.
set_false_path -from [get_ports -quiet rst_n]

# RESET STAGES
# Every unit takes its reset from a stage flop of its own, which the
# synchronizer clears. Before placement each stage drives the reset pin of
# every flop in its unit as one unbuffered net, so the recovery checks from
# the stages are cut here. The layout of each unit buffers that net and times
# these paths at both corners. Synthesis sets before_placement.
#
# The release from the synchronizer to the stages stays timed. Synthesis
# leaves asynchronous reset nets to layout, so this figure is for one
# unbuffered net to all 28 stages, with its wire estimated from the fan-out
# and not from the distance across the block.
if {[info exists before_placement] && $before_placement} {
  set_false_path -from [get_cells */u_reset_stage/release_q*] -to [all_registers -async_pins]
}
