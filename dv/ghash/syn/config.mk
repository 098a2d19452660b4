# GHASH unit synthesis on ASAP7

export PLATFORM = asap7
export DESIGN_NAME = cie_ghash
export DESIGN_NICKNAME = ghash_$(GHASH_SYN_BUILD)

export VERILOG_FILES = $(GHASH_SYN_REPO)/rtl/build/$(GHASH_SYN_BUILD)/cie_build_pkg.sv \
  $(GHASH_SYN_REPO)/rtl/pkg/cie_pkg.sv $(GHASH_SYN_REPO)/rtl/ghash/cie_ghash.sv
export SDC_FILE = $(GHASH_SYN_DIR)/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export CORNER = WC
export ADDER_MAP_FILE =
