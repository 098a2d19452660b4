# Setup timing of one synthesized build

set build $::env(BUILD)
set out_dir $::env(SYNTH_OUT)
set path_limit 5000
source [file dirname [info script]]/asap7.tcl
source [file dirname [info script]]/timing.tcl

foreach lib [concat $std_libs $macro_libs] {
  read_liberty $lib
}
read_verilog $out_dir/cie_top.v
link_design cie_top
read_sdc [file dirname [info script]]/constraint.sdc

# time data pins only, because resets are unbuffered
set sta_recovery_removal_checks_enabled 0

report_setup "sta $build:" $path_limit
puts "sta $build: done"
