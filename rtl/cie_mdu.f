rtl/mdu/cie_mdu_pkg.sv
rtl/mdu/cie_mdu_dom_mul.sv
rtl/mdu/cie_mdu_sbox.sv
rtl/mdu/cie_mdu.sv
