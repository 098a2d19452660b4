# Fanout, slew and capacitance repair of one synthesized build, then its setup timing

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

# read the technology, cells and macros
read_lef $platform_dir/lef/asap7_tech_1x_201209.lef
read_lef $platform_dir/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach macro $macros {
  read_lef $platform_dir/lef/$macro.lef
}
foreach lib [concat $std_libs $macro_libs] {
  read_liberty $lib
}
read_verilog $out_dir/$top.v
link_design $top
read_sdc $sdc
source $platform_dir/setRC.tcl

# The resizer needs rows to place the buffers it adds. Cells stay unplaced,
# so no wire load is estimated and only pin loads count.
initialize_floorplan -utilization 40 -aspect_ratio 1 -core_space 2 -site asap7sc7p5t
set_dont_use [get_lib_cells {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}]
set sta_recovery_removal_checks_enabled 0
group_reset "repair $build:" $top

# buffer and size for the liberty slew and capacitance limits, no restructuring
puts "repair $build: repair_design"
set cells_before [llength [get_cells *]]
repair_design -verbose
set cells_after [llength [get_cells *]]
puts "repair $build: cells $cells_before before repair, $cells_after after"

report_setup "repair $build:" $path_limit
report_group "repair $build:" $path_limit reset_fanout reset
report_group "repair $build:" $path_limit core_clock other
write_verilog $out_dir/${top}_repaired.v
if {$top ne "cie_top"} {
  report_internal "repair-internal $build:" $path_limit
}
puts "repair $build: done"
