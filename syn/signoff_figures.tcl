# Sign-off figures of the final layout, for pnr_report.py

set report [open $::env(REPORTS_DIR)/6_signoff.rpt w]

foreach corner $::env(CORNERS) {
  puts $report "corner $corner setup [worst_slack -max -corner $corner] hold [worst_slack -min -corner $corner]"
}

foreach clock [all_clocks] {
  puts $report "clock [get_name $clock] period [get_property $clock period]"
}

# a signal net with two or more pins and no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND} || [$net isSpecial]} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "unrouted nets $unrouted"

# standard cells per unit
# A flattened name starts with its unit's instance name and a dot. Synthesis
# gives most combinational cells a bare number for a name (_123_), so they
# count outside the units with the cells that the layout added. Fill and
# macros are left out, as in the flow's own cell count.
set cells [dict create "" 0]
set counted [dict create]
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {![dict exists $counted $master]} {
    dict set counted $master [expr {![$master isBlock] && ![$master isFiller]}]
  }
  if {![dict get $counted $master]} {
    continue
  }
  set name [$inst getName]
  dict incr cells [string range $name 0 [string first . $name]-1]
}
dict for {unit count} $cells {
  if {$unit eq ""} {
    puts $report "cells outside units $count"
  } else {
    puts $report "cells in $unit $count"
  }
}

close $report

# inputs without a delay and unconstrained endpoints, of which there are none
check_setup -verbose -no_input_delay -unconstrained_endpoints > $::env(REPORTS_DIR)/6_port_delays.rpt
