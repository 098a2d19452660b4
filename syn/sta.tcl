# Setup timing of one synthesized build

set build $::env(BUILD)
set out_dir $::env(SYNTH_OUT)
set top cie_top
set sdc [file dirname [info script]]/constraint.sdc
if {[info exists ::env(UNIT_TOP)]} {
  set top $::env(UNIT_TOP)
  set sdc $::env(UNIT_SDC)
}
set path_limit 5000
source [file dirname [info script]]/asap7.tcl
source [file dirname [info script]]/timing.tcl

foreach lib [concat $std_libs $macro_libs] {
  read_liberty $lib
}
read_verilog $out_dir/$top.v
link_design $top
read_sdc $sdc

# time data pins only, because resets are unbuffered
set sta_recovery_removal_checks_enabled 0
group_reset "sta $build:" $top

report_setup "sta $build:" $path_limit
report_group "sta $build:" $path_limit reset_fanout reset
report_group "sta $build:" $path_limit core_clock other
if {$top ne "cie_top"} {
  report_internal "sta-internal $build:" $path_limit
}
puts "sta $build: done"
