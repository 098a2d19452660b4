# M26 adds a loop pass whose writes fall outside the vectors, which has no effect
[gold]
read_slang {root}/rtl/build/small/cie_build_pkg.sv {root}/rtl/pkg/cie_pkg.sv {root}/rtl/tracker/cie_tracker_pkg.sv {root}/rtl/tracker/cie_tracker_entries.sv --top cie_tracker_entries
prep -top cie_tracker_entries

[gate]
read_slang {copy}/rtl/build/small/cie_build_pkg.sv {copy}/rtl/pkg/cie_pkg.sv {copy}/rtl/tracker/cie_tracker_pkg.sv {copy}/rtl/tracker/cie_tracker_entries.sv --top cie_tracker_entries
prep -top cie_tracker_entries

[collect *]
group *

[strategy sat]
use sat
