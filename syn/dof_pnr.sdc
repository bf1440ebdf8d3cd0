# 575 MHz, in picoseconds as in the ASAP7 liberty
set clock_period 1739
set input_max [expr {$clock_period * 0.25}]
set input_min [expr {$clock_period * 0.05}]
set output_max [expr {$clock_period * 0.25}]
set output_min [expr {$clock_period * 0.05}]
set neighbour_insertion 100

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# minimum input delays count from a neighbour on the same clock tree, whose launch comes one insertion delay late
create_clock -name clk_neighbour -period $clock_period
set_clock_uncertainty 50 [get_clocks clk_neighbour]
set_clock_latency -source $neighbour_insertion [get_clocks clk_neighbour]

# port budgets
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set_input_delay -clock clk -max $input_max $data_inputs
set_input_delay -clock clk_neighbour -min $input_min -add_delay $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

set_max_fanout 16 [current_design]
