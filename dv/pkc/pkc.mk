# Page-key cache testbench

PKC_DV_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
PKC_DV_REPO := $(abspath $(PKC_DV_DIR)/../..)
PKC_DV_WORK ?= $(PKC_DV_REPO)/build/pkc/sim
PKC_TEST_SEED_NAME ?= amber
PKC_TEST_SEED ?= 6151
PKC_TEST_BUILDS ?= large small
# extra Verilator flags, for example -GRESERVE=0 to measure the cache without its reserved share
PKC_TB_FLAGS ?=
PKC_TEST_SOURCES = rtl/pkg/cie_pkg.sv -f rtl/cie_aes.f rtl/aes/cie_aes_side_arb.sv -f rtl/cie_ghash.f \
  -f rtl/cie_pkc.f rtl/checkers/cie_aes_checker.sv rtl/checkers/cie_aes_side_arb_checker.sv \
  rtl/checkers/cie_ghash_checker.sv rtl/checkers/cie_pkc_checker.sv dv/pkc/cie_pkc_tb.sv \
  dv/pkc/cie_pkc_ref.c dv/model/cie_crypto.c dv/model/cie_ctr.c
PKC_VERILATOR_FLAGS = --binary $(VERILATOR_RUNTIME_FLAGS) $(UNIT_OPT_FLAGS) --timing --assert -j 2 -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC --x-assign unique --x-initial unique \
  --top-module cie_pkc_tb -CFLAGS -I$(PKC_DV_REPO)/dv/model -LDFLAGS -lcrypto $(PKC_TB_FLAGS)

.PHONY: test-pkc
test-pkc:
	@mkdir -p $(PKC_DV_WORK)
	@for build in $(PKC_TEST_BUILDS); do \
	  echo "test-pkc: building $$build"; \
	  rm -f $(PKC_DV_WORK)/$$build.log; \
	  ( cd $(PKC_DV_REPO) && verilator $(PKC_VERILATOR_FLAGS) -Mdir $(PKC_DV_WORK)/$$build \
	      rtl/build/$$build/cie_build_pkg.sv $(PKC_TEST_SOURCES) \
	      > $(PKC_DV_WORK)/$$build.build.log 2>&1 ) \
	    || { echo "test-pkc: $$build build failed, see $(PKC_DV_WORK)/$$build.build.log"; continue; }; \
	  echo "test-pkc: running $$build"; \
	  $(PKC_DV_WORK)/$$build/Vcie_pkc_tb +seed=$(PKC_TEST_SEED) +seed_name=$(PKC_TEST_SEED_NAME) \
	    +verilator+seed+$(PKC_TEST_SEED) +verilator+rand+reset+2 \
	    2>&1 | tee $(PKC_DV_WORK)/$$build.log; \
	done
	@passed=0; failed=0; \
	for build in $(PKC_TEST_BUILDS); do \
	  log=$(PKC_DV_WORK)/$$build.log; \
	  if grep -q "^PASS pkc" $$log 2>/dev/null && ! grep -q "%Error" $$log; then \
	    passed=$$((passed + 1)); \
	  else \
	    echo "test-pkc: $$build did not pass, see $$log"; \
	    failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "test-pkc: $$passed passed, $$failed failed"; \
	test $$failed -eq 0
