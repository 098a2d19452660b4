# M26 adds a pass to the response candidate loop at index TRACKERS, whose
# writes all fall outside the vectors. The proof is over cie_tracker_entries
# on the small build, which has no submodules. Every bit of a net is kept in
# one partition, which gives about 120 partitions instead of thousands. A
# partition that SAT cannot close within 10 s goes to k-induction with Yices,
# which closes the entry register info_q in about two minutes where ABC's PDR
# needed 12, and then to PDR.
[gold]
read_slang {root}/rtl/build/small/cie_build_pkg.sv {root}/rtl/pkg/cie_pkg.sv {root}/rtl/aes/cie_aes_pkg.sv {root}/rtl/pkc/cie_pkc_pkg.sv {root}/rtl/tracker/cie_tracker_pkg.sv {root}/rtl/tracker/cie_tracker_entries.sv --top cie_tracker_entries
prep -top cie_tracker_entries
memory_map
opt_clean

[gate]
read_slang {copy}/rtl/build/small/cie_build_pkg.sv {copy}/rtl/pkg/cie_pkg.sv {copy}/rtl/aes/cie_aes_pkg.sv {copy}/rtl/pkc/cie_pkc_pkg.sv {copy}/rtl/tracker/cie_tracker_pkg.sv {copy}/rtl/tracker/cie_tracker_entries.sv --top cie_tracker_entries
prep -top cie_tracker_entries
memory_map
opt_clean

[collect *]
join *

[strategy sat]
use sat
depth 1
timeout 10

[strategy smt]
use sby
depth 2
engine smtbmc yices

[strategy pdr]
use sby
depth 2
engine abc pdr
