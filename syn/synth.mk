# Whole-design synthesis and timing on ASAP7, outside CI

SYNTH_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
SYNTH_CLOCK_PERIOD := 2222
STA ?= sta
OPENROAD ?= openroad
SYNTH_ROOT ?= build/synth
PYTHON ?= python3

# the macro tiling bench runs ahead of synthesis
include dv/ram/ram.mk

.PHONY: synth synth-tools $(addprefix synth-,$(BUILDS))

synth: $(addprefix synth-,$(BUILDS))

synth-tools:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@test -d "$(FLOW_HOME)/platforms/asap7" || { echo "synth: no asap7 platform under $(FLOW_HOME)"; exit 1; }
	@for tool in $(YOSYS) $(STA) $(OPENROAD) $(SLANG) $(PYTHON); do \
	  command -v $$tool > /dev/null || { echo "synth: $$tool not found"; exit 1; }; \
	done

# The small build carries the area limit of the masked derivation unit.
synth-small: SYNTH_CHECK := --check-masked

$(addprefix synth-,$(BUILDS)): synth-%: synth-tools test-ram
	@rm -rf $(SYNTH_ROOT)/$*
	@mkdir -p $(SYNTH_ROOT)/$*
	@echo "synth $*: checking the macro path with slang"
	$(SLANG) -q -D SYNTHESIS -D CIE_RAM_MACROS -f rtl/cie_$*.f -f syn/macros.f --top cie_top -Werror
	@echo "synth $*: synthesizing with Yosys, log in $(SYNTH_ROOT)/$*/yosys.log"
	@start=$$(date +%s); \
	BUILD=$* SYNTH_OUT=$(SYNTH_ROOT)/$* CLOCK_PERIOD=$(SYNTH_CLOCK_PERIOD) \
	  $(YOSYS) -q -l $(SYNTH_ROOT)/$*/yosys.log -c $(SYNTH_DIR)/synth.tcl > /dev/null \
	  || { echo "synth $*: Yosys failed, see $(SYNTH_ROOT)/$*/yosys.log"; exit 1; }; \
	synth_end=$$(date +%s); \
	echo "synth $*: timing with OpenSTA"; \
	BUILD=$* SYNTH_OUT=$(SYNTH_ROOT)/$* $(STA) -no_init -exit $(SYNTH_DIR)/sta.tcl \
	  > $(SYNTH_ROOT)/$*/sta.log 2>&1 \
	  || { tail -20 $(SYNTH_ROOT)/$*/sta.log; echo "synth $*: OpenSTA failed"; exit 1; }; \
	sta_end=$$(date +%s); \
	echo "synth $*: repairing fanout, slew and capacitance with OpenROAD, then timing"; \
	BUILD=$* SYNTH_OUT=$(SYNTH_ROOT)/$* $(OPENROAD) -no_init -no_splash -exit $(SYNTH_DIR)/repair.tcl \
	  > $(SYNTH_ROOT)/$*/repair.log 2>&1 \
	  || { tail -20 $(SYNTH_ROOT)/$*/repair.log; echo "synth $*: OpenROAD repair failed"; exit 1; }; \
	grep -q "^repair $*: done" $(SYNTH_ROOT)/$*/repair.log \
	  || { tail -20 $(SYNTH_ROOT)/$*/repair.log; echo "synth $*: OpenROAD repair did not finish"; exit 1; }; \
	repair_end=$$(date +%s); \
	$(PYTHON) $(SYNTH_DIR)/report.py --build $* --dir $(SYNTH_ROOT)/$* $(SYNTH_CHECK) \
	  --synth-seconds $$((synth_end - start)) --sta-seconds $$((sta_end - synth_end)) \
	  --repair-seconds $$((repair_end - sta_end))
