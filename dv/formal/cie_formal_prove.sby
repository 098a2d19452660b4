[tasks]
release
order
once

[options]
mode prove
depth 8
timeout 600

[engines]
smtbmc yices

[script]
release: read_slang -D FORMAL -D FV_INVARIANTS -D FV_RELEASE -f files.f --top cie_formal_top
order: read_slang -D FORMAL -D FV_INVARIANTS -D FV_ORDER -f files.f --top cie_formal_top
once: read_slang -D FORMAL -D FV_INVARIANTS -D FV_ONCE -f files.f --top cie_formal_top
prep -top cie_formal_top
memory_map
opt -fast
zinit -all

[files]
files.f
