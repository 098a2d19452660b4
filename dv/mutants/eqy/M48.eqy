# M48 changes the reset value of the stage 1 port flag, which is written by every op and read only behind the stage 1 valid
[gold]
read_slang {root}/rtl/build/small/cie_build_pkg.sv {root}/rtl/pkg/cie_pkg.sv {root}/rtl/ghash/cie_ghash.sv --top cie_ghash
prep -top cie_ghash

[gate]
read_slang {copy}/rtl/build/small/cie_build_pkg.sv {copy}/rtl/pkg/cie_pkg.sv {copy}/rtl/ghash/cie_ghash.sv --top cie_ghash
prep -top cie_ghash

[match *]
gold-nomatch *product_valid_q*
gate-nomatch *product_valid_q*
gold-nomatch *product_side_q*
gate-nomatch *product_side_q*

[collect *]
group *

[strategy sby]
use sby
depth 2
engine smtbmc yices
