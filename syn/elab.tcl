# Elaboration check of one build, whole design or one standalone unit

set build $::env(BUILD)
set top $::env(TOP)
set lists [list rtl/build/$build/cie_build_pkg.sv -f rtl/cie_units.f]
if {[info exists ::env(UNIT_LIST)] && $::env(UNIT_LIST) ne ""} {
  set lists [list rtl/build/$build/cie_build_pkg.sv rtl/pkg/cie_pkg.sv rtl/lib/cie_sync.sv \
    -f $::env(UNIT_LIST)]
}
yosys read_slang {*}$lists --top $top
yosys hierarchy -top $top
yosys proc

# list latches before failing so the log names them
yosys select -list t:\$dlatch t:\$adlatch t:\$dlatchsr
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr
yosys check -assert
yosys log "elab $build $top: no latch, loop, undriven or multiply driven net"
