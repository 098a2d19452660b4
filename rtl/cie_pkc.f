rtl/lib/cie_ram_1r1w.sv
rtl/pkc/cie_pkc_pkg.sv
rtl/pkc/cie_pkc_waiters.sv
rtl/pkc/cie_pkc_tagger.sv
rtl/pkc/cie_pkc_queue.sv
rtl/pkc/cie_pkc_derive.sv
rtl/pkc/cie_pkc.sv
