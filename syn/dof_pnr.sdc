# 575 MHz, in picoseconds as in the ASAP7 liberty
set clock_period 1739

# The sending and the receiving unit each take half of the period, so a path
# that runs through logic in both fits in one period.
set input_max [expr {$clock_period * 0.5}]
set output_max [expr {$clock_period * 0.5}]

# The registers of a neighbouring unit hang on the same clock tree and launch
# one insertion delay after the clock pin (90 ps and more in the unit layouts).
set neighbour_insertion 100

# Every output must hold for 5 % of the period after the neighbour's late
# launch, and every input may count on it. A registered output first changes
# at about that time at BC (150 ps of insertion in dof_warp, plus the clock to
# output delay), so neither side needs many hold buffers.
set input_min [expr {$clock_period * 0.05}]

# Ports that are pins of dof_top face the system rather than a neighbour, so
# their maximum delays are those of the block itself in syn/dof.sdc. The system
# is held to the same minimum delays as a neighbouring unit.
set block_pins {paddr* psel penable pwrite pwdata* pstrb* pprot* pready prdata* pslverr
  s_axis_* m_axi_* irq_*}
set block_delay [expr {$clock_period * 0.25}]

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Inputs are launched and outputs are held against a virtual clock of the
# neighbour. It carries no uncertainty, because the receiving unit's input
# checks already charge the boundary path with that of clk.
create_clock -name clk_neighbour -period $clock_period
set_clock_latency -source $neighbour_insertion [get_clocks clk_neighbour]

# ports by side
set clock_port [get_ports clk]
set block_ports [get_ports -quiet $block_pins]
set block_inputs {}
set unit_inputs {}
foreach port [all_inputs] {
  if {$port eq $clock_port} {
    continue
  } elseif {$port in $block_ports} {
    lappend block_inputs $port
  } else {
    lappend unit_inputs $port
  }
}
set block_outputs {}
set unit_outputs {}
foreach port [all_outputs] {
  if {$port in $block_ports} {
    lappend block_outputs $port
  } else {
    lappend unit_outputs $port
  }
}

# maximum delays
if {[llength $unit_inputs] > 0} {
  set_input_delay -clock clk_neighbour -max $input_max $unit_inputs
}
if {[llength $unit_outputs] > 0} {
  set_output_delay -clock clk -max $output_max $unit_outputs
}
if {[llength $block_inputs] > 0} {
  set_input_delay -clock clk -max $block_delay $block_inputs
}
if {[llength $block_outputs] > 0} {
  set_output_delay -clock clk -max $block_delay $block_outputs
}

# minimum delays, the same on every side
set_input_delay -clock clk_neighbour -min $input_min -add_delay [concat $unit_inputs $block_inputs]

# An output must hold its value until the neighbour's late launch plus the
# minimum input delay, because the receiving side's hold checks assume it.
set_output_delay -clock clk_neighbour -min [expr {-$input_min}] -add_delay [all_outputs]

set_max_fanout 16 [current_design]
