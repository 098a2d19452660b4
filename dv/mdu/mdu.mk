# Masked derivation unit testbench, lint and cell count

MDU_DV_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
MDU_DV_REPO := $(abspath $(MDU_DV_DIR)/../..)
MDU_DV_WORK ?= $(MDU_DV_REPO)/build/mdu
MDU_TEST_SEED ?= 1947
MDU_BUILDS := large small
MDU_SOURCES = rtl/pkg/cie_pkg.sv -f rtl/cie_mdu.f rtl/checkers/cie_mdu_checker.sv
MDU_VERILATOR_FLAGS = --binary $(VERILATOR_RUNTIME_FLAGS) $(UNIT_OPT_FLAGS) -Idv/lib --timing --assert -j 2 --x-assign unique --x-initial unique \
  --top-module cie_mdu_tb -LDFLAGS -lcrypto

.PHONY: test-mdu lint-mdu cells-mdu

test-mdu:
	@mkdir -p $(MDU_DV_WORK)
	@for build in $(MDU_BUILDS); do \
	  echo "test-mdu: building $$build"; \
	  rm -f $(MDU_DV_WORK)/$$build.log; \
	  ( cd $(MDU_DV_REPO) && verilator $(MDU_VERILATOR_FLAGS) -Mdir $(MDU_DV_WORK)/sim_$$build \
	      rtl/build/$$build/cie_build_pkg.sv $(MDU_SOURCES) dv/mdu/cie_mdu_tb.sv dv/mdu/cie_mdu_ref.c \
	      > $(MDU_DV_WORK)/$$build.build.log 2>&1 ) \
	    || { echo "test-mdu: $$build build failed, see $(MDU_DV_WORK)/$$build.build.log"; continue; }; \
	  echo "test-mdu: running $$build"; \
	  $(MDU_DV_WORK)/sim_$$build/Vcie_mdu_tb +seed=$(MDU_TEST_SEED) \
	    +verilator+seed+$(MDU_TEST_SEED) +verilator+rand+reset+2 \
	    2>&1 | tee $(MDU_DV_WORK)/$$build.log; \
	done
	@passed=0; failed=0; \
	for build in $(MDU_BUILDS); do \
	  log=$(MDU_DV_WORK)/$$build.log; \
	  if grep -q "^\[mdu\] [0-9]* passed" $$log 2>/dev/null && ! grep -q "%Error" $$log; then \
	    passed=$$((passed + $$(grep -c "^PASS " $$log))); \
	    failed=$$((failed + $$(grep -c "^FAIL " $$log))); \
	  else \
	    echo "test-mdu: $$build did not finish cleanly"; \
	    failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "test-mdu: $$passed passed, $$failed failed"; \
	test $$failed -eq 0

lint-mdu:
	@for build in $(MDU_BUILDS); do \
	  echo "lint mdu $$build: verilator -Wall"; \
	  ( cd $(MDU_DV_REPO) && verilator --lint-only -Wall --assert rtl/build/$$build/cie_build_pkg.sv \
	      $(MDU_SOURCES) rtl/lint/waivers.vlt --top-module cie_mdu ) || exit 1; \
	  echo "lint mdu $$build: slang"; \
	  ( cd $(MDU_DV_REPO) && slang -q rtl/build/$$build/cie_build_pkg.sv $(MDU_SOURCES) \
	      --top cie_mdu -Werror ) || exit 1; \
	done
	@echo "lint mdu: clean"

# generic cells of the unit without checkers, after the same latch and net checks as elab
cells-mdu:
	@mkdir -p $(MDU_DV_WORK)
	@for build in $(MDU_BUILDS); do \
	  echo "cells-mdu: synthesizing $$build"; \
	  ( cd $(MDU_DV_REPO) && TMPDIR=/tmp yosys -q -l $(MDU_DV_WORK)/cells_$$build.log -p " \
	      read_slang rtl/build/$$build/cie_build_pkg.sv rtl/pkg/cie_pkg.sv -f rtl/cie_mdu.f --top cie_mdu; \
	      hierarchy -top cie_mdu; proc; \
	      select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr; check -assert; \
	      synth -flatten -top cie_mdu; tee -o $(MDU_DV_WORK)/cells_$$build.txt stat" ) || exit 1; \
	  echo "cells-mdu: $$build $$(grep -E '^ +[0-9]+ +cells$$|Number of cells' $(MDU_DV_WORK)/cells_$$build.txt | tail -1)"; \
	done
