# gatesyn tools/pnr/synth_unit.tcl TOP OUT_DIR NAME=VALUE..
set unit [lindex $argv 0]
set out [lindex $argv 1]
set parameters {}
foreach word [lrange $argv 2 end] {
  lappend parameters -parameter $word
}
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib
file mkdir $out

# slow corner cells, then the macros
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

set files {}
set list [open rtl/mnt_top.f]
foreach line [split [read $list] "\n"] {
  if {[string match "rtl/*.v" $line] && $line ne "rtl/top/mnt_top.v"} {
    lappend files $line
  }
}
close $list
read_rtl -top $unit -include rtl/include -define MNT_MACROS=1 {*}$parameters {*}$files
set_design_rules -same_polarity
# equal registers stay apart, because the check logic relies on copies of its own
set_keep_registers
set_thread_count 4

# the reset net is buffered only after placement, so synthesis times data paths alone
read_sdc syn/pnr/mnt_unit.sdc
set_false_path -from [get_ports rst_ni]

synthesize -stages $out/stages
report_results > $out/results.rpt
report_checks -path_count 10 > $out/paths.rpt
report_cell_usage -flat > $out/cells.rpt
write_netlist $out/$unit.v
