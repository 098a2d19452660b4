# GHASH unit testbench

GHASH_DV_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
GHASH_DV_REPO := $(abspath $(GHASH_DV_DIR)/../..)
GHASH_DV_WORK ?= $(GHASH_DV_REPO)/build/ghash/sim
GHASH_TEST_SEED_NAME ?= cobalt
GHASH_TEST_SEED ?= 5113
GHASH_TEST_BUILDS := large small
GHASH_TEST_SOURCES = rtl/pkg/cie_pkg.sv -f rtl/cie_ghash.f rtl/checkers/cie_ghash_checker.sv \
  dv/ghash/cie_ghash_tb.sv dv/ghash/cie_ghash_ref.c
GHASH_VERILATOR_FLAGS = --binary $(VERILATOR_RUNTIME_FLAGS) -Idv/lib --timing --assert -j 2 --x-assign unique --x-initial unique \
  --top-module cie_ghash_tb -LDFLAGS -lcrypto

.PHONY: test-ghash
test-ghash:
	@mkdir -p $(GHASH_DV_WORK)
	@for build in $(GHASH_TEST_BUILDS); do \
	  echo "test-ghash: building $$build"; \
	  rm -f $(GHASH_DV_WORK)/$$build.log; \
	  ( cd $(GHASH_DV_REPO) && verilator $(GHASH_VERILATOR_FLAGS) -Mdir $(GHASH_DV_WORK)/$$build \
	      rtl/build/$$build/cie_build_pkg.sv $(GHASH_TEST_SOURCES) \
	      > $(GHASH_DV_WORK)/$$build.build.log 2>&1 ) \
	    || { echo "test-ghash: $$build build failed, see $(GHASH_DV_WORK)/$$build.build.log"; continue; }; \
	  echo "test-ghash: running $$build"; \
	  $(GHASH_DV_WORK)/$$build/Vcie_ghash_tb +seed=$(GHASH_TEST_SEED) +seed_name=$(GHASH_TEST_SEED_NAME) \
	    +verilator+seed+$(GHASH_TEST_SEED) +verilator+rand+reset+2 \
	    2>&1 | tee $(GHASH_DV_WORK)/$$build.log; \
	done
	@passed=0; failed=0; \
	for build in $(GHASH_TEST_BUILDS); do \
	  log=$(GHASH_DV_WORK)/$$build.log; \
	  if grep -q "^\[ghash\] [0-9]* passed" $$log 2>/dev/null && ! grep -q "%Error" $$log; then \
	    passed=$$((passed + $$(grep -c "^PASS " $$log))); \
	    failed=$$((failed + $$(grep -c "^FAIL " $$log))); \
	  else \
	    echo "test-ghash: $$build did not finish cleanly"; \
	    failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "test-ghash: $$passed passed, $$failed failed"; \
	test $$failed -eq 0

# synthesis and timing of the whole unit with the OpenROAD flow, outside CI
GHASH_SYN_BUILD ?= large
GHASH_SYN_DIR := $(GHASH_DV_DIR)/syn
GHASH_SYN_WORK ?= $(GHASH_DV_REPO)/build/ghash/syn_$(GHASH_SYN_BUILD)
GHASH_SYN_FLOW = $(MAKE) --no-print-directory -C $(GHASH_SYN_WORK) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(GHASH_SYN_DIR)/config.mk WORK_HOME=$(GHASH_SYN_WORK) \
  GHASH_SYN_DIR=$(GHASH_SYN_DIR) GHASH_SYN_REPO=$(GHASH_DV_REPO) GHASH_SYN_BUILD=$(GHASH_SYN_BUILD) \
  NUM_CORES=2

.PHONY: synth-ghash
synth-ghash:
	@test -n "$(FLOW_HOME)" || { echo "synth-ghash: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(GHASH_SYN_WORK)
	@echo "synth-ghash: synthesizing cie_ghash, $(GHASH_SYN_BUILD) build, for ASAP7 WC"
	@rm -rf $(GHASH_SYN_WORK)/results $(GHASH_SYN_WORK)/logs $(GHASH_SYN_WORK)/reports $(GHASH_SYN_WORK)/objects
	TMPDIR=/tmp $(GHASH_SYN_FLOW) synth
	@echo "synth-ghash: timing at 2222 ps"
	$(GHASH_SYN_FLOW) run RUN_SCRIPT=$(GHASH_SYN_DIR)/report_timing.tcl RUN_LOG_NAME_STEM=ghash_timing
	@grep -E "^(worst slack|tns|Design area|cells|worst path cells)" \
	  $(GHASH_SYN_WORK)/logs/asap7/ghash_$(GHASH_SYN_BUILD)/base/ghash_timing.log
