# M42 runs the pin and flag loop one index past the last entry, whose writes
# fall outside every array. The proof is over cie_pkc on the small build. The
# cache's submodules are the same on both sides and are compared as black
# boxes. expose -evert-dff turns each plain flip-flop register (16 of them,
# among them the tag array entry_tag_q) into an input and an output of the
# same name on both sides, so its partition compares the next-state function
# instead of running induction over 7,448 flops per side, which did not close
# within 4 minutes. The same registers exist on both sides, so this still
# implies sequential equivalence. The registers with a reset stay sequential.
# Every bit of a net is kept in one partition. A partition that SAT cannot
# close within 10 s goes to ABC's PDR.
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
