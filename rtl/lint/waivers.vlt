`verilator_config

// The engine ignores the LLC's AxLOCK, AxCACHE and AxPROT by specification.
lint_off -rule UNUSEDSIGNAL -file "rtl/top/cie_top.sv" -match "*llc_ime_awlock_i*"
lint_off -rule UNUSEDSIGNAL -file "rtl/top/cie_top.sv" -match "*llc_ime_awcache_i*"
lint_off -rule UNUSEDSIGNAL -file "rtl/top/cie_top.sv" -match "*llc_ime_awprot_i*"
lint_off -rule UNUSEDSIGNAL -file "rtl/top/cie_top.sv" -match "*llc_ime_arlock_i*"
lint_off -rule UNUSEDSIGNAL -file "rtl/top/cie_top.sv" -match "*llc_ime_arcache_i*"
lint_off -rule UNUSEDSIGNAL -file "rtl/top/cie_top.sv" -match "*llc_ime_arprot_i*"

// The package holds the sizes and ID classes of units that are not built yet.
lint_off -rule UNUSEDPARAM -file "rtl/pkg/cie_pkg.sv"

// Checkers are simulation-only; their reset-window flag must start known, so it has an initial value.
lint_off -rule PROCASSINIT -file "rtl/checkers/*" -match "*reset_held_q*"

// The key store follows masked-unit jobs through ready and the results; busy serves the unit's own testbench.
lint_off -rule UNUSEDSIGNAL -file "rtl/top/cie_top.sv" -match "*mdu_busy*"

// rst_ni is the synchronized reset: ready outputs are gated with it and the bound checkers sample it, both on purpose.
lint_off -rule SYNCASYNCNET -file "rtl/*" -match "*rst_ni*"


// The longest key wait is the progress bound of the simulation checkers, which unit lint leaves out.
lint_off -rule UNUSEDPARAM -file "rtl/pkc/cie_pkc_pkg.sv" -match "*KEY_WAIT_BOUND*"

// The longest counter-mode request wait is the progress bound of the tracker checker and the testbench, which unit lint leaves out.
lint_off -rule UNUSEDPARAM -file "rtl/pkc/cie_pkc_pkg.sv" -match "*CTR_REQUEST_BOUND*"
