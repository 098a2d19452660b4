rtl/rng/cie_rng_pkg.sv
rtl/rng/cie_rng_health.sv
rtl/rng/cie_rng_pool.sv
rtl/rng/cie_rng_trivium.sv
rtl/rng/cie_rng_drbg.sv
rtl/rng/cie_rng.sv
