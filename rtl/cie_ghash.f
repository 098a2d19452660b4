rtl/ghash/cie_ghash.sv
