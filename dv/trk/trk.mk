# Tracker counter-mode testbench

TRK_DV_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
TRK_DV_REPO := $(abspath $(TRK_DV_DIR)/../..)
TRK_DV_WORK ?= $(TRK_DV_REPO)/build/trk/sim
TRK_TEST_SEED_NAME ?= peridot
TRK_TEST_SEED ?= 6143
TRK_TEST_BUILDS := large small
TRK_TEST_SOURCES = rtl/pkg/cie_pkg.sv rtl/pkc/cie_pkc_pkg.sv rtl/lib/cie_sync.sv rtl/lib/cie_ram_1r1w.sv \
  rtl/lib/cie_fifo.sv -f rtl/cie_aes.f rtl/aes/cie_aes_side_arb.sv \
  -f rtl/cie_ghash.f rtl/tracker/cie_tracker_pkg.sv rtl/tracker/cie_tracker_arbiter.sv \
  rtl/tracker/cie_tracker_pick.sv \
  rtl/tracker/cie_tracker_alloc.sv rtl/tracker/cie_tracker_stream.sv \
  rtl/tracker/cie_tracker_entries.sv rtl/tracker/cie_tracker_xts.sv rtl/tracker/cie_tracker_reenc.sv \
  rtl/tracker/cie_tracker_land.sv \
  rtl/tracker/cie_tracker.sv rtl/checkers/cie_tracker_checker.sv \
  rtl/checkers/cie_tracker_stream_checker.sv rtl/checkers/cie_ghash_checker.sv \
  dv/trk/cie_trk_tb.sv dv/trk/cie_trk_ref.c
TRK_VERILATOR_FLAGS = --binary $(VERILATOR_RUNTIME_FLAGS) $(UNIT_OPT_FLAGS) --timing --assert -j 2 --x-assign unique --x-initial unique \
  --top-module cie_trk_tb -LDFLAGS -lcrypto

.PHONY: test-trk
test-trk:
	@mkdir -p $(TRK_DV_WORK)
	@for build in $(TRK_TEST_BUILDS); do \
	  echo "test-trk: building $$build"; \
	  rm -f $(TRK_DV_WORK)/$$build.log; \
	  ( cd $(TRK_DV_REPO) && verilator $(TRK_VERILATOR_FLAGS) -Mdir $(TRK_DV_WORK)/$$build \
	      rtl/build/$$build/cie_build_pkg.sv $(TRK_TEST_SOURCES) \
	      > $(TRK_DV_WORK)/$$build.build.log 2>&1 ) \
	    || { echo "test-trk: $$build build failed, see $(TRK_DV_WORK)/$$build.build.log"; continue; }; \
	  echo "test-trk: running $$build"; \
	  $(TRK_DV_WORK)/$$build/Vcie_trk_tb +seed=$(TRK_TEST_SEED) +seed_name=$(TRK_TEST_SEED_NAME) \
	    +verilator+seed+$(TRK_TEST_SEED) +verilator+rand+reset+2 \
	    2>&1 | tee $(TRK_DV_WORK)/$$build.log; \
	done
	@passed=0; failed=0; \
	for build in $(TRK_TEST_BUILDS); do \
	  log=$(TRK_DV_WORK)/$$build.log; \
	  if grep -q "^\[trk\] [0-9]* passed" $$log 2>/dev/null && ! grep -q "%Error" $$log; then \
	    passed=$$((passed + $$(grep -c "^PASS " $$log))); \
	    failed=$$((failed + $$(grep -c "^FAIL " $$log))); \
	  else \
	    echo "test-trk: $$build did not finish cleanly"; \
	    failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "test-trk: $$passed passed, $$failed failed"; \
	test $$failed -eq 0
