[tasks]
release
order
order_burst
once
progress

[options]
mode bmc
release: depth 16
order: depth 16
order_burst: depth 20
once: depth 16
progress: depth 36
timeout 600

[engines]
abc bmc3

[script]
release: read_slang -D FORMAL -D FV_RELEASE -f files.f --top cie_formal_top
order: read_slang -D FORMAL -D FV_ORDER -f files.f --top cie_formal_top
order_burst: read_slang -D FORMAL -D FV_ORDER -D FV_ONE_BURST -f files.f --top cie_formal_top
once: read_slang -D FORMAL -D FV_ONCE -f files.f --top cie_formal_top
progress: read_slang -D FORMAL -D FV_PROGRESS -f files.f --top cie_formal_top
prep -top cie_formal_top
memory_map
opt -fast
zinit -all

[files]
files.f
