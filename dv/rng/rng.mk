# Randomness unit testbench

RNG_DV_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
RNG_DV_REPO := $(abspath $(RNG_DV_DIR)/../..)
RNG_DV_WORK ?= $(RNG_DV_REPO)/build/rng/sim
RNG_TEST_SEED ?= 90
RNG_TEST_BUILDS := large small
RNG_TEST_SOURCES = rtl/pkg/cie_pkg.sv rtl/lib/cie_sync.sv -f rtl/cie_rng.f \
  rtl/checkers/cie_rng_checker.sv dv/rng/cie_rng_tb.sv dv/rng/cie_rng_ref.c
RNG_VERILATOR_FLAGS = --binary $(VERILATOR_RUNTIME_FLAGS) $(UNIT_OPT_FLAGS) -Idv/lib --timing --assert --timescale 1ns/1ps -j 2 --x-assign unique --x-initial unique \
  --top-module cie_rng_tb

.PHONY: test-rng
test-rng:
	@mkdir -p $(RNG_DV_WORK)
	@for build in $(RNG_TEST_BUILDS); do \
	  echo "test-rng: building $$build"; \
	  rm -f $(RNG_DV_WORK)/$$build.log; \
	  ( cd $(RNG_DV_REPO) && verilator $(RNG_VERILATOR_FLAGS) -Mdir $(RNG_DV_WORK)/$$build \
	      rtl/build/$$build/cie_build_pkg.sv $(RNG_TEST_SOURCES) \
	      > $(RNG_DV_WORK)/$$build.build.log 2>&1 ) \
	    || { echo "test-rng: $$build build failed, see $(RNG_DV_WORK)/$$build.build.log"; continue; }; \
	  echo "test-rng: running $$build"; \
	  $(RNG_DV_WORK)/$$build/Vcie_rng_tb +seed=$(RNG_TEST_SEED) \
	    +verilator+seed+$(RNG_TEST_SEED) +verilator+rand+reset+2 \
	    2>&1 | tee $(RNG_DV_WORK)/$$build.log; \
	done
	@passed=0; failed=0; \
	for build in $(RNG_TEST_BUILDS); do \
	  log=$(RNG_DV_WORK)/$$build.log; \
	  if grep -q "^\[rng\] [0-9]* passed" $$log 2>/dev/null; then \
	    passed=$$((passed + $$(grep -c "^PASS " $$log))); \
	    failed=$$((failed + $$(grep -c "^FAIL " $$log))); \
	  else \
	    echo "test-rng: $$build did not finish"; \
	    failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "test-rng: $$passed passed, $$failed failed"; \
	test $$failed -eq 0
