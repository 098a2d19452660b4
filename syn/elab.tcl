# Elaboration check of one build

set build $::env(BUILD)
set top $::env(TOP)
set lists [list rtl/build/$build/cie_build_pkg.sv -f rtl/cie_units.f]
if {$top eq "cie_aes_pipeline"} {
  set lists [list rtl/build/$build/cie_build_pkg.sv rtl/pkg/cie_pkg.sv -f rtl/cie_aes.f]
}
yosys read_slang {*}$lists --top $top
yosys hierarchy -top $top
yosys proc

# list latches before failing so the log names them
yosys select -list t:\$dlatch t:\$adlatch t:\$dlatchsr
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr
yosys check -assert
yosys log "elab $build $top: no latch, loop, undriven or multiply driven net"
