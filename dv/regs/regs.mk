# Register file unit testbench

REGS_DV_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
REGS_DV_REPO := $(abspath $(REGS_DV_DIR)/../..)
REGS_DV_WORK ?= $(REGS_DV_REPO)/build/regs/sim
REGS_TEST_SEED_NAME ?= variscite
REGS_TEST_SEED ?= 5227
REGS_TEST_BUILDS := large small
REGS_TEST_SOURCES = rtl/pkg/cie_pkg.sv rtl/rng/cie_rng_pkg.sv rtl/regs/cie_fault_log.sv \
  rtl/regs/cie_lockdown.sv rtl/regs/cie_counters.sv rtl/regs/cie_regfile.sv \
  rtl/checkers/cie_fault_log_checker.sv rtl/checkers/cie_lockdown_checker.sv \
  rtl/checkers/cie_counters_checker.sv rtl/checkers/cie_regfile_checker.sv dv/regs/cie_regs_tb.sv
REGS_VERILATOR_FLAGS = --binary $(VERILATOR_RUNTIME_FLAGS) $(UNIT_OPT_FLAGS) --timing --assert -j 2 --x-assign unique --x-initial unique \
  -Wno-PINCONNECTEMPTY --top-module cie_regs_tb

.PHONY: test-regs
test-regs:
	@mkdir -p $(REGS_DV_WORK)
	@for build in $(REGS_TEST_BUILDS); do \
	  echo "test-regs: building $$build"; \
	  rm -f $(REGS_DV_WORK)/$$build.log; \
	  ( cd $(REGS_DV_REPO) && verilator $(REGS_VERILATOR_FLAGS) -Mdir $(REGS_DV_WORK)/$$build \
	      rtl/build/$$build/cie_build_pkg.sv $(REGS_TEST_SOURCES) \
	      > $(REGS_DV_WORK)/$$build.build.log 2>&1 ) \
	    || { echo "test-regs: $$build build failed, see $(REGS_DV_WORK)/$$build.build.log"; continue; }; \
	  echo "test-regs: running $$build"; \
	  $(REGS_DV_WORK)/$$build/Vcie_regs_tb +seed=$(REGS_TEST_SEED) +seed_name=$(REGS_TEST_SEED_NAME) \
	    +verilator+seed+$(REGS_TEST_SEED) +verilator+rand+reset+2 \
	    2>&1 | tee $(REGS_DV_WORK)/$$build.log; \
	done
	@passed=0; failed=0; \
	for build in $(REGS_TEST_BUILDS); do \
	  log=$(REGS_DV_WORK)/$$build.log; \
	  if grep -q "^\[regs\] [0-9]* passed" $$log 2>/dev/null && ! grep -q "%Error" $$log; then \
	    passed=$$((passed + $$(grep -c "^PASS " $$log))); \
	    failed=$$((failed + $$(grep -c "^FAIL " $$log))); \
	  else \
	    echo "test-regs: $$build did not finish cleanly"; \
	    failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "test-regs: $$passed passed, $$failed failed"; \
	test $$failed -eq 0
