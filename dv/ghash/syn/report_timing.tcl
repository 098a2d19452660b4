# GHASH unit timing after synthesis

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

puts "ghash: worst setup path"
report_checks -path_delay max -format full -fields {fanout cap slew}

# report the worst path into each stage register
puts "ghash: worst path into the unreduced sum"
report_checks -path_delay max -to [get_pins -hierarchical product_q*/D]
puts "ghash: worst path into the hash"
report_checks -path_delay max -to [get_pins -hierarchical hash_q*/D]

puts "ghash: summary"
report_worst_slack -max
report_tns
report_design_area
puts "cells: [llength [get_cells *]]"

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
