rtl/aes/cie_aes_pkg.sv
rtl/aes/cie_aes_round.sv
rtl/aes/cie_aes_key_step.sv
rtl/aes/cie_aes_stage.sv
rtl/aes/cie_aes_pipeline.sv
