rtl/lib/cie_ram_1r1w.sv
rtl/lib/cie_fifo.sv
rtl/mdc/cie_mdc_pkg.sv
rtl/mdc/cie_mdc_lines.sv
rtl/mdc/cie_mdc_tags.sv
rtl/mdc/cie_mdc.sv
rtl/mde/cie_mde_pkg.sv
rtl/mde/cie_mde_mem.sv
rtl/mde/cie_mde_walk_lines.sv
rtl/mde/cie_mde_walk_levels.sv
rtl/mde/cie_mde_walk.sv
rtl/mde/cie_mde_walks.sv
rtl/mde/cie_mde_chain.sv
rtl/mde/cie_mde_evb_entries.sv
rtl/mde/cie_mde_evb.sv
rtl/mde/cie_mde_job.sv
rtl/mde/cie_mde_tree.sv
rtl/mde/cie_mde_lookup.sv
rtl/mde/cie_mde.sv
