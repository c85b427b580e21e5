# synthesis of mnt_top at one array size: gatesyn tools/synth.tcl N OUT_DIR
set size [lindex $argv 0]
set out [lindex $argv 1]
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib
file mkdir $out

# slow corner, regular threshold cells, then the macros
foreach group {AO INVBUF OA SIMPLE} {
  foreach file [glob $lib_dir/NLDM/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*] {
    read_liberty $file
  }
}
read_liberty [glob $lib_dir/NLDM/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib]
foreach macro {fakeram7_256x256 fakeram7_128x64 fakeram7_2048x39 fakeram7_256x32 fakeregfile_128x64 \
    fakeregfile_32x46} {
  read_liberty $lib_dir/NLDM/$macro.lib
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# design with the check modules kept apart so that their cells can be counted
set files {}
foreach line [split [read [open rtl/mnt_top.f]] "\n"] {
  if {[string match "rtl/*.v" $line]} {
    lappend files $line
  }
}
read_rtl -top mnt_top -include rtl/include -define MNT_MACROS=1 -parameter N=$size {*}$files
set_keep_hierarchy -all
set_register_policy keep
# equal registers stay apart, because the check logic relies on copies of its own
set_keep_registers
set_design_rules -same_polarity
set_thread_count 8
read_sdc syn/mnt_top.sdc

synthesize
report_results > $out/results.rpt
report_estimate -path_count 4 > $out/estimate.rpt
report_checks -path_count 20 > $out/paths.rpt
report_checks -path_count 200 -format end > $out/endpoints.rpt
report_cell_usage > $out/cells.rpt
report_cell_usage -flat > $out/cells_flat.rpt
write_netlist $out/mnt_top.v
