# Layout of every unit of both builds with the OpenROAD flow, outside CI

PNR_ROOT ?= build/pnr
PNR_DIR := $(SYNTH_DIR)/pnr
PNR_UNITS ?= $(SYNTH_UNITS)

.PHONY: pnr pnr-unit $(addprefix pnr-,$(BUILDS))

pnr: $(addprefix pnr-,$(BUILDS))

# every unit of one build, one after another, then a summary
$(addprefix pnr-,$(BUILDS)): pnr-%: synth-tools
	@$(MAKE) --no-print-directory $(SYNTH_UNIT_ROOT)/$*/ports.done
	@failed=""; \
	for unit in $(PNR_UNITS); do \
	  $(PNR_DIR)/run_unit.sh $* $$unit $(abspath $(SYNTH_UNIT_ROOT))/$*/ports $(abspath $(PNR_ROOT)) \
	    || failed="$$failed $$unit"; \
	done; \
	echo "pnr $*: summary"; \
	for unit in $(PNR_UNITS); do \
	  tail -n 1 $(PNR_ROOT)/$*/$$unit/verdict.txt 2>/dev/null || echo "pnr $$unit $*: no verdict"; \
	done; \
	[ -z "$$failed" ] || { echo "pnr $*: failed:$$failed"; exit 1; }; \
	echo "pnr $*: every unit passed"

# one unit: make pnr-unit UNIT=rng BUILD=small
pnr-unit: synth-unit-check synth-tools
	@case " $(SYNTH_UNITS) " in *" $(UNIT) "*) ;; \
	  *) echo "pnr-unit: UNIT must be one of: $(SYNTH_UNITS)"; exit 1;; esac
	@$(MAKE) --no-print-directory $(SYNTH_UNIT_ROOT)/$(BUILD)/ports.done
	@$(PNR_DIR)/run_unit.sh $(BUILD) $(UNIT) $(abspath $(SYNTH_UNIT_ROOT))/$(BUILD)/ports $(abspath $(PNR_ROOT))
