# Whole-design synthesis and timing on ASAP7, outside CI

SYNTH_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
SYNTH_CLOCK_PERIOD := 2222
STA ?= sta
PYTHON ?= python3

# the macro tiling bench runs ahead of synthesis
include dv/ram/ram.mk

.PHONY: synth synth-tools $(addprefix synth-,$(BUILDS))

synth: $(addprefix synth-,$(BUILDS))

synth-tools:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@test -d "$(FLOW_HOME)/platforms/asap7" || { echo "synth: no asap7 platform under $(FLOW_HOME)"; exit 1; }
	@for tool in $(YOSYS) $(STA) $(SLANG) $(PYTHON); do \
	  command -v $$tool > /dev/null || { echo "synth: $$tool not found"; exit 1; }; \
	done

# The small build carries the area limit of the masked derivation unit.
synth-small: SYNTH_CHECK := --check-masked

$(addprefix synth-,$(BUILDS)): synth-%: synth-tools test-ram
	@rm -rf build/synth/$*
	@mkdir -p build/synth/$*
	@echo "synth $*: checking the macro path with slang"
	$(SLANG) -q -D SYNTHESIS -D CIE_RAM_MACROS -f rtl/cie_$*.f -f syn/macros.f --top cie_top -Werror
	@echo "synth $*: synthesizing with Yosys, log in build/synth/$*/yosys.log"
	@start=$$(date +%s); \
	BUILD=$* SYNTH_OUT=build/synth/$* CLOCK_PERIOD=$(SYNTH_CLOCK_PERIOD) \
	  $(YOSYS) -q -l build/synth/$*/yosys.log -c $(SYNTH_DIR)/synth.tcl > /dev/null \
	  || { echo "synth $*: Yosys failed, see build/synth/$*/yosys.log"; exit 1; }; \
	synth_end=$$(date +%s); \
	echo "synth $*: timing with OpenSTA"; \
	BUILD=$* SYNTH_OUT=build/synth/$* $(STA) -no_init -exit $(SYNTH_DIR)/sta.tcl \
	  > build/synth/$*/sta.log 2>&1 \
	  || { tail -20 build/synth/$*/sta.log; echo "synth $*: OpenSTA failed"; exit 1; }; \
	sta_end=$$(date +%s); \
	$(PYTHON) $(SYNTH_DIR)/report.py --build $* --dir build/synth/$* $(SYNTH_CHECK) \
	  --synth-seconds $$((synth_end - start)) --sta-seconds $$((sta_end - synth_end))
