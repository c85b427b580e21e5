# figures of the routed unit that the final report leaves out, one per line
set block [ord::get_db_block]

set cells 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getType] in {CORE BLOCK}} {
    incr cells
    set area [expr {$area + [$master getWidth] * [$master getHeight]}]
  }
}
set dbu [$block getDbUnitsPerMicron]
set area [expr {$area / ($dbu * $dbu)}]

# a net with two or more pins and no wire is unrouted
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] ni {SIGNAL CLOCK RESET}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}

set report [open $::env(REPORTS_DIR)/6_corners.rpt w]
puts $report "cells $cells"
puts $report [format "area %.1f" $area]
puts $report "unrouted $unrouted"
foreach corner $::env(CORNERS) {
  puts $report [format "setup %s %.1f" $corner [worst_slack -max -corner $corner]]
  puts $report [format "hold %s %.1f" $corner [worst_slack -min -corner $corner]]
}
close $report

# constraints as the final timing reads them, for the check of port delays and exceptions
write_sdc -no_timestamp $::env(REPORTS_DIR)/6_constraints.sdc
