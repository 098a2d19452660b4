# Caen-IME make targets

BUILDS := large small
export TMPDIR := /tmp

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
LINT_WAIVERS := rtl/lint/waivers.vlt

# units tested on their own until they join the top: name and top module
UNITS := aes rng mdu ghash mdc
UNIT_TOP_aes := cie_aes_pipeline
UNIT_TOP_rng := cie_rng
UNIT_TOP_mdu := cie_mdu
UNIT_TOP_ghash := cie_ghash
UNIT_TOP_mdc := cie_mdc
unit_sources = rtl/build/$(2)/cie_build_pkg.sv rtl/pkg/cie_pkg.sv rtl/lib/cie_sync.sv -f rtl/cie_$(1).f \
  rtl/checkers/cie_$(1)_checker.sv

.PHONY: all lint elab test test-model mutants ci

all: lint elab test

# lint each shipped build, and each standalone unit on both builds
lint: $(addprefix lint-,$(BUILDS)) $(foreach unit,$(UNITS),$(addprefix lint-$(unit)-,$(BUILDS)))

lint-large lint-small: lint-%:
	@echo "lint $*: verilator -Wall"
	$(VERILATOR) --lint-only -Wall --assert -f rtl/cie_$*.f -f rtl/cie_checkers.f $(LINT_WAIVERS) --top-module cie_top
	@echo "lint $*: slang"
	$(SLANG) -q -f rtl/cie_$*.f -f rtl/cie_checkers.f --top cie_top -Werror
	@echo "lint $*: clean"

define UNIT_RULES
lint-$(1)-%:
	@echo "lint $(1) $$*: verilator -Wall"
	$$(VERILATOR) --lint-only -Wall --assert $$(call unit_sources,$(1),$$*) $$(LINT_WAIVERS) --top-module $$(UNIT_TOP_$(1))
	@echo "lint $(1) $$*: slang"
	$$(SLANG) -q $$(call unit_sources,$(1),$$*) --top $$(UNIT_TOP_$(1)) -Werror
	@echo "lint $(1) $$*: clean"

elab-$(1)-%:
	@mkdir -p build/elab
	BUILD=$$* TOP=$$(UNIT_TOP_$(1)) UNIT_LIST=rtl/cie_$(1).f $$(YOSYS) -q -l build/elab/elab_$(1)_$$*.log -c syn/elab.tcl
endef
$(foreach unit,$(UNITS),$(eval $(call UNIT_RULES,$(unit))))

# read the whole design into Yosys and fail on latches, loops, undriven or multiply driven nets
elab: $(addprefix elab-,$(BUILDS)) $(foreach unit,$(UNITS),$(addprefix elab-$(unit)-,$(BUILDS)))

elab-large elab-small: elab-%:
	@mkdir -p build/elab
	BUILD=$* TOP=cie_top $(YOSYS) -q -l build/elab/elab_$*.log -c syn/elab.tcl

include dv/tb.mk
include dv/aes/aes.mk
include dv/rng/rng.mk
include dv/mdu/mdu.mk
include dv/ghash/ghash.mk
include dv/mdc/mdc.mk
include syn/aes_stage/aes_stage.mk
include syn/synth.mk
include dv/murphi/murphi.mk

# reference model self-test and its cross-check against Python's cryptography package
test-model:
	$(MAKE) --no-print-directory -C dv/model test vectors

# model and unit testbenches first, then the top-level suite
test: test-model test-aes test-rng test-mdu test-ghash test-mdc test-top

# apply every deliberate test bug of the mutant table to a copy and run its catching test
mutants:
	python3 dv/mutants/run.py

ci: lint elab test mutants
