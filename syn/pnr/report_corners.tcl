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

# endpoints that no constraint times, listed beside the report
proc unconstrained_endpoints {listing} {
  check_setup -verbose -unconstrained_endpoints > $listing
  set handle [open $listing]
  set lines [split [read $handle] "\n"]
  close $handle
  set count 0
  set names false
  foreach line $lines {
    if {[regexp {^Warning: There (is|are) ([0-9]+) unconstrained endpoints?\.$} $line -> verb found]} {
      incr count $found
      set names true
    } elseif {($names && [string match "  *" $line]) || [string trim $line] eq ""} {
      continue
    } else {
      error "unparsed line in [file tail $listing]: $line"
    }
  }
  return $count
}

set report [open $::env(REPORTS_DIR)/6_corners.rpt w]
puts $report "cells $cells"
puts $report [format "area %.1f" $area]
puts $report "unrouted $unrouted"

# four decimals, so that a small negative slack keeps its sign
foreach corner $::env(CORNERS) {
  puts $report [format "setup %s %.4f" $corner [worst_slack -max -corner $corner]]
  puts $report [format "hold %s %.4f" $corner [worst_slack -min -corner $corner]]
  puts $report [format "tns setup %s %.4f" $corner [total_negative_slack -max -corner $corner]]
  puts $report [format "tns hold %s %.4f" $corner [total_negative_slack -min -corner $corner]]
}

if {[catch {unconstrained_endpoints $::env(REPORTS_DIR)/6_unconstrained.txt} count]} {
  puts $report "unconstrained error [string map {"\n" " "} $count]"
} else {
  puts $report "unconstrained $count"
}

# supply nets, every shape joined to the grid
foreach net [$block getNets] {
  if {[$net getSigType] ni {POWER GROUND}} {
    continue
  }
  set name [$net getName]
  set faults $::env(REPORTS_DIR)/6_supply_$name.rpt
  file delete $faults
  if {[catch {check_power_grid -net $name -error_file $faults} message]} {
    puts $report "supply $name error [string map {"\n" " "} $message]"
  } elseif {[file exists $faults] && [file size $faults] > 0} {
    puts $report "supply $name error faults listed in [file tail $faults]"
  } else {
    puts $report "supply $name 0"
  }
}
close $report

# constraints as the final timing reads them, for the check of the clock, port delays and exceptions
write_sdc -no_timestamp $::env(REPORTS_DIR)/6_constraints.sdc
