# One unit of cie_top at 450 MHz, with the port budgets of its top-level connections

set clock_period 2222
create_clock -name core_clock -period $clock_period [get_ports clk_i]
set_load 3.898 [all_outputs]

# Every other port gets a maximum delay, the budget outside the unit from the
# top level's connections, and a minimum delay of 0. No hold budget is agreed
# with the neighbours, so an input may change right after the edge and an
# output must hold until it.
set io_delay_min 0.0
set io_delay_max [expr {$clock_period / 3.0}]

set table [open $::env(PNR_PORTS_TABLE)]
gets $table
set seen {}
while {[gets $table line] >= 0} {
  lassign $line direction name width rule outside
  set port [get_ports -quiet $name]
  if {[llength $port] != $width} {
    error "constraints: port $name is [llength $port] bits wide here and $width in cie_top"
  }
  lappend seen $name
  switch $rule {
    clock {
      if {$name ne "clk_i"} {
        error "constraints: $name is driven by the clock"
      }
      continue
    }
    asynchronous {
      # The raw entropy bit changes at any time and enters through a
      # two-flop synchronizer, so no path from it is timed.
      set_false_path -from $port
      set delay_max $io_delay_max
    }
    constant -
    unloaded {
      # Tied or left open in cie_top. They take the top-level port budget,
      # so that no port of the layout is left untimed.
      set delay_max $io_delay_max
    }
    default {
      set delay_max $outside
    }
  }
  if {$direction eq "input"} {
    set_input_delay -max $delay_max -clock core_clock $port
    set_input_delay -min $io_delay_min -clock core_clock $port
    set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $port
  } else {
    set_output_delay -max $delay_max -clock core_clock $port
    set_output_delay -min $io_delay_min -clock core_clock $port
  }
}
close $table

# refuse a port that the table does not name
foreach port [get_ports *] {
  set name [regsub {\[\d+\]$} [get_full_name $port] ""]
  if {[lsearch -exact $seen $name] < 0} {
    error "constraints: port $name is not in $::env(PNR_PORTS_TABLE)"
  }
}
