# 575 MHz, in picoseconds as in the ASAP7 liberty
set clock_period 1739
set port_delay [expr {$clock_period * 0.25}]

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set_input_delay -clock clk -max $port_delay $data_inputs
set_input_delay -clock clk -min 0 $data_inputs
set_output_delay -clock clk -max $port_delay [all_outputs]
set_output_delay -clock clk -min 0 [all_outputs]

# fan-out limit for buffering in synthesis and repair
set_max_fanout 16 [current_design]
