# M52 adds a pass to the write data register loop at index SLICES, whose
# write falls outside the array. The RAM wrapper is the same on both sides
# and is compared as a black box.
[gold]
read_slang {root}/rtl/build/small/cie_build_pkg.sv {root}/rtl/pkg/cie_pkg.sv {root}/rtl/lib/cie_ram_1r1w.sv {root}/rtl/mdc/cie_mdc_pkg.sv {root}/rtl/mdc/cie_mdc_lines.sv --top cie_mdc_lines
blackbox cie_ram_1r1w
prep -top cie_mdc_lines

[gate]
read_slang {copy}/rtl/build/small/cie_build_pkg.sv {copy}/rtl/pkg/cie_pkg.sv {copy}/rtl/lib/cie_ram_1r1w.sv {copy}/rtl/mdc/cie_mdc_pkg.sv {copy}/rtl/mdc/cie_mdc_lines.sv --top cie_mdc_lines
blackbox cie_ram_1r1w
prep -top cie_mdc_lines

[strategy sat]
use sat
depth 1
