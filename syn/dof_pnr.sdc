# 575 MHz, in picoseconds as in the ASAP7 liberty
set clock_period 1739

# The sending and the receiving unit each take half of the period, so a path
# that runs through logic in both fits in one period.
set input_max [expr {$clock_period * 0.5}]
set output_max [expr {$clock_period * 0.5}]

# A register of the neighbour may drive the port directly, so an input may
# change as soon as that register launches.
set input_min 0

# The registers of a neighbouring unit hang on the same clock tree and launch
# one insertion delay after the clock pin (90 to 170 ps in the unit runs).
set neighbour_insertion 100

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Inputs are launched and outputs are held against a virtual clock of the
# neighbour. It carries no uncertainty, because the receiving unit's input
# checks already charge the boundary path with that of clk.
create_clock -name clk_neighbour -period $clock_period
set_clock_latency -source $neighbour_insertion [get_clocks clk_neighbour]

# port budgets
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set_input_delay -clock clk_neighbour -max $input_max $data_inputs
set_input_delay -clock clk_neighbour -min $input_min $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]

# An output must hold its value until the neighbour's late launch plus the
# minimum input delay, because the receiving unit's hold checks assume it.
set_output_delay -clock clk_neighbour -min [expr {-$input_min}] -add_delay [all_outputs]

set_max_fanout 16 [current_design]
