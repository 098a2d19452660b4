[tasks]
release
order
once
progress

[options]
mode bmc
depth 30

[engines]
smtbmc yices

[script]
release: read_slang -D FV_RELEASE -I. -f files.f --top cie_formal_top
order: read_slang -D FV_ORDER -I. -f files.f --top cie_formal_top
once: read_slang -D FV_ONCE -I. -f files.f --top cie_formal_top
progress: read_slang -D FV_PROGRESS -I. -f files.f --top cie_formal_top
prep -top cie_formal_top

[files]
files.f
