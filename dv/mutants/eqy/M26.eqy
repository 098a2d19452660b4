# M26 adds a pass to the response candidate loop at index TRACKERS, whose
# writes all fall outside the vectors. Each net is a partition of its own. A
# partition that SAT cannot close within a minute goes to ABC's PDR, and then
# back to SAT without a limit.
[gold]
read_slang {root}/rtl/build/small/cie_build_pkg.sv {root}/rtl/pkg/cie_pkg.sv {root}/rtl/aes/cie_aes_pkg.sv {root}/rtl/tracker/cie_tracker_pkg.sv {root}/rtl/tracker/cie_tracker_entries.sv --top cie_tracker_entries
prep -top cie_tracker_entries
memory_map
opt_clean

[gate]
read_slang {copy}/rtl/build/small/cie_build_pkg.sv {copy}/rtl/pkg/cie_pkg.sv {copy}/rtl/aes/cie_aes_pkg.sv {copy}/rtl/tracker/cie_tracker_pkg.sv {copy}/rtl/tracker/cie_tracker_entries.sv --top cie_tracker_entries
prep -top cie_tracker_entries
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
