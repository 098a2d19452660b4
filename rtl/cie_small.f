rtl/build/small/cie_build_pkg.sv
-f rtl/cie_units.f
