# Setup timing of one synthesized build

set build $::env(BUILD)
set out_dir $::env(SYNTH_OUT)
set path_limit 5000
source [file dirname [info script]]/asap7.tcl

foreach lib [concat $std_libs $macro_libs] {
  read_liberty $lib
}
read_verilog $out_dir/cie_top.v
link_design cie_top
read_sdc [file dirname [info script]]/constraint.sdc

# time data pins only, because resets are unbuffered
set sta_recovery_removal_checks_enabled 0

# refuse a clock that reaches no register
set unclocked [llength [all_registers -clock core_clock -edge_triggered]]
if {$unclocked == 0} {
  error "sta $build: no register is clocked by core_clock"
}
puts "sta $build: registers $unclocked"

puts "sta $build: worst path"
report_checks -path_delay max -format full -digits 1

# summary lines read by the report script
puts "sta $build: worst slack [format %.1f [worst_slack -max]]"
puts "sta $build: tns [format %.1f [total_negative_slack -max]]"

# list the worst path to each endpoint, failing ones first
set paths [find_timing_paths -path_delay max -group_path_count $path_limit \
  -endpoint_path_count 1 -sort_by_slack]
set failing 0
foreach path $paths {
  set slack [get_property $path slack]
  if {$slack < 0} {
    incr failing
  }
  set start [get_full_name [get_property $path startpoint]]
  set end [get_full_name [get_property $path endpoint]]
  puts "sta $build: path [format %.1f $slack] $start $end"
}
puts "sta $build: listed [llength $paths] endpoints, $failing failing"
puts "sta $build: done"
