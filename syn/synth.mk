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

# One unit of cie_top on its own: make synth-unit UNIT=tracker BUILD=small
SYNTH_UNIT_ROOT ?= build/synth-unit
SYNTH_UNITS := $(shell awk '!/^\#/ && NF { print $$1 }' $(SYNTH_DIR)/units.txt)
SYNTH_RTL := $(shell find rtl syn/macros -name '*.sv' -o -name '*.f')
SYNTH_UNIT_SCRIPTS := $(addprefix $(SYNTH_DIR)/,units.txt unit_ports.tcl unit_ports.py asap7.tcl)

.PHONY: synth-unit synth-units synth-unit-check

synth-unit-check:
	@case "$(origin BUILD)" in command*|environment*) ;; \
	  *) echo "synth-unit: give the build, BUILD=small or BUILD=large"; exit 1;; esac
	@case " $(BUILDS) " in *" $(BUILD) "*) ;; *) echo "synth-unit: no build $(BUILD)"; exit 1;; esac

# port budgets of every unit of one build, from the connections in cie_top
$(SYNTH_UNIT_ROOT)/%/ports.done: $(SYNTH_RTL) $(SYNTH_UNIT_SCRIPTS)
	@rm -rf $(SYNTH_UNIT_ROOT)/$*/ports
	@mkdir -p $(SYNTH_UNIT_ROOT)/$*/ports
	@echo "synth-unit $*: reading the unit connections of cie_top"
	@BUILD=$* SYNTH_OUT=$(SYNTH_UNIT_ROOT)/$*/ports \
	  $(YOSYS) -q -l $(SYNTH_UNIT_ROOT)/$*/ports/yosys.log -c $(SYNTH_DIR)/unit_ports.tcl > /dev/null \
	  || { echo "synth-unit $*: Yosys failed, see $(SYNTH_UNIT_ROOT)/$*/ports/yosys.log"; exit 1; }
	$(PYTHON) $(SYNTH_DIR)/unit_ports.py --design $(SYNTH_UNIT_ROOT)/$*/ports/design.json \
	  --units $(SYNTH_DIR)/units.txt --macros $(SYNTH_UNIT_ROOT)/$*/ports/macros.txt \
	  --period $(SYNTH_CLOCK_PERIOD) --out $(SYNTH_UNIT_ROOT)/$*/ports
	@rm -f $(SYNTH_UNIT_ROOT)/$*/ports/design.json
	@cp $(SYNTH_UNIT_ROOT)/$*/ports/ports.done $@

synth-unit: synth-unit-check synth-tools
	@case " $(SYNTH_UNITS) " in *" $(UNIT) "*) ;; \
	  *) echo "synth-unit: UNIT must be one of: $(SYNTH_UNITS)"; exit 1;; esac
	@$(MAKE) --no-print-directory $(SYNTH_UNIT_ROOT)/$(BUILD)/ports.done
	@YOSYS=$(YOSYS) STA=$(STA) OPENROAD=$(OPENROAD) PYTHON=$(PYTHON) $(SYNTH_DIR)/synth_unit.sh $(BUILD) $(UNIT) $(SYNTH_UNIT_ROOT) $(SYNTH_CLOCK_PERIOD)

# every unit of one build, one after another, then a summary
synth-units: synth-unit-check synth-tools
	@$(MAKE) --no-print-directory $(SYNTH_UNIT_ROOT)/$(BUILD)/ports.done
	@failed=""; \
	for unit in $(SYNTH_UNITS); do \
	  YOSYS=$(YOSYS) STA=$(STA) OPENROAD=$(OPENROAD) PYTHON=$(PYTHON) $(SYNTH_DIR)/synth_unit.sh $(BUILD) $$unit $(SYNTH_UNIT_ROOT) $(SYNTH_CLOCK_PERIOD) \
	    || failed="$$failed $$unit"; \
	done; \
	for unit in $(SYNTH_UNITS); do \
	  grep -h "after repair" $(SYNTH_UNIT_ROOT)/$(BUILD)/$$unit/report.txt 2>/dev/null \
	    || echo "synth-unit $$unit $(BUILD): no report"; \
	done; \
	[ -z "$$failed" ] || { echo "synth-units $(BUILD): failed:$$failed"; exit 1; }
