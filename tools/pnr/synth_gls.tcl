# gatesyn tools/pnr/synth_gls.tcl N OUT_DIR
set size [lindex $argv 0]
set out [lindex $argv 1]
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
file mkdir $out

foreach group {AO INVBUF OA SIMPLE} {
  foreach file [glob $lib_dir/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*] {
    read_liberty $file
  }
}
read_liberty [glob $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib]
foreach macro {fakeram7_256x256 fakeram7_128x64 fakeram7_2048x39 fakeram7_256x32 fakeregfile_128x64 \
    fakeregfile_32x46} {
  read_liberty $lib_dir/$macro.lib
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

set files {}
set list [open rtl/mnt_top.f]
foreach line [split [read $list] "\n"] {
  if {[string match "rtl/*.v" $line]} {
    lappend files $line
  }
}
close $list
read_rtl -top mnt_top -include rtl/include -define MNT_MACROS=1 -parameter N=$size {*}$files

# the units keep the ports of the text, which the testbench probes
set_keep_hierarchy -ports mnt_cmd mnt_dma mnt_act mnt_wgt mnt_array mnt_rck mnt_acc mnt_out
set_design_rules -same_polarity
# equal registers stay apart, because the check logic relies on copies of its own
set_keep_registers
set_thread_count 4
read_sdc syn/mnt_top.sdc

synthesize
report_results > $out/results.rpt
report_cell_usage -flat > $out/cells.rpt
write_netlist $out/mnt_top.v
