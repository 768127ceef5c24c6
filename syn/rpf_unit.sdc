# 320 MHz target on ASAP7, times in picoseconds
set clk_period 3125
create_clock -name core_clk -period $clk_period [get_ports i_clk]
set_clock_uncertainty 60 [get_clocks core_clk]

# Port budgets as a share of the period
# The units meet registers or short lookups on the other side. A path from an input straight to
# an output inside the unit is left with the rest of the cycle, 30% less the uncertainty.
set io_share 0.35
set io_max [expr {$clk_period * $io_share}]
set io_min 20
set data_inputs [delete_from_list [all_inputs] [get_ports i_clk]]

set_input_delay -max $io_max -clock core_clk $data_inputs
set_input_delay -min $io_min -clock core_clk $data_inputs
set_output_delay -max $io_max -clock core_clk [all_outputs]
set_output_delay -min $io_min -clock core_clk [all_outputs]

set_load 2.0 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
