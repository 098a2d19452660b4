# M23 drives a field of the per-region attribute that stage 2 always overwrites
[gold]
read_slang {root}/rtl/build/small/cie_build_pkg.sv {root}/rtl/pkg/cie_pkg.sv {root}/rtl/regs/cie_region_lookup.sv --top cie_region_lookup
prep -top cie_region_lookup

[gate]
read_slang {copy}/rtl/build/small/cie_build_pkg.sv {copy}/rtl/pkg/cie_pkg.sv {copy}/rtl/regs/cie_region_lookup.sv --top cie_region_lookup
prep -top cie_region_lookup

[match *]
gold-nomatch *attr*
gate-nomatch *attr*

[collect *]
group *

[strategy sat]
use sat
