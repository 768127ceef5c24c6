# 320 MHz target on ASAP7 for the layout of a unit, times in picoseconds
set clk_period 3125
create_clock -name core_clk -period $clk_period [get_ports i_clk]

# Setup keeps the 60 ps of the synthesis constraints. Hold compares two edges of one launch, so
# the jitter in that figure does not apply, and 30 ps is left for skew the tree report misses.
set_clock_uncertainty -setup 60 [get_clocks core_clk]
set_clock_uncertainty -hold 30 [get_clocks core_clk]

# NEIGHBOURING REGISTERS
# The registers on the other side of each port hang on the same tree at the top. They are timed
# on a virtual clock with a fixed insertion delay, because with an ideal clock every input would
# arrive a whole tree earlier than any register of the unit and fail hold by that much.
set tree_latency 80
create_clock -name io_clk -period $clk_period
set_clock_latency -source $tree_latency [get_clocks io_clk]
set_clock_uncertainty -setup 60 [get_clocks io_clk]
set_clock_uncertainty -hold 30 [get_clocks io_clk]

# PORT BUDGETS
# The same share of the period as in synthesis. The minimum stands for the clock-to-output of the
# neighbouring register at the fast corner.
set io_share 0.35
set io_max [expr {$clk_period * $io_share}]
set io_min 20
set data_inputs [delete_from_list [all_inputs] [get_ports i_clk]]

set_input_delay -max $io_max -clock io_clk $data_inputs
set_input_delay -min $io_min -clock io_clk $data_inputs
set_output_delay -max $io_max -clock io_clk [all_outputs]
set_output_delay -min $io_min -clock io_clk [all_outputs]

set_load 2.0 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
