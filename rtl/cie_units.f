rtl/pkg/cie_pkg.sv
rtl/lib/cie_sync.sv
rtl/lib/cie_reset_sync.sv
rtl/lib/cie_ram_1r1w.sv
rtl/lib/cie_ram_1p.sv
rtl/lib/cie_fifo.sv
rtl/front/cie_axi_front_pkg.sv
rtl/front/cie_axi_front_split.sv
rtl/front/cie_axi_front_wdata.sv
rtl/front/cie_axi_front_rdata.sv
rtl/front/cie_axi_front_bresp.sv
rtl/front/cie_axi_front.sv
rtl/regs/cie_regfile.sv
rtl/regs/cie_region_lookup.sv
rtl/tracker/cie_tracker_pkg.sv
rtl/tracker/cie_tracker_arbiter.sv
rtl/tracker/cie_tracker_alloc.sv
rtl/tracker/cie_tracker_stream.sv
rtl/tracker/cie_tracker_entries.sv
rtl/tracker/cie_tracker.sv
rtl/mem/cie_mem_port.sv
rtl/top/cie_top.sv
