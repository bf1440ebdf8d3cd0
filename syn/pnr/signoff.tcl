set report [open $::env(REPORTS_DIR)/dof_signoff.rpt w]

# slack at each corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup -max hold -min} {
    set wns [worst_slack $delay -corner $corner]
    set tns [total_negative_slack $delay -corner $corner]
    puts $report [format "slack %s %s wns %.1f tns %.1f" $corner $check $wns $tns]
  }
}

# ports without both delays, untimed end points and other gaps, one finding
# a line with its pins indented below it
set constraints $::env(REPORTS_DIR)/dof_constraints.rpt
check_setup -verbose > $constraints
set findings 0
set input [open $constraints]
while {[gets $input line] >= 0} {
  if {[string trim $line] ne "" && ![string is space [string index $line 0]]} {
    incr findings
  }
}
close $input
puts $report "constraints findings $findings"

# signal nets without wires
set signal_nets 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
    puts $report "unrouted_net [$net getName]"
  }
}
puts $report "nets signal $signal_nets unrouted $unrouted"

# opens and dead ends of the routed metal, by a check that the flow names
puts $report "wiring faults [source $::env(DOF_WIRING_CHECK)]"

# instance counts
set cells 0
set macros 0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {![$master isFiller] && [$master getType] ne "CORE_WELLTAP"} {
    incr cells
  }
}
puts $report "instances cells $cells macros $macros"
close $report
