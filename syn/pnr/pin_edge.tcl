# the register files leave M4 open for 0.1 um at their pin edge, beside M4 supply rails that are
# wide metal, and the router drops vias onto the pins there that it cannot then clear. The strip
# beside the pins is therefore blocked on M4 in the cell, as the cell's own M1 to M3 blockages
# do, so that every pin is reached along M4 from outside the macro.
set m4 [[ord::get_db_tech] findLayer M4]
set dbu [[ord::get_db_block] getDefUnits]
set pin_edge [expr {round(0.024 * $dbu)}]
set strip_end [expr {round(0.100 * $dbu)}]

foreach name {fakeregfile_128x64 fakeregfile_32x46} {
  set master [[ord::get_db] findMaster $name]
  if {$master eq "NULL"} {
    continue
  }
  odb::dbBox_create $master $m4 $pin_edge 0 $strip_end [$master getHeight]
  puts "$name: M4 blocked from $pin_edge to $strip_end at the pin edge"
}
