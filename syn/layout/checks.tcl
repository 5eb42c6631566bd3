# Layout checks

# Report the worst path of each corner, late and early
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    report_checks -path_delay $delay -scenes $corner -group_path_count 1 -format full_clock \
      -digits 1 > $::env(REPORTS_DIR)/6_worst_${delay}_${corner}.rpt
  }
}

# Count the signal nets that have no wire
set connected 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr connected
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
set channel [open $::env(REPORTS_DIR)/6_nets.rpt w]
puts $channel "connected nets $connected"
puts $channel "unrouted nets $unrouted"
close $channel

# List the endpoints without a constraint
check_setup -verbose -unconstrained_endpoints > $::env(REPORTS_DIR)/6_check_setup.rpt
