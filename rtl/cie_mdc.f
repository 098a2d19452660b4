rtl/lib/cie_ram_1r1w.sv
rtl/mdc/cie_mdc_pkg.sv
rtl/mdc/cie_mdc_lines.sv
rtl/mdc/cie_mdc_tags.sv
rtl/mdc/cie_mdc.sv
