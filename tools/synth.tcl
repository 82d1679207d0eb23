# Slow-corner synthesis script
# argv: TOP FILELIST SDC OUT_DIR THREADS UNITS

lassign $argv top filelist sdc out threads units
if {[info exists ::env(FLOW_HOME)]} {
  set platform $::env(FLOW_HOME)/platforms/asap7
} else {
  set platform /opt/orfs/flow/platforms/asap7
}
set lib_dir $platform/lib/NLDM
set root [file dirname [file dirname [file normalize [info script]]]]

# Read the RVT cells, then the macros
set libs {}
foreach cell_lib {SEQ_RVT_SS_nldm_220123.lib AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz
  OA_RVT_SS_nldm_211120.lib.gz SIMPLE_RVT_SS_nldm_211120.lib.gz} {
  lappend libs $lib_dir/asap7sc7p5t_$cell_lib
}
lappend libs $lib_dir/fakeram7_64x256.lib $lib_dir/fakeregfile_64x64.lib
read_liberty {*}$libs
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

set_thread_count $threads
set_design_rules -same_polarity
if {$units} {
  set_keep_hierarchy -all -across
}

# Read the file list, which holds only source paths
set files {}
set list [open $filelist]
foreach line [split [read $list] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
    continue
  }
  if {[string match "-*" $line] || [string match "+*" $line]} {
    close $list
    error "synth: $filelist holds an option, which this script does not pass on: $line"
  }
  lappend files $line
}
close $list
lappend files $platform/verilog/fakeram7_64x256.sv $root/rtl/models/fakeregfile_64x64.sv
read_rtl -top $top -blackbox fakeram7_64x256 -blackbox fakeregfile_64x64 {*}$files
read_sdc $sdc

synthesize

# Write the paths behind the clock figure, then the netlist
report_estimate -path_count 4 > $out/synth_estimate.txt
report_checks -path_count 40 -format end > $out/synth_checks.txt
report_checks -path_count 4 >> $out/synth_checks.txt
if {$units} {
  report_cell_usage > $out/$top.stat
}
write_netlist $out/$top.v
