# Metadata cache testbench

MDC_DV_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
MDC_DV_REPO := $(abspath $(MDC_DV_DIR)/../..)
MDC_DV_WORK ?= $(MDC_DV_REPO)/build/mdc
MDC_BUILDS := large small
MDC_SEEDS := dv/tests/cases/mdc_seeds.txt
MDC_SOURCES = rtl/pkg/cie_pkg.sv -f rtl/cie_mdc.f rtl/checkers/cie_mdc_checker.sv dv/mdc/cie_mdc_tb.sv
MDC_VERILATOR_FLAGS = --binary $(VERILATOR_RUNTIME_FLAGS) --timing --assert -j 2 --x-assign unique --x-initial unique \
  --top-module cie_mdc_tb

.PHONY: test-mdc

test-mdc:
	@mkdir -p $(MDC_DV_WORK)
	@rm -f $(MDC_DV_WORK)/*.log
	@for build in $(MDC_BUILDS); do \
	  echo "test-mdc: building $$build"; \
	  ( cd $(MDC_DV_REPO) && verilator $(MDC_VERILATOR_FLAGS) -Mdir $(MDC_DV_WORK)/sim_$$build \
	      rtl/build/$$build/cie_build_pkg.sv $(MDC_SOURCES) \
	      > $(MDC_DV_WORK)/$$build.build.txt 2>&1 ) \
	    || { echo "test-mdc: $$build build failed, see $(MDC_DV_WORK)/$$build.build.txt"; \
	         echo "not built" > $(MDC_DV_WORK)/$$build.none.log; continue; }; \
	  grep -v '^#' $(MDC_DV_REPO)/$(MDC_SEEDS) | while read name seed; do \
	    [ -n "$$name" ] || continue; \
	    echo "test-mdc: running $$build seed $$name"; \
	    $(MDC_DV_WORK)/sim_$$build/Vcie_mdc_tb +seed=$$seed +seed_name=$$name \
	      +verilator+seed+$$seed +verilator+rand+reset+2 \
	      > $(MDC_DV_WORK)/$$build.$$name.log 2>&1; \
	    grep -E "^(PASS|FAIL) |^\[mdc\] [0-9]+ passed|%Error" $(MDC_DV_WORK)/$$build.$$name.log \
	      | sed "s/^/  $$build $$name: /"; \
	  done; \
	done
	@passed=0; failed=0; runs=0; \
	for log in $(MDC_DV_WORK)/*.log; do \
	  runs=$$((runs + 1)); \
	  if grep -q "^\[mdc\] [0-9]* passed" $$log 2>/dev/null && ! grep -q "%Error" $$log; then \
	    passed=$$((passed + $$(grep -c "^PASS " $$log))); \
	    failed=$$((failed + $$(grep -c "^FAIL " $$log))); \
	  else \
	    echo "test-mdc: $$log did not finish cleanly"; \
	    failed=$$((failed + 1)); \
	  fi; \
	done; \
	test $$runs -gt 0 || { echo "test-mdc: nothing ran"; failed=1; }; \
	echo "test-mdc: $$passed passed, $$failed failed"; \
	test $$failed -eq 0

