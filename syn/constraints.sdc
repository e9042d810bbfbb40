# clock, in picoseconds
set clk_period 2604
create_clock -name clk -period $clk_period [get_ports clk]

# port budgets
# every neighbour (MACs, scanner, DRAM controller, register bus) launches
# and captures on clk from its own flops, with a third of the cycle outside
set input_max [expr {0.33 * $clk_period}]
set input_min 50
set output_max [expr {0.33 * $clk_period}]
set output_min -50

set inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max $input_max $inputs
set_input_delay -clock clk -min $input_min $inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 4 [all_outputs]
