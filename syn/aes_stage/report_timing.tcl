# Stage timing after synthesis

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

puts "aes stage: worst setup path"
report_checks -path_delay max -format full -fields {fanout cap slew}

puts "aes stage: summary"
report_worst_slack -max
report_tns
report_design_area

# count cells on the worst path
set worst [lindex [find_timing_paths -path_delay max] 0]
set levels 0
foreach point [get_property $worst points] {
  set pin [get_property $point pin]
  if {[get_property $pin direction] == "output" && ![get_property $pin is_port]} {
    incr levels
  }
}
puts "worst path cells: $levels"
