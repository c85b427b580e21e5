# netlist for fault simulation: gatesyn tools/faultsim_synth.tcl TOP N OUT_DIR [NAME=VALUE ...]
# N is - for a top without the parameter, such as one output lane
set top [lindex $argv 0]
set size [lindex $argv 1]
set out [lindex $argv 2]
set parameters {}
if {$size ne "-"} {
  lappend parameters -parameter N=$size
}
foreach assignment [lrange $argv 3 end] {
  lappend parameters -parameter $assignment
}
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib
file mkdir $out

# slow corner, regular threshold cells
foreach group {AO INVBUF OA SIMPLE} {
  foreach file [glob $lib_dir/NLDM/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*] {
    read_liberty $file
  }
}
read_liberty [glob $lib_dir/NLDM/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib]
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# the accumulator memories stay boxes, the fault simulator models them at their pins
set files {}
foreach line [split [read [open rtl/mnt_top.f]] "\n"] {
  if {[string match "rtl/*.v" $line]} {
    lappend files $line
  }
}
read_rtl -top $top -include rtl/include {*}$parameters -blackbox mnt_ram_1r1w {*}$files
set_keep_hierarchy -all
set_register_policy keep
# equal registers stay apart, because the check logic relies on copies of its own
set_keep_registers
set_design_rules -same_polarity
set_thread_count 4
read_sdc syn/mnt_top.sdc

synthesize
report_cell_usage > $out/${top}_cells.rpt
write_netlist -flat -paths -noattr $out/$top.v
write_netlist -noattr $out/${top}_hier.v
