rtl/checkers/cie_aes_checker.sv
rtl/checkers/cie_aes_side_arb_checker.sv
rtl/checkers/cie_axi_front_checker.sv
rtl/checkers/cie_keystore_checker.sv
rtl/checkers/cie_mdu_checker.sv
rtl/checkers/cie_mem_port_checker.sv
rtl/checkers/cie_pkc_checker.sv
rtl/checkers/cie_fault_log_checker.sv
rtl/checkers/cie_lockdown_checker.sv
rtl/checkers/cie_counters_checker.sv
rtl/checkers/cie_regfile_checker.sv
rtl/checkers/cie_region_lookup_checker.sv
rtl/checkers/cie_rng_checker.sv
rtl/checkers/cie_tracker_checker.sv
rtl/checkers/cie_tracker_stream_checker.sv
rtl/checkers/cie_ghash_checker.sv
rtl/checkers/cie_mdc_checker.sv
rtl/checkers/cie_mde_checker.sv
