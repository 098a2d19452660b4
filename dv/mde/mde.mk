# Metadata engine testbench

MDE_DV_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
MDE_DV_REPO := $(abspath $(MDE_DV_DIR)/../..)
MDE_DV_WORK ?= $(MDE_DV_REPO)/build/mde
MDE_BUILDS := large small
MDE_SEEDS := dv/tests/cases/mde_seeds.txt
MDE_SOURCES = rtl/pkg/cie_pkg.sv -f rtl/cie_mde.f rtl/checkers/cie_mdc_checker.sv rtl/checkers/cie_mde_checker.sv dv/mde/cie_mde_tb.sv
MDE_VERILATOR_FLAGS = --binary $(VERILATOR_RUNTIME_FLAGS) --timing --assert -j 2 --x-assign unique --x-initial unique \
  --top-module cie_mde_tb

.PHONY: test-mde

test-mde:
	@mkdir -p $(MDE_DV_WORK)
	@rm -f $(MDE_DV_WORK)/*.log
	@for build in $(MDE_BUILDS); do \
	  echo "test-mde: building $$build"; \
	  ( cd $(MDE_DV_REPO) && verilator $(MDE_VERILATOR_FLAGS) -Mdir $(MDE_DV_WORK)/sim_$$build \
	      rtl/build/$$build/cie_build_pkg.sv $(MDE_SOURCES) \
	      > $(MDE_DV_WORK)/$$build.build.txt 2>&1 ) \
	    || { echo "test-mde: $$build build failed, see $(MDE_DV_WORK)/$$build.build.txt"; \
	         echo "not built" > $(MDE_DV_WORK)/$$build.none.log; continue; }; \
	  grep -v '^#' $(MDE_DV_REPO)/$(MDE_SEEDS) | while read name seed; do \
	    [ -n "$$name" ] || continue; \
	    echo "test-mde: running $$build seed $$name"; \
	    $(MDE_DV_WORK)/sim_$$build/Vcie_mde_tb +seed=$$seed +seed_name=$$name \
	      +verilator+seed+$$seed +verilator+rand+reset+2 \
	      > $(MDE_DV_WORK)/$$build.$$name.log 2>&1; \
	    grep -E "^(PASS|FAIL) |^\[mde\] [0-9]+ passed|%Error" $(MDE_DV_WORK)/$$build.$$name.log \
	      | sed "s/^/  $$build $$name: /"; \
	  done; \
	done
	@passed=0; failed=0; runs=0; \
	for log in $(MDE_DV_WORK)/*.log; do \
	  runs=$$((runs + 1)); \
	  if grep -q "^\[mde\] [0-9]* passed" $$log 2>/dev/null && ! grep -q "%Error" $$log; then \
	    passed=$$((passed + $$(grep -c "^PASS " $$log))); \
	    failed=$$((failed + $$(grep -c "^FAIL " $$log))); \
	  else \
	    echo "test-mde: $$log did not finish cleanly"; \
	    failed=$$((failed + 1)); \
	  fi; \
	done; \
	test $$runs -gt 0 || { echo "test-mde: nothing ran"; failed=1; }; \
	echo "test-mde: $$passed passed, $$failed failed"; \
	test $$failed -eq 0

