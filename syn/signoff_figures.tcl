# Per-corner slack, unrouted nets and untimed ports of the final layout

set report [open $::env(REPORTS_DIR)/6_signoff.rpt w]

foreach corner $::env(CORNERS) {
  puts $report "corner $corner setup [worst_slack -max -corner $corner] hold [worst_slack -min -corner $corner]"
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

close $report

# ports without a delay, of which only rst_n is allowed
check_setup -verbose -no_input_delay -unconstrained_endpoints > $::env(REPORTS_DIR)/6_port_delays.rpt
