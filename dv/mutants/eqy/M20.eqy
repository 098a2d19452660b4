# M20 adds a pass to the write response gather loop at index TRACKERS, whose
# grant bit lies outside the vector. The tracker's submodules are the same on
# both sides and are compared as black boxes. Each net is a partition of its
# own. A partition that SAT cannot close within a minute goes to ABC's PDR,
# and then back to SAT without a limit.
[gold]
read_slang {root}/rtl/build/small/cie_build_pkg.sv {root}/rtl/pkg/cie_pkg.sv {root}/rtl/lib/cie_ram_1r1w.sv {root}/rtl/lib/cie_fifo.sv {root}/rtl/aes/cie_aes_pkg.sv {root}/rtl/pkc/cie_pkc_pkg.sv {root}/rtl/tracker/cie_tracker_pkg.sv {root}/rtl/tracker/cie_tracker_arbiter.sv {root}/rtl/tracker/cie_tracker_alloc.sv {root}/rtl/tracker/cie_tracker_stream.sv {root}/rtl/tracker/cie_tracker_entries.sv {root}/rtl/tracker/cie_tracker_xts.sv {root}/rtl/tracker/cie_tracker_reenc.sv {root}/rtl/tracker/cie_tracker_land.sv {root}/rtl/tracker/cie_tracker.sv --top cie_tracker --keep-hierarchy
blackbox cie_fifo* cie_tracker_* cie_ram_1r1w*
hierarchy -top cie_tracker
prep -top cie_tracker
memory_map
opt_clean

[gate]
read_slang {copy}/rtl/build/small/cie_build_pkg.sv {copy}/rtl/pkg/cie_pkg.sv {copy}/rtl/lib/cie_ram_1r1w.sv {copy}/rtl/lib/cie_fifo.sv {copy}/rtl/aes/cie_aes_pkg.sv {copy}/rtl/pkc/cie_pkc_pkg.sv {copy}/rtl/tracker/cie_tracker_pkg.sv {copy}/rtl/tracker/cie_tracker_arbiter.sv {copy}/rtl/tracker/cie_tracker_alloc.sv {copy}/rtl/tracker/cie_tracker_stream.sv {copy}/rtl/tracker/cie_tracker_entries.sv {copy}/rtl/tracker/cie_tracker_xts.sv {copy}/rtl/tracker/cie_tracker_reenc.sv {copy}/rtl/tracker/cie_tracker_land.sv {copy}/rtl/tracker/cie_tracker.sv --top cie_tracker --keep-hierarchy
blackbox cie_fifo* cie_tracker_* cie_ram_1r1w*
hierarchy -top cie_tracker
prep -top cie_tracker
memory_map
opt_clean

[collect *]
group * \1

[strategy sat]
use sat
depth 2
timeout 60

[strategy sby]
use sby
depth 2
timeout 120
engine abc pdr

[strategy sat_long]
use sat
depth 2
