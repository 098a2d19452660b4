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

  # List the worst path to each endpoint, failing ones first. Every path group
  # gives its own worst path to an endpoint, so keep the first of each.
  set paths [find_timing_paths -path_delay max -group_path_count $path_limit \
    -endpoint_path_count 1 -sort_by_slack]
  set listed 0
  set failing 0
  set seen [dict create]
  foreach path $paths {
    set end [get_full_name [get_property $path endpoint]]
    if {[dict exists $seen $end] || $listed == $path_limit} {
      continue
    }
    dict set seen $end 1
    incr listed
    set slack [get_property $path slack]
    if {$slack < 0} {
      incr failing
    }
    set start [get_full_name [get_property $path startpoint]]
    puts "$prefix path [format %.1f $slack] $start $end"
  }
  puts "$prefix listed $listed endpoints, $failing failing"
}

# rst_ni must reach nothing but the synchronizer, because its exception
# covers every clear and preset pin
proc check_reset_port {prefix reset_pins} {
  set reset_names {}
  foreach pin $reset_pins {
    lappend reset_names [get_full_name $pin]
  }
  set loads 0
  foreach pin [get_fanout -from [get_ports rst_ni] -flat -pin_levels 1] {
    set name [get_full_name $pin]
    if {$name eq "rst_ni"} {
      continue
    }
    if {![string match u_reset_sync/* $name] || [lsearch -exact $reset_names $name] < 0} {
      error "$prefix rst_ni reaches $name outside the clear and preset pins of u_reset_sync"
    }
    incr loads
  }
  if {$loads == 0} {
    error "$prefix rst_ni reaches no pin of u_reset_sync"
  }
  puts "$prefix reset port loads $loads"
}

# Put the data loads of the synchronized reset in their own path group, from
# the synchronizer's output at the top level and from the reset ports of a
# unit. Call it before the first timing report.
proc group_reset {prefix top} {
  set reset_pins [all_registers -async_pins]
  if {[llength $reset_pins] == 0} {
    error "$prefix no clear or preset pin"
  }
  puts "$prefix reset pins [llength $reset_pins]"
  if {$top eq "cie_top"} {
    check_reset_port $prefix $reset_pins
    # OpenROAD links the netlist flat, so take the synchronizer's output as
    # the cell pins in it that drive a load outside it
    set option -through
    set sources {}
    foreach pin [get_pins -quiet u_reset_sync/*/* -filter "direction == output"] {
      foreach load [get_fanout -from $pin -flat -pin_levels 1] {
        if {![string match u_reset_sync/* [get_full_name $load]]} {
          lappend sources $pin
          break
        }
      }
    }
  } else {
    if {![info exists ::env(UNIT_RESET)]} {
      error "$prefix UNIT_RESET names no reset port"
    }
    set option -from
    set sources [get_ports -quiet $::env(UNIT_RESET)]
  }
  if {[llength $sources] == 0} {
    error "$prefix no synchronized reset found"
  }
  group_path -name reset_fanout $option $sources
}

# List one path group, the reset fan-out or the other paths of core_clock
proc report_group {prefix path_limit group label} {
  puts "$prefix $label worst path"
  report_checks -path_delay max -path_group $group -format full -digits 1

  # list the worst path of the group to each endpoint
  set paths [find_timing_paths -path_delay max -path_group $group \
    -group_path_count $path_limit -endpoint_path_count 1 -sort_by_slack]
  set failing 0
  foreach path $paths {
    set slack [get_property $path slack]
    if {$slack < 0} {
      incr failing
    }
    set start [get_full_name [get_property $path startpoint]]
    set end [get_full_name [get_property $path endpoint]]
    puts "$prefix $label path [format %.1f $slack] $start $end"
  }
  puts "$prefix $label listed [llength $paths] endpoints, $failing failing"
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
