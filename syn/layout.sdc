# 320 MHz target on ASAP7 for the layout of a unit, times in picoseconds
set clk_period 3125
create_clock -name core_clk -period $clk_period [get_ports i_clk]

# Setup keeps the 60 ps of the synthesis constraints. Hold compares two edges of one launch, so
# the jitter in that figure does not apply, and 30 ps is left for skew the tree report misses.
set_clock_uncertainty -setup 60 [get_clocks core_clk]
set_clock_uncertainty -hold 30 [get_clocks core_clk]

# NEIGHBOURING REGISTERS
# The registers on the other side of each port hang on the same tree at the top, so the port
# delays are taken from the clock pin of one register of the unit. Once the tree is built that
# pin carries the unit's own insertion delay at each corner, and any leaf stands for the tree
# within its skew. The register is the first by name, so every run of a netlist picks the same.
set register_clocks {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  lappend register_clocks [get_full_name $pin]
}
set reference_clock [get_pins [lindex [lsort $register_clocks] 0]]

# PORT BUDGETS
# The same share of the period as in synthesis. The minimum stands for the clock-to-output of the
# neighbouring register at the fast corner.
set io_share 0.35
set io_max [expr {$clk_period * $io_share}]
set io_min 20
set data_inputs [delete_from_list [all_inputs] [get_ports i_clk]]

set_input_delay -max $io_max -clock core_clk -reference_pin $reference_clock $data_inputs
set_input_delay -min $io_min -clock core_clk -reference_pin $reference_clock $data_inputs
set_output_delay -max $io_max -clock core_clk -reference_pin $reference_clock [all_outputs]
set_output_delay -min $io_min -clock core_clk -reference_pin $reference_clock [all_outputs]

set_load 2.0 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
