# M74 in its own module. The faulty cie_tracker_reenc takes its returned tags
# through cie_m74_tag_fold, as in M74.eqy, and every output must match the
# good module's, with the issue tag (aes_tag_o) of both sides also passed
# through the fold. The faulty issue tag has reenc and ks set, so the fold
# leaves it unchanged, and the good one then reads the same. The issue tag
# register is left unmatched, because its ks bit differs.
[gold]
read_slang {root}/rtl/build/small/cie_build_pkg.sv {root}/rtl/pkg/cie_pkg.sv {root}/rtl/lib/cie_ram_1r1w.sv {root}/rtl/lib/cie_fifo.sv {root}/rtl/aes/cie_aes_pkg.sv {root}/rtl/pkc/cie_pkc_pkg.sv {root}/rtl/tracker/cie_tracker_pkg.sv {root}/rtl/tracker/cie_tracker_reenc.sv {root}/dv/mutants/eqy/cie_m74_tag_fold.sv --top cie_tracker_reenc --top cie_m74_tag_fold --keep-hierarchy
blackbox cie_ram_1r1w* cie_fifo*
iopadmap -widthparam WIDTH -outpad cie_m74_tag_fold returned_i:folded_o cie_tracker_reenc/w:aes_tag_o
setparam -unset WIDTH t:cie_m74_tag_fold
flatten cie_tracker_reenc
hierarchy -top cie_tracker_reenc
prep -top cie_tracker_reenc
memory_map
opt_clean

[gate]
read_slang {copy}/rtl/build/small/cie_build_pkg.sv {copy}/rtl/pkg/cie_pkg.sv {copy}/rtl/lib/cie_ram_1r1w.sv {copy}/rtl/lib/cie_fifo.sv {copy}/rtl/aes/cie_aes_pkg.sv {copy}/rtl/pkc/cie_pkc_pkg.sv {copy}/rtl/tracker/cie_tracker_pkg.sv {copy}/rtl/tracker/cie_tracker_reenc.sv {root}/dv/mutants/eqy/cie_m74_tag_fold.sv --top cie_tracker_reenc --top cie_m74_tag_fold --keep-hierarchy
blackbox cie_ram_1r1w* cie_fifo*
iopadmap -widthparam WIDTH -inpad cie_m74_tag_fold folded_o:returned_i cie_tracker_reenc/w:aes_tag_i
iopadmap -widthparam WIDTH -outpad cie_m74_tag_fold returned_i:folded_o cie_tracker_reenc/w:aes_tag_o
setparam -unset WIDTH t:cie_m74_tag_fold
flatten cie_tracker_reenc
hierarchy -top cie_tracker_reenc
prep -top cie_tracker_reenc
memory_map
opt_clean

[match *]
gold-nomatch land_tag
gate-nomatch land_tag
gold-nomatch iss_tag_q
gate-nomatch iss_tag_q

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
