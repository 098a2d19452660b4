# Caen-IME make targets

BUILDS := large small
export TMPDIR := /tmp

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
LINT_WAIVERS := rtl/lint/waivers.vlt

.PHONY: all lint elab test test-model ci

all: lint elab test

# lint each shipped build, and the AES pipeline on its own until it joins the top
lint: $(addprefix lint-,$(BUILDS)) $(addprefix lint-aes-,$(BUILDS))

lint-%:
	@echo "lint $*: verilator -Wall"
	$(VERILATOR) --lint-only -Wall --assert -f rtl/cie_$*.f -f rtl/cie_checkers.f $(LINT_WAIVERS) --top-module cie_top
	@echo "lint $*: slang"
	$(SLANG) -q -f rtl/cie_$*.f -f rtl/cie_checkers.f --top cie_top -Werror
	@echo "lint $*: clean"

lint-aes-%:
	@echo "lint aes $*: verilator -Wall"
	$(VERILATOR) --lint-only -Wall --assert rtl/build/$*/cie_build_pkg.sv rtl/pkg/cie_pkg.sv -f rtl/cie_aes.f \
	  rtl/checkers/cie_aes_checker.sv $(LINT_WAIVERS) --top-module cie_aes_pipeline
	@echo "lint aes $*: slang"
	$(SLANG) -q rtl/build/$*/cie_build_pkg.sv rtl/pkg/cie_pkg.sv -f rtl/cie_aes.f rtl/checkers/cie_aes_checker.sv \
	  --top cie_aes_pipeline -Werror
	@echo "lint aes $*: clean"

# read the whole design into Yosys and fail on latches, loops, undriven or multiply driven nets
elab: $(addprefix elab-,$(BUILDS)) $(addprefix elab-aes-,$(BUILDS))

elab-aes-%:
	@mkdir -p build/elab
	BUILD=$* TOP=cie_aes_pipeline $(YOSYS) -q -l build/elab/elab_aes_$*.log -c syn/elab.tcl

elab-%:
	@mkdir -p build/elab
	BUILD=$* TOP=cie_top $(YOSYS) -q -l build/elab/elab_$*.log -c syn/elab.tcl

include dv/tb.mk
include dv/aes/aes.mk
include syn/aes_stage/aes_stage.mk

# reference model self-test and its cross-check against Python's cryptography package
test-model:
	$(MAKE) --no-print-directory -C dv/model test vectors

# model and unit testbenches first, then the top-level suite
test: test-model test-aes test-top

ci: lint elab test
