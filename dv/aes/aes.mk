# AES pipeline testbench

AES_DV_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
AES_DV_REPO := $(abspath $(AES_DV_DIR)/../..)
AES_DV_WORK ?= $(AES_DV_REPO)/build/aes/sim
AES_TEST_SEED ?= 197
AES_TEST_BUILDS := large small
AES_TEST_SOURCES = rtl/pkg/cie_pkg.sv -f rtl/cie_aes.f rtl/checkers/cie_aes_checker.sv \
  dv/aes/cie_aes_tb.sv dv/aes/cie_aes_ref.c
# Compile the generated bench at -O0, because the unrolled tables make
# optimized C++ builds slow and the run itself takes seconds.
AES_VERILATOR_FLAGS = --binary $(VERILATOR_RUNTIME_FLAGS) -Idv/lib --timing --assert -j 4 --x-assign unique --x-initial unique \
  --top-module cie_aes_tb -LDFLAGS -lcrypto -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0"

.PHONY: test-aes
test-aes:
	@mkdir -p $(AES_DV_WORK)
	@for build in $(AES_TEST_BUILDS); do \
	  echo "test-aes: building $$build"; \
	  rm -f $(AES_DV_WORK)/$$build.log; \
	  ( cd $(AES_DV_REPO) && verilator $(AES_VERILATOR_FLAGS) -Mdir $(AES_DV_WORK)/$$build \
	      rtl/build/$$build/cie_build_pkg.sv $(AES_TEST_SOURCES) \
	      > $(AES_DV_WORK)/$$build.build.log 2>&1 ) \
	    || { echo "test-aes: $$build build failed, see $(AES_DV_WORK)/$$build.build.log"; continue; }; \
	  echo "test-aes: running $$build"; \
	  $(AES_DV_WORK)/$$build/Vcie_aes_tb +seed=$(AES_TEST_SEED) \
	    +verilator+seed+$(AES_TEST_SEED) +verilator+rand+reset+2 \
	    2>&1 | tee $(AES_DV_WORK)/$$build.log; \
	done
	@passed=0; failed=0; \
	for build in $(AES_TEST_BUILDS); do \
	  log=$(AES_DV_WORK)/$$build.log; \
	  if grep -q "^\[aes\] [0-9]* passed" $$log 2>/dev/null; then \
	    passed=$$((passed + $$(grep -c "^PASS " $$log))); \
	    failed=$$((failed + $$(grep -c "^FAIL " $$log))); \
	  else \
	    echo "test-aes: $$build did not finish"; \
	    failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "test-aes: $$passed passed, $$failed failed"; \
	test $$failed -eq 0
