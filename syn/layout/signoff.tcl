# Sign-off figures of the routed design, read by scripts/check_pnr.py. Sourced after the final report.

set report [open $::env(REPORTS_DIR)/6_signoff.rpt w]

# SLACK BY CORNER
# A unit has a scene for each of HTM_CORNERS, the whole block a corner for each of CORNERS
set corners [expr {[info exists ::env(HTM_CORNERS)] ? $::env(HTM_CORNERS) : $::env(CORNERS)}]
foreach corner $corners {
  puts $report "#### CORNER $corner"
  puts $report "setup_ws [worst_slack -max -corner $corner]"
  puts $report "setup_tns [total_negative_slack -max -corner $corner]"
  puts $report "hold_ws [worst_slack -min -corner $corner]"
  puts $report "hold_tns [total_negative_slack -min -corner $corner]"
}

# ROUTING
# A signal net with two or more pins and no wire is unrouted. Power nets are routed by the grid.
set routed 0
set unrouted {}
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    lappend unrouted [$net getName]
  } else {
    incr routed
  }
}
puts $report "#### ROUTING"
puts $report "routed_nets $routed"
puts $report "unrouted_nets [llength $unrouted]"
foreach name [lrange $unrouted 0 19] {
  puts $report "unrouted $name"
}

puts $report "#### END"
close $report
