# M57 makes a zeroize withdraw counter-mode lookups and waiters of its slot
# only when the generation also moved (kill_xts[s] || gen_moved[s] becomes
# kill_xts[s] && gen_moved[s]). The proof is over cie_pkc on the large build,
# with the waiters flattened in because they read kill_gen. The other
# submodules are the same on both sides and are compared as black boxes.
#
# Assumptions, taken from the key store (cie_keystore, slot state and zeroize
# broadcast) and applied identically to both sides:
#   * a zeroize broadcast names a slot below SLOTS;
#   * a slot's generation moves in the cycle of its zeroize broadcast, every
#     generation moves in the cycle after a tree initialization, and in no
#     other cycle, because the key store advances it only on the zeroize
#     command (broadcast a cycle later) and on mde_tree_init, which the cache
#     also takes a cycle late as tree_init_q.
# gen_moved is therefore replaced by cie_m57_gen_model, which drives it from
# kill_xts and tree_init_q, and the generation compare is cut away. The flags
# that tie the answer's copy of the tree initialization to tree_init_q are
# left unmatched so that their partition holds both.
[gold]
read_slang {root}/rtl/build/large/cie_build_pkg.sv {root}/rtl/pkg/cie_pkg.sv {root}/rtl/lib/cie_ram_1r1w.sv {root}/rtl/pkc/cie_pkc_pkg.sv {root}/rtl/pkc/cie_pkc_waiters.sv {root}/rtl/pkc/cie_pkc_tagger.sv {root}/rtl/pkc/cie_pkc_queue.sv {root}/rtl/pkc/cie_pkc_derive.sv {root}/rtl/pkc/cie_pkc.sv {root}/dv/mutants/eqy/cie_m57_gen_model.sv --top cie_pkc --top cie_m57_gen_model --keep-hierarchy
blackbox cie_pkc_tagger* cie_pkc_queue* cie_pkc_derive* cie_ram_1r1w*
proc
expose -input cie_pkc/w:gen_moved
iopadmap -widthparam WIDTH -inpad cie_m57_gen_model moved_o:unused_i cie_pkc/w:gen_moved
setparam -unset WIDTH t:cie_m57_gen_model
rename -enumerate -pattern gen_model_% cie_pkc/t:cie_m57_gen_model
cd cie_pkc
connect -port gen_model_0 kill_xts_i kill_xts
connect -port gen_model_0 tree_init_i tree_init_q
cd
flatten cie_pkc
hierarchy -top cie_pkc
prep -top cie_pkc
memory_map
async2sync
expose -evert-dff cie_pkc/c:* cie_pkc/c:*$driver$tree_init_q %d cie_pkc/c:*$driver$answer_init_q %d cie_pkc/c:*$driver$answer_valid_q %d
opt_clean

[gate]
read_slang {copy}/rtl/build/large/cie_build_pkg.sv {copy}/rtl/pkg/cie_pkg.sv {copy}/rtl/lib/cie_ram_1r1w.sv {copy}/rtl/pkc/cie_pkc_pkg.sv {copy}/rtl/pkc/cie_pkc_waiters.sv {copy}/rtl/pkc/cie_pkc_tagger.sv {copy}/rtl/pkc/cie_pkc_queue.sv {copy}/rtl/pkc/cie_pkc_derive.sv {copy}/rtl/pkc/cie_pkc.sv {root}/dv/mutants/eqy/cie_m57_gen_model.sv --top cie_pkc --top cie_m57_gen_model --keep-hierarchy
blackbox cie_pkc_tagger* cie_pkc_queue* cie_pkc_derive* cie_ram_1r1w*
proc
expose -input cie_pkc/w:gen_moved
iopadmap -widthparam WIDTH -inpad cie_m57_gen_model moved_o:unused_i cie_pkc/w:gen_moved
setparam -unset WIDTH t:cie_m57_gen_model
rename -enumerate -pattern gen_model_% cie_pkc/t:cie_m57_gen_model
cd cie_pkc
connect -port gen_model_0 kill_xts_i kill_xts
connect -port gen_model_0 tree_init_i tree_init_q
cd
flatten cie_pkc
hierarchy -top cie_pkc
prep -top cie_pkc
memory_map
async2sync
expose -evert-dff cie_pkc/c:* cie_pkc/c:*$driver$tree_init_q %d cie_pkc/c:*$driver$answer_init_q %d cie_pkc/c:*$driver$answer_valid_q %d
opt_clean

[match *]
gold-nomatch kill_gen
gate-nomatch kill_gen
gold-nomatch u_waiters.kill_gen_i
gate-nomatch u_waiters.kill_gen_i
gold-nomatch tree_init_q
gate-nomatch tree_init_q
gold-nomatch u_waiters.answer_init_q
gate-nomatch u_waiters.answer_init_q
gold-nomatch u_waiters.answer_valid_q
gate-nomatch u_waiters.answer_valid_q

[collect *]
join *

[strategy sat]
use sat
depth 2
timeout 10

[strategy pdr]
use sby
depth 2
engine abc pdr
