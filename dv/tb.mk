# Top-level testbench: build, test and measure both builds

VERILATOR ?= verilator
TB_BUILDS := large small
TB_OUT := build/tb
TB_JOBS ?= $(shell nproc)
TB_BUILD_JOBS ?= $(shell echo $$(( ($$(nproc) + 1) / 2 )))
TB_TIMEOUT ?= 600
export TB_TIMEOUT

# Compile the Verilator C++ through ccache when it is installed. Paths are
# hashed relative to the tree, so a mutant's copy of the tree finds the
# objects that the original compiled.
ifneq ($(shell command -v ccache),)
export OBJCACHE ?= ccache
export CCACHE_DIR ?= $(CURDIR)/build/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
export CCACHE_SLOPPINESS ?= pch_defines,time_macros,include_file_mtime,include_file_ctime
endif

TB_SOURCES := dv/tb/cie_axi_if.sv dv/tb/cie_apb_if.sv dv/tb/cie_reset_if.sv dv/tb/cie_tb_pkg.sv \
  dv/tb/cie_scoreboard.sv dv/tb/cie_tb.sv
# formal checkers, bound into the front end and the tracker
TB_SOURCES += dv/formal/cie_formal_llc_props.sv dv/formal/cie_formal_line_props.sv
TB_DEPENDS := $(TB_SOURCES) $(wildcard dv/tb/*.svh dv/model/*.c dv/model/*.h) \
  $(wildcard rtl/*.f rtl/*/*.sv rtl/*/*/*.sv rtl/lint/*.vlt) dv/tb.mk
TB_RTL_LISTS = -f rtl/cie_$(1).f -f rtl/cie_checkers.f
# the tree epoch probe needs the metadata engine
TB_DEFINES := $(if $(wildcard rtl/mde),+define+CIE_TB_HAS_MDE)
# Extra Verilator flags of one build, for example the -O0 compile of a
# mutant copy that finds almost nothing in the compiler cache.
TB_OPT_FLAGS ?=
# One C++ file per generated class file rather than a few large groups, so
# that a one-line RTL change recompiles only the files it touches.
TB_VFLAGS = $(TB_DEFINES) --output-groups 0 --binary $(VERILATOR_RUNTIME_FLAGS) $(TB_OPT_FLAGS) --timing --assert --timescale 1ns/1ps --x-assign unique --x-initial unique --top-module cie_tb \
  -Idv/tb -CFLAGS -I$(CURDIR)/dv/model -LDFLAGS -lcrypto $(wildcard rtl/lint/waivers.vlt) \
  $(if $(TB_COVERAGE_ON),$(COV_VFLAGS))

# Line, branch and cover point coverage is collected from the suite's own
# runs (dv/coverage/coverage.mk). TB_COVERAGE=0 builds a plain testbench in
# its own folder, so switching never reuses the other build's objects.
TB_COVERAGE ?= 1
TB_COVERAGE_ON := $(filter 1,$(TB_COVERAGE))
TB_OBJ := $(if $(TB_COVERAGE_ON),obj,obj-plain)
include dv/coverage/coverage.mk

# test lists: name, seed name, seed
TB_CASES := $(shell awk '!/^\#/ && NF {print $$1 ":" $$2 ":" $$3}' dv/tests/cases/tests.txt)
TB_PERF_CASES := $(shell awk '!/^\#/ && NF {print $$1 ":" $$2 ":" $$3}' dv/tests/cases/perf.txt)
tb_field = $(word $(2),$(subst :, ,$(1)))
tb_result = $(TB_OUT)/$(1)/results/$(call tb_field,$(2),1).$(call tb_field,$(2),2).result
tb_results = $(foreach case,$(2),$(call tb_result,$(1),$(case)))

# Cases with a wall-clock limit of their own run longest, so the suite starts
# them on every build before the others.
TB_LONG_CASES := $(shell awk '!/^\#/ && NF >= 4 {print $$1 ":" $$2 ":" $$3}' \
  dv/tests/cases/tests.txt dv/tests/cases/perf.txt)
tb_suite_results = $(foreach build,$(1),$(call tb_results,$(build),$(filter $(TB_LONG_CASES),$(2)))) \
  $(foreach build,$(1),$(call tb_results,$(build),$(filter-out $(TB_LONG_CASES),$(2))))

.PHONY: test-top test-large test-small test-one perf tb-force
.PRECIOUS: $(TB_OUT)/%/$(TB_OBJ)/Vcie_tb

$(TB_OUT)/%/$(TB_OBJ)/Vcie_tb: $(TB_DEPENDS) $(if $(TB_COVERAGE_ON),$(COV_DEPENDS))
	@echo "tb: building the $* build$(if $(TB_COVERAGE_ON), with coverage)"
	@mkdir -p $(TB_OUT)/$*
	@$(VERILATOR) $(TB_VFLAGS) -j $(TB_BUILD_JOBS) --Mdir $(TB_OUT)/$*/$(TB_OBJ) \
	  $(call TB_RTL_LISTS,$*) $(TB_SOURCES) $(if $(TB_COVERAGE_ON),$(COV_SOURCES)) $(wildcard dv/model/*.c) \
	  >$(TB_OUT)/$*/build.log 2>&1 || { tail -n 40 $(TB_OUT)/$*/build.log; exit 1; }
	@echo "tb: $* build ready"

tb-build-%: $(TB_OUT)/%/$(TB_OBJ)/Vcie_tb
	@true

define TB_RUN_RULE
$(call tb_result,$(1),$(2)): tb-force $(TB_OUT)/$(1)/$(TB_OBJ)/Vcie_tb
	@dv/tb/run_test.sh $(TB_OUT)/$(1)/$(TB_OBJ)/Vcie_tb $(1) $(call tb_field,$(2),1) \
	  $(call tb_field,$(2),2) $(call tb_field,$(2),3) $$@
endef
$(foreach build,$(TB_BUILDS),$(foreach case,$(TB_CASES) $(TB_PERF_CASES),\
  $(eval $(call TB_RUN_RULE,$(build),$(case)))))

tb-force:

# Build, run every case of a list on the given builds, then count verdicts.
# The builds and the runs share one set of job slots, so the runs of one
# build start while the other still compiles, and a case whose build failed
# is left without a result and counted as failed. The sub-make line is
# marked with + because make sees no $(MAKE) in a recipe written through
# call, and would otherwise hold back every result under output sync until
# the whole suite ends.
define TB_SUITE
	@rm -rf $(foreach build,$(1),$(TB_OUT)/$(build)/results)
	-+@$(MAKE) --no-print-directory -k $(call jobs_flag,$(TB_JOBS)) \
	  $(call tb_suite_results,$(1),$(2))
	@passed=0; failed=0; known=0; \
	for result in $(foreach build,$(1),$(call tb_results,$(build),$(2))); do \
	  if [ -f $$result ] && grep -q '^PASS' $$result; then passed=$$((passed + 1)); \
	  elif [ -f $$result ] && grep -q '^KNOWN' $$result; then known=$$((known + 1)); \
	    echo "KNOWN FAIL $$result"; \
	  else failed=$$((failed + 1)); [ -f $$result ] || echo "FAIL $$result not run"; fi; \
	  [ ! -f $$result ] || sed -n "s|^LISTED|NOTE $$result:|p" $$result; \
	done; \
	echo "known failures: $$known"; \
	echo "$@: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]
endef

test-top:
	$(call TB_SUITE,$(TB_BUILDS),$(TB_CASES))

test-large:
	$(call TB_SUITE,large,$(TB_CASES))

test-small:
	$(call TB_SUITE,small,$(TB_CASES))

# Run the measurements and print their figures
perf:
	$(call TB_SUITE,$(TB_BUILDS),$(TB_PERF_CASES))

# One test: make test-one BUILD=large TEST=bypass_incr [SEED_NAME=granite]
BUILD ?= large
TEST ?= bypass_smoke
test-one: tb-build-$(BUILD)
	@case=$$(awk -v test=$(TEST) -v name="$(SEED_NAME)" \
	  '!/^#/ && $$1 == test && (name == "" || $$2 == name) {print $$2, $$3; exit}' \
	  dv/tests/cases/tests.txt dv/tests/cases/perf.txt); \
	[ -n "$$case" ] || { echo "no test $(TEST) $(SEED_NAME) in dv/tests/cases"; exit 1; }; \
	set -- $$case; \
	dv/tb/run_test.sh $(TB_OUT)/$(BUILD)/$(TB_OBJ)/Vcie_tb $(BUILD) $(TEST) $$1 $$2 \
	  $(TB_OUT)/$(BUILD)/one/$(TEST).$$1.result; \
	grep -q '^PASS' $(TB_OUT)/$(BUILD)/one/$(TEST).$$1.result
