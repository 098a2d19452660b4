# M57 under the key store protocol, large build

# The fault changes kill_gen, which then differs from the good design in the
# cycle after every tree initialization. Its two nets are left out of the
# match, and every other net, register and output must be proved equal.

# Read the good cache with the protocol bound in
read_slang {root}/rtl/build/large/cie_build_pkg.sv {root}/rtl/pkg/cie_pkg.sv {root}/rtl/lib/cie_ram_1r1w.sv {root}/rtl/pkc/cie_pkc_pkg.sv {root}/rtl/pkc/cie_pkc_waiters.sv {root}/rtl/pkc/cie_pkc_tagger.sv {root}/rtl/pkc/cie_pkc_queue.sv {root}/rtl/pkc/cie_pkc_derive.sv {root}/rtl/pkc/cie_pkc.sv {seq}/cie_m57_protocol.sv --top cie_pkc
blackbox cie_ram_1r1w*
hierarchy -top cie_pkc
prep -top cie_pkc
flatten
memory_map
async2sync
opt_clean
rename cie_pkc gold
design -stash gold

# Read the faulty copy the same way
read_slang {copy}/rtl/build/large/cie_build_pkg.sv {copy}/rtl/pkg/cie_pkg.sv {copy}/rtl/lib/cie_ram_1r1w.sv {copy}/rtl/pkc/cie_pkc_pkg.sv {copy}/rtl/pkc/cie_pkc_waiters.sv {copy}/rtl/pkc/cie_pkc_tagger.sv {copy}/rtl/pkc/cie_pkc_queue.sv {copy}/rtl/pkc/cie_pkc_derive.sv {copy}/rtl/pkc/cie_pkc.sv {seq}/cie_m57_protocol.sv --top cie_pkc
blackbox cie_ram_1r1w*
hierarchy -top cie_pkc
prep -top cie_pkc
flatten
memory_map
async2sync
opt_clean
rename cie_pkc gate
design -stash gate

# Match both sides by name
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
design -copy-from gold =A:blackbox
equiv_make -blacklist {seq}/M57.blacklist gold gate equiv
hierarchy -top equiv

# Share the logic that is identical on both sides
# The four RAM wrappers are black boxes, and each pair is shared only when
# its inputs are the same nets, which the proof then has to hold.
opt_merge -share_all
opt_clean
equiv_simple -seq 1 -set-assumes

# Prove the rest by induction
# equiv_induct shows that two sides that agree in one cycle agree in the
# next. They agree in a reset cycle, because the protocol then holds every
# generation at zero with no zeroize, so kill_gen is zero on both sides.
equiv_induct -seq 1 -set-assumes
equiv_status -assert
