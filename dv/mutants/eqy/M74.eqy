# M74 sets ks in the lane tag of every re-encryption op (ks: 1'b0 becomes
# ks: 1'b1 in the job's issue tag, whose reenc is 1'b1). The proof is over the
# consumer, cie_tracker_xts, and assumes that the AES pipeline returns every
# tag unchanged, which cie_aes_checker asserts. Under that assumption every
# returned tag of the faulty tracker equals the good tracker's with ks set
# wherever reenc is set, because the XTS issue tag has reenc 1'b0. The gate
# therefore sees both returned tags through cie_m74_tag_fold, and the internal
# tag nets that carry the folded bit are not matched. The tracker's own
# submodules are the same on both sides and are compared as black boxes.
# cie_tracker_reenc, the faulty file, is covered by M74.reenc.eqy. That the
# tracker sends both issue tags through one mux (trk_aes_tag_o) and reads the
# returned tags only in these two modules is read from cie_tracker.sv and is
# not proved.
[gold]
read_slang {root}/rtl/build/small/cie_build_pkg.sv {root}/rtl/pkg/cie_pkg.sv {root}/rtl/lib/cie_ram_1r1w.sv {root}/rtl/lib/cie_fifo.sv {root}/rtl/aes/cie_aes_pkg.sv {root}/rtl/pkc/cie_pkc_pkg.sv {root}/rtl/tracker/cie_tracker_pkg.sv {root}/rtl/tracker/cie_tracker_arbiter.sv {root}/rtl/tracker/cie_tracker_xts.sv --top cie_tracker_xts --keep-hierarchy
blackbox cie_fifo* cie_ram_1r1w* cie_tracker_arbiter*
hierarchy -top cie_tracker_xts
prep -top cie_tracker_xts
memory_map
opt_clean

[gate]
read_slang {copy}/rtl/build/small/cie_build_pkg.sv {copy}/rtl/pkg/cie_pkg.sv {copy}/rtl/lib/cie_ram_1r1w.sv {copy}/rtl/lib/cie_fifo.sv {copy}/rtl/aes/cie_aes_pkg.sv {copy}/rtl/pkc/cie_pkc_pkg.sv {copy}/rtl/tracker/cie_tracker_pkg.sv {copy}/rtl/tracker/cie_tracker_arbiter.sv {copy}/rtl/tracker/cie_tracker_xts.sv {root}/dv/mutants/eqy/cie_m74_tag_fold.sv --top cie_tracker_xts --top cie_m74_tag_fold --keep-hierarchy
blackbox cie_fifo* cie_ram_1r1w* cie_tracker_arbiter*
iopadmap -widthparam WIDTH -inpad cie_m74_tag_fold folded_o:returned_i cie_tracker_xts/w:aes_trk_tag_i cie_tracker_xts/w:aes_trk_post_tag_i
setparam -unset WIDTH t:cie_m74_tag_fold
flatten cie_tracker_xts
hierarchy -top cie_tracker_xts
prep -top cie_tracker_xts
memory_map
opt_clean

[match *]
gold-nomatch land_tag
gate-nomatch land_tag
gold-nomatch post_tag
gate-nomatch post_tag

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
