# Connections of the units of one build, read by unit_ports.py

yosys -import

set build $::env(BUILD)
set out_dir $::env(SYNTH_OUT)
source [file dirname [info script]]/asap7.tcl

set lists [open $out_dir/macros.txt w]
puts $lists [join $macros "\n"]
close $lists

# read the build as synthesis does, macros as black boxes
set blackboxes {}
foreach macro $macros {
  lappend blackboxes --blackboxed-module $macro
}
read_slang -D SYNTHESIS -D CIE_RAM_MACROS --keep-hierarchy --ignore-assertions --compat=vcs --top cie_top \
  -f rtl/cie_$build.f -f syn/macros.f {*}$blackboxes
setattr -unset init
hierarchy -check -top cie_top

# keep the units, flatten what is below them
foreach module [split [string trim [tee -q -s result.string select -list-mod *]] "\n"] {
  set module [string trim $module]
  if {[regexp {^cie_\w+\$cie_top\.u_\w+$} $module]} {
    setattr -mod -set keep_hierarchy 1 $module
  }
}
yosys proc
yosys flatten
opt_clean
write_json $out_dir/design.json
log "unit ports $build: connections written"
