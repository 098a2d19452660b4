# Formal proofs of the front end and the tracker

SBY ?= sby
FORMAL_OUT := build/formal
FORMAL_PROPS := release order order_burst once progress
FORMAL_JOBS ?= 4
FORMAL_SOURCES := dv/formal/cie_build_pkg.sv rtl/pkg/cie_pkg.sv rtl/lib/cie_ram_1r1w.sv \
  rtl/lib/cie_ram_1p.sv rtl/lib/cie_fifo.sv rtl/aes/cie_aes_pkg.sv rtl/aes/cie_aes_side_arb.sv \
  rtl/front/cie_axi_front_pkg.sv rtl/front/cie_axi_front_split.sv rtl/front/cie_axi_front_wdata.sv \
  rtl/front/cie_axi_front_rdata.sv rtl/front/cie_axi_front_bresp.sv rtl/front/cie_axi_front.sv \
  rtl/tracker/cie_tracker_pkg.sv rtl/tracker/cie_tracker_arbiter.sv rtl/tracker/cie_tracker_pick.sv \
  rtl/tracker/cie_tracker_alloc.sv \
  rtl/tracker/cie_tracker_stream.sv rtl/tracker/cie_tracker_entries.sv rtl/tracker/cie_tracker_xts.sv \
  rtl/tracker/cie_tracker_reenc.sv rtl/tracker/cie_tracker_land.sv rtl/tracker/cie_tracker.sv \
  dv/formal/cie_formal_wait.sv dv/formal/cie_formal_mem.sv dv/formal/cie_formal_aes.sv \
  dv/formal/cie_formal_llc_rules.sv dv/formal/cie_formal_llc_props.sv \
  dv/formal/cie_formal_line_props.sv dv/formal/cie_formal_top.sv

FORMAL_PROVE_OUT := build/formal-prove
FORMAL_PROVE_PROPS := release order once

.PHONY: formal formal-summary formal-prove formal-prove-summary

# Run every property as its own sby task side by side, then print one line
# per property and the totals. A task that does not end in PASS, a timeout
# included, fails.
formal:
	@command -v $(SBY) >/dev/null || { echo "formal: $(SBY) not found"; exit 1; }
	@rm -rf $(FORMAL_OUT) && mkdir -p $(FORMAL_OUT)
	@for file in $(FORMAL_SOURCES); do echo $(CURDIR)/$$file; done >$(FORMAL_OUT)/files.f
	@cp dv/formal/cie_formal.sby $(FORMAL_OUT)/cie_formal.sby
	@echo "formal: $(words $(FORMAL_PROPS)) properties on $(FORMAL_JOBS) job slots"
	-@$(MAKE) --no-print-directory -k $(call jobs_flag,$(FORMAL_JOBS)) \
	  $(addprefix formal-prop-,$(FORMAL_PROPS))
	@$(MAKE) --no-print-directory formal-summary

# one line per property from the task status files, then the totals
formal-summary:
	@passed=0; failed=0; \
	for prop in $(FORMAL_PROPS); do \
	  status=$$(cat $(FORMAL_OUT)/$$prop/status 2>/dev/null | awk '{print $$1; exit}'); \
	  mode=$$(awk -v task=$$prop '$$1 == "mode" {mode = $$2} $$1 == task ":" && $$2 == "mode" {print $$3; exit} \
	    END {if (mode != "") print mode}' dv/formal/cie_formal.sby | head -n 1); \
	  depth=$$(awk -v task=$$prop '$$1 == task ":" && $$2 == "depth" {print $$3}' dv/formal/cie_formal.sby); \
	  if [ "$$status" = PASS ] && [ "$$mode" = prove ]; then verdict=proved; passed=$$((passed + 1)); \
	  elif [ "$$status" = PASS ] && [ "$$mode" = bmc ] && [ -n "$$depth" ]; then \
	    verdict="bounded to depth $$depth"; passed=$$((passed + 1)); \
	  else verdict="FAILED ($${status:-no status}, see $(FORMAL_OUT)/$$prop)"; failed=$$((failed + 1)); fi; \
	  printf 'formal: %-11s %s\n' $$prop "$$verdict"; \
	done; \
	echo "formal: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

formal-prop-%:
	@echo "formal: $* started"
	@cd $(FORMAL_OUT) && $(SBY) -f -d $* cie_formal.sby $* >$*.log 2>&1; \
	echo "formal: $* finished, $$(cat $*/status 2>/dev/null || echo no status)"

# Unbounded proofs by k-induction, outside CI. An induction that does not
# close within the depth leaves the task UNKNOWN, which fails.
formal-prove:
	@command -v $(SBY) >/dev/null || { echo "formal prove: $(SBY) not found"; exit 1; }
	@rm -rf $(FORMAL_PROVE_OUT) && mkdir -p $(FORMAL_PROVE_OUT)
	@for file in $(FORMAL_SOURCES); do echo $(CURDIR)/$$file; done >$(FORMAL_PROVE_OUT)/files.f
	@cp dv/formal/cie_formal_prove.sby $(FORMAL_PROVE_OUT)/cie_formal_prove.sby
	@echo "formal prove: $(words $(FORMAL_PROVE_PROPS)) properties on $(FORMAL_JOBS) job slots"
	-@$(MAKE) --no-print-directory -k $(call jobs_flag,$(FORMAL_JOBS)) \
	  $(addprefix formal-induct-,$(FORMAL_PROVE_PROPS))
	@$(MAKE) --no-print-directory formal-prove-summary

formal-prove-summary:
	@passed=0; failed=0; \
	for prop in $(FORMAL_PROVE_PROPS); do \
	  status=$$(cat $(FORMAL_PROVE_OUT)/$$prop/status 2>/dev/null | awk '{print $$1; exit}'); \
	  if [ "$$status" = PASS ]; then verdict=proved; passed=$$((passed + 1)); \
	  else verdict="FAILED ($${status:-no status}, see $(FORMAL_PROVE_OUT)/$$prop)"; failed=$$((failed + 1)); fi; \
	  printf 'formal prove: %-8s %s\n' $$prop "$$verdict"; \
	done; \
	echo "formal prove: $$passed proved, $$failed failed"; \
	[ $$failed -eq 0 ]

formal-induct-%:
	@echo "formal prove: $* started"
	@cd $(FORMAL_PROVE_OUT) && $(SBY) -f -d $* cie_formal_prove.sby $* >$*.log 2>&1; \
	echo "formal prove: $* finished, $$(cat $*/status 2>/dev/null || echo no status)"
