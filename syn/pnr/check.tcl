# Sign-off checks of one routed unit

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]

set unit "$::env(PNR_UNIT) $::env(PNR_BUILD)"
set spef $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef]} {
  error "pnr $unit: no extracted parasitics in $spef"
}
read_spef $spef
set failures {}

# signal nets with more than one pin and no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts "pnr $unit: unrouted nets $unrouted"
if {$unrouted > 0} {
  lappend failures "$unrouted unrouted nets"
}

# violations left by the detailed router
set drc_report $::env(REPORTS_DIR)/5_route_drc.rpt
if {![file exists $drc_report]} {
  error "pnr $unit: no router DRC report $drc_report"
}
set stream [open $drc_report]
set violations [regexp -all -line {^\s*violation type:} [read $stream]]
close $stream
puts "pnr $unit: router DRC violations $violations"
if {$violations > 0} {
  lappend failures "$violations router DRC violations"
}

# setup and hold at each corner
foreach corner {WC BC} {
  foreach {check min_max} {setup max hold min} {
    set slack [sta::worst_slack -corner $corner -$min_max]
    puts [format "pnr %s: %s slack at %s %.1f ps" $unit $check $corner $slack]
    if {$slack < 0} {
      lappend failures [format "%s slack %.1f ps at %s" $check $slack $corner]
    }
  }
}

# ports without delays, unclocked registers, loops
puts "pnr $unit: constraint check"
if {![check_setup -verbose -no_input_delay -no_output_delay -multiple_clock -no_clock -loops \
        -generated_clocks]} {
  lappend failures "check_setup found timing left open"
}

# endpoints left unconstrained, other than the synchronizers of asynchronous inputs
set asynchronous {}
set table [open $::env(PNR_PORTS_TABLE)]
gets $table
while {[gets $table line] >= 0} {
  if {[lindex $line 3] eq "asynchronous"} {
    lappend asynchronous [lindex $line 1]
  }
}
close $table
set open_endpoints 0
foreach error [sta::check_timing_cmd 0 0 0 0 1 0 0] {
  foreach pin [lrange $error 1 end] {
    set starts {}
    foreach start [get_fanin -to $pin -startpoints_only -flat] {
      lappend starts [get_full_name $start]
    }
    set others [lmap start $starts {
      expr {[lsearch -exact $asynchronous $start] < 0 ? $start : [continue]}
    }]
    if {[llength $starts] == 0 || [llength $others] > 0} {
      puts "pnr $unit: unconstrained endpoint $pin from [join $starts {, }]"
      incr open_endpoints
    } else {
      puts "pnr $unit: endpoint $pin of asynchronous input $starts not timed"
    }
  }
}
if {$open_endpoints > 0} {
  lappend failures "$open_endpoints unconstrained endpoints"
}

# the worst paths, for the reader
report_checks -path_delay max -corner WC -group_path_count 5 -format full_clock_expanded
report_checks -path_delay min -corner BC -group_path_count 5 -format full_clock_expanded
report_design_area
puts "pnr $unit: instances with fill and tap cells [llength [get_cells *]]"

if {[llength $failures] > 0} {
  puts "pnr $unit: failed: [join $failures {, }]"
} else {
  puts "pnr $unit: passed"
}
