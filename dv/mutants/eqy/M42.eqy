# M42 runs the pin and flag loop one index past the last entry, whose writes
# fall outside every array. The proof is over cie_pkc on the small build. The
# cache's submodules are the same on both sides and are compared as black
# boxes. Every register is turned into an input and an output of the same
# name (expose -evert-dff, after async2sync so that reset values stay in the
# logic), so each partition is combinational and compares next-state and
# output functions. Both sides keep the same registers, so this implies
# sequential equivalence. It avoids the self-loops of the wide registers
# (entry_tag_q, 7,448 flops), which did not close within 4 minutes as
# sequential partitions. Every bit of a net is kept in one partition. A
# partition that SAT cannot close within 10 s goes to ABC's PDR, whose
# structural hashing closes a combinational partition at once.
[gold]
read_slang {root}/rtl/build/small/cie_build_pkg.sv {root}/rtl/pkg/cie_pkg.sv {root}/rtl/lib/cie_ram_1r1w.sv {root}/rtl/pkc/cie_pkc_pkg.sv {root}/rtl/pkc/cie_pkc_waiters.sv {root}/rtl/pkc/cie_pkc_tagger.sv {root}/rtl/pkc/cie_pkc_queue.sv {root}/rtl/pkc/cie_pkc_derive.sv {root}/rtl/pkc/cie_pkc.sv --top cie_pkc --keep-hierarchy
blackbox cie_pkc_* cie_ram_1r1w*
hierarchy -top cie_pkc
prep -top cie_pkc
memory_map
async2sync
expose -evert-dff
opt_clean

[gate]
read_slang {copy}/rtl/build/small/cie_build_pkg.sv {copy}/rtl/pkg/cie_pkg.sv {copy}/rtl/lib/cie_ram_1r1w.sv {copy}/rtl/pkc/cie_pkc_pkg.sv {copy}/rtl/pkc/cie_pkc_waiters.sv {copy}/rtl/pkc/cie_pkc_tagger.sv {copy}/rtl/pkc/cie_pkc_queue.sv {copy}/rtl/pkc/cie_pkc_derive.sv {copy}/rtl/pkc/cie_pkc.sv --top cie_pkc --keep-hierarchy
blackbox cie_pkc_* cie_ram_1r1w*
hierarchy -top cie_pkc
prep -top cie_pkc
memory_map
async2sync
expose -evert-dff
opt_clean

[collect *]
join *

[strategy sat]
use sat
depth 1
timeout 10

[strategy pdr]
use sby
depth 2
engine abc pdr
