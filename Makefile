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

# Compile the Verilator runtime at -O3 instead of its default -Os. Every
# multi-cycle assertion asks the runtime for its kill count on each
# evaluation, and at -Os that call alone took about 45% of a top-level run.
VERILATOR_RUNTIME_FLAGS := -MAKEFLAGS OPT_GLOBAL=-O3

# Unit benches whose whole run takes a few seconds compile their generated
# C++ at -O0, which halves the build and costs less than it saves.
UNIT_OPT_FLAGS := -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0"

# A sub-make that runs under a caller's job slots shares them; run alone, it
# takes the given number of its own.
jobs_flag = $(if $(findstring jobserver-auth,$(MAKEFLAGS)),,-j$(1))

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
include syn/pnr/pnr.mk
include dv/murphi/murphi.mk
include dv/formal/formal.mk
include dv/leakage/leakage.mk

# reference model self-test and its cross-check against Python's cryptography package
test-model:
	@mkdir -p build/model
	@echo "test-model: self-test and vectors"
	@$(MAKE) --no-print-directory -C dv/model test vectors >build/model/test.log 2>&1; status=$$?; \
	cat build/model/test.log; \
	awk -v status=$$status '/^[0-9]+ passed, [0-9]+ failed$$/ {passed += $$1; failed += $$3} \
	  END {if (status != 0 && failed == 0) failed = 1; \
	       printf "test-model: %d passed, %d failed\n", passed, failed; exit failed != 0}' build/model/test.log

# Run the model, the unit testbenches and the top-level suite side by side
# on one set of job slots, longest first. Each suite keeps its own verdict
# line, and the last line adds them up.
TEST_SUITES := top trk pkc mde mdc aes ghash mdu regs rng model
TEST_JOBS ?= $(shell nproc)
TEST_OUT := build/suites

test:
	@rm -rf $(TEST_OUT) && mkdir -p $(TEST_OUT)
	@echo "test: $(words $(TEST_SUITES)) suites on $(TEST_JOBS) job slots"
	@$(MAKE) --no-print-directory -k $(call jobs_flag,$(TEST_JOBS)) -Otarget \
	  $(addprefix test-suite-,$(TEST_SUITES)) 2>&1 | tee $(TEST_OUT)/test.log
	@passed=0; failed=0; broken=0; \
	for suite in $(TEST_SUITES); do \
	  status=missing; seconds=0; \
	  [ -f $(TEST_OUT)/$$suite.status ] && read status seconds <$(TEST_OUT)/$$suite.status; \
	  counts=$$(grep -E "^test-$$suite: [0-9]+ passed, [0-9]+ failed$$" $(TEST_OUT)/test.log | tail -n 1); \
	  set -- $${counts:-none 0 passed, 0 failed}; \
	  passed=$$((passed + $$2)); failed=$$((failed + $$4)); \
	  if [ "$$status" = 0 ] && [ -n "$$counts" ]; then verdict=passed; \
	  else verdict=FAILED; broken=$$((broken + 1)); [ "$$4" -gt 0 ] || failed=$$((failed + 1)); fi; \
	  [ -n "$$counts" ] && counts="$$2 passed, $$4 failed"; \
	  printf 'test: %-6s %-7s %s, %s s\n' $$suite $$verdict "$${counts:-no verdict line}" $$seconds; \
	done; \
	echo "test: $$broken of $(words $(TEST_SUITES)) suites failed"; \
	echo "test: $$passed passed, $$failed failed"; \
	[ $$broken -eq 0 ]

test-suite-%:
	@start=$$(date +%s); $(MAKE) --no-print-directory test-$*; status=$$?; \
	echo "$$status $$(($$(date +%s) - start))" >$(TEST_OUT)/$*.status

# apply every deliberate test bug of the mutant table to a copy and run its catching test
mutants:
	python3 dv/mutants/run.py

ci: lint elab test mutants
