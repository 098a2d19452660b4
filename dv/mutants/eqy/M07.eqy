# M07 changes the reset value of the alternation flag, which the first accepted request overwrites before it is read
[gold]
read_slang {root}/rtl/build/small/cie_build_pkg.sv {root}/rtl/pkg/cie_pkg.sv {root}/rtl/front/cie_axi_front_pkg.sv {root}/rtl/front/cie_axi_front_split.sv --top cie_axi_front_split
prep -top cie_axi_front_split

[gate]
read_slang {copy}/rtl/build/small/cie_build_pkg.sv {copy}/rtl/pkg/cie_pkg.sv {copy}/rtl/front/cie_axi_front_pkg.sv {copy}/rtl/front/cie_axi_front_split.sv --top cie_axi_front_split
prep -top cie_axi_front_split

[match *]
gold-nomatch *prefer_read*
gate-nomatch *prefer_read*
gold-nomatch *grant_read*
gate-nomatch *grant_read*

[collect *]
group *

[strategy sby]
use sby
depth 4
engine abc pdr
