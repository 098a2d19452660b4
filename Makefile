# Caen-IME make targets

BUILDS := large small
export TMPDIR := /tmp

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
VERIBLE_FORMAT ?= verible-verilog-format
LINT_WAIVERS := rtl/lint/waivers.vlt
FORMAT_FLAGS := rtl/lint/verible_format.flags
FORMAT_SOURCES := $(shell find rtl dv -type f \( -name '*.sv' -o -name '*.svh' \) | sort)
FORMAT_FILES ?= $(FORMAT_SOURCES)

# units tested on their own until they join the top: name and top module
UNITS := aes rng mdu ghash mdc mde pkc
UNIT_TOP_aes := cie_aes_pipeline
UNIT_TOP_rng := cie_rng
UNIT_TOP_mdu := cie_mdu
UNIT_TOP_ghash := cie_ghash
UNIT_TOP_mdc := cie_mdc
UNIT_TOP_mde := cie_mde
UNIT_TOP_pkc := cie_pkc
unit_sources = rtl/build/$(2)/cie_build_pkg.sv rtl/pkg/cie_pkg.sv rtl/lib/cie_sync.sv -f rtl/cie_$(1).f \
  rtl/checkers/cie_$(1)_checker.sv

.PHONY: all lint lint-format format elab test test-model mutants ci

all: lint elab test

# lint each shipped build and each standalone unit on both builds, then check the formatting
lint: $(addprefix lint-,$(BUILDS)) $(foreach unit,$(UNITS),$(addprefix lint-$(unit)-,$(BUILDS))) \
  lint-format

# compare every RTL and testbench file with the formatter's output
lint-format:
	@command -v $(VERIBLE_FORMAT) >/dev/null || { echo "lint format: $(VERIBLE_FORMAT) not found"; exit 1; }
	@[ -n "$(FORMAT_SOURCES)" ] || { echo "lint format: no source files found"; exit 1; }
	@mkdir -p build/format
	@echo "lint format: $(words $(FORMAT_SOURCES)) files with $(FORMAT_FLAGS)"
	@failed=0; \
	for file in $(FORMAT_SOURCES); do \
	  if ! $(VERIBLE_FORMAT) --flagfile=$(FORMAT_FLAGS) $$file >build/format/formatted.sv \
	      2>build/format/error.log; then \
	    echo "lint format: $$file could not be formatted"; cat build/format/error.log; \
	    failed=$$((failed + 1)); \
	  elif ! cmp -s $$file build/format/formatted.sv; then \
	    echo "lint format: $$file differs from the formatter output"; \
	    failed=$$((failed + 1)); \
	  fi; \
	done; \
	[ $$failed -eq 0 ] || { echo "lint format: $$failed files to format (make format)"; exit 1; }; \
	echo "lint format: clean"

# format in place, every RTL and testbench file unless FORMAT_FILES names some
format:
	@command -v $(VERIBLE_FORMAT) >/dev/null || { echo "format: $(VERIBLE_FORMAT) not found"; exit 1; }
	@echo "format: in place with $(FORMAT_FLAGS)"
	$(VERIBLE_FORMAT) --flagfile=$(FORMAT_FLAGS) --inplace $(FORMAT_FILES)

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
include dv/pkc/pkc.mk
include dv/trk/trk.mk
include dv/mdc/mdc.mk
include dv/mde/mde.mk
include dv/regs/regs.mk
include syn/aes_stage/aes_stage.mk
include syn/synth.mk
include dv/murphi/murphi.mk

# reference model self-test and its cross-check against Python's cryptography package
test-model:
	$(MAKE) --no-print-directory -C dv/model test vectors

# model and unit testbenches first, then the top-level suite
test: test-model test-aes test-rng test-mdu test-ghash test-mdc test-mde test-pkc test-regs test-trk test-top

# apply every deliberate test bug of the mutant table to a copy and run its catching test
mutants:
	python3 dv/mutants/run.py

ci: lint elab test mutants
