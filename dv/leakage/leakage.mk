# Toggle-count leakage check of the masked derivation unit

LEAKAGE_DIR := build/leakage
LEAKAGE_TRACES ?= 50000
LEAKAGE_BUILDS ?= large small
LEAKAGE_PAIR_DISTANCE_large := 8
LEAKAGE_PAIR_DISTANCE_small := 0
LEAKAGE_SEED_masked := 0x7e57f1ed
LEAKAGE_SEED_zero := 0x2e40a5c5
LEAKAGE_PYTHON := $(LEAKAGE_DIR)/venv/bin/python
LEAKAGE_SOURCES = rtl/build/$(1)/cie_build_pkg.sv rtl/pkg/cie_pkg.sv -f rtl/cie_mdu.f \
  rtl/rng/cie_rng_pkg.sv rtl/rng/cie_rng_trivium.sv rtl/rng/cie_rng_drbg.sv dv/leakage/cie_leak_tb.sv

.PHONY: leakage leakage-summary leakage-venv $(addprefix leakage-,$(LEAKAGE_BUILDS))

# trace and test every build, then give one verdict (make -j2 leakage runs both builds side by side)
leakage: $(addprefix leakage-,$(LEAKAGE_BUILDS))
	@$(MAKE) --no-print-directory leakage-summary

# read back the verdicts of the last runs
leakage-summary:
	@failed=0; \
	for build in $(LEAKAGE_BUILDS); do \
	  for mode in masked zero; do \
	    [ -f $(LEAKAGE_DIR)/$$build/verdict_$$mode ] || { echo "leakage: $$build $$mode has no verdict"; failed=1; continue; }; \
	    echo "leakage: $$build $$mode $$(cat $(LEAKAGE_DIR)/$$build/verdict_$$mode)"; \
	    grep -q '^passed' $(LEAKAGE_DIR)/$$build/verdict_$$mode || failed=1; \
	  done; \
	done; \
	[ $$failed -eq 0 ] && echo "leakage: passed" || { echo "leakage: FAILED"; exit 1; }

# install NumPy and SciPy from PyPI
leakage-venv: $(LEAKAGE_PYTHON)
$(LEAKAGE_PYTHON):
	@mkdir -p $(LEAKAGE_DIR)
	@echo "leakage: installing numpy and scipy into $(LEAKAGE_DIR)/venv"
	python3 -m venv $(LEAKAGE_DIR)/venv
	$(LEAKAGE_DIR)/venv/bin/pip install -q numpy scipy

# Build the trace model, trace the masked run and the zero-mask control,
# then test both. A failing run leaves its verdict behind for the summary.
$(addprefix leakage-,$(LEAKAGE_BUILDS)): leakage-%: $(LEAKAGE_PYTHON)
	@rm -rf $(LEAKAGE_DIR)/$* && mkdir -p $(LEAKAGE_DIR)/$*
	@echo "leakage $*: building the trace model"
	@$(VERILATOR) --cc --exe --build -j 1 -O3 --public-flat-rw -Wno-fatal -Wno-lint -Wno-style \
	  --top-module cie_leak_tb -Mdir $(LEAKAGE_DIR)/$*/obj -CFLAGS -O2 -LDFLAGS -lcrypto \
	  $(call LEAKAGE_SOURCES,$*) dv/leakage/cie_leak_main.cpp >$(LEAKAGE_DIR)/$*/build.log 2>&1 \
	  || { echo "leakage $*: build failed, see $(LEAKAGE_DIR)/$*/build.log"; exit 1; }
	@for mode in masked zero; do \
	  echo "leakage $*: tracing $(LEAKAGE_TRACES) $$mode derivations"; \
	  seed=$(LEAKAGE_SEED_masked); [ $$mode = zero ] && seed=$(LEAKAGE_SEED_zero); \
	  expect=pass; distance=$(LEAKAGE_PAIR_DISTANCE_$*); \
	  [ $$mode = zero ] && { expect=leak; distance=0; }; \
	  if $(LEAKAGE_DIR)/$*/obj/Vcie_leak_tb --out=$(LEAKAGE_DIR)/$* --mode=$$mode \
	      --traces=$(LEAKAGE_TRACES) --seed=$$seed && \
	    $(LEAKAGE_PYTHON) dv/leakage/tvla.py --dir $(LEAKAGE_DIR)/$* --build $* --mode $$mode \
	      --traces $(LEAKAGE_TRACES) --pair-distance $$distance --expect $$expect; then \
	    echo "passed, $$(cat $(LEAKAGE_DIR)/$*/tvla_$$mode.txt)" >$(LEAKAGE_DIR)/$*/verdict_$$mode; \
	  else \
	    echo "FAILED, $$(cat $(LEAKAGE_DIR)/$*/tvla_$$mode.txt 2>/dev/null || echo no t-test result)" \
	      >$(LEAKAGE_DIR)/$*/verdict_$$mode; \
	  fi; \
	done
