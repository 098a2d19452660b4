# Setup summary and endpoint list, read by the report script

proc report_setup {prefix path_limit} {
  set registers [llength [all_registers -clock core_clock -edge_triggered]]
  if {$registers == 0} {
    error "$prefix no register is clocked by core_clock"
  }
  puts "$prefix registers $registers"

  puts "$prefix worst path"
  report_checks -path_delay max -format full -digits 1

  puts "$prefix worst slack [format %.1f [worst_slack -max]]"
  puts "$prefix tns [format %.1f [total_negative_slack -max]]"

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
    puts "$prefix path [format %.1f $slack] $start $end"
  }
  puts "$prefix listed [llength $paths] endpoints, $failing failing"
}

# Time a unit's paths between registers and macros alone, so its own paths
# show apart from the budgets of its ports. The false paths serve this report
# only and are set after every other figure has been read.
proc report_internal {prefix path_limit} {
  set_false_path -from [all_inputs -no_clocks]
  set_false_path -to [all_outputs]
  report_setup $prefix $path_limit
  puts "$prefix done"
}
