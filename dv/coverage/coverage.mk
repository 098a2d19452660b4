# Coverage of the top-level suite

COV_OUT := build/coverage
COV_EXCLUSIONS := dv/coverage/exclusions.txt
COV_SOURCES := $(sort $(wildcard dv/coverage/*.sv))
COV_THRESHOLD ?= 90
# The line counters inside unrolled loops defeat Verilator's combinational
# ordering, which warns UNOPTFLAT on a few loops that make lint passes clean.
COV_VFLAGS = --coverage-line --coverage-user -Wno-UNOPTFLAT $(COV_OUT)/exclusions.vlt
COV_DEPENDS := $(COV_OUT)/exclusions.vlt $(COV_SOURCES)

.PHONY: coverage

# turn the exclusion list into Verilator coverage_off lines
$(COV_OUT)/exclusions.vlt: $(COV_EXCLUSIONS) dv/coverage/coverage.py
	@mkdir -p $(COV_OUT)
	@python3 dv/coverage/coverage.py vlt $(COV_EXCLUSIONS) >$@

# Merge the coverage of the last make test's passing top-level runs, report
# it per build and unit with the cover points, and fail on a miss.
coverage:
	@$(if $(TB_COVERAGE_ON),true,echo "coverage: TB_COVERAGE=0 builds carry no coverage"; exit 1)
	@python3 dv/coverage/coverage.py report --threshold $(COV_THRESHOLD) --out $(COV_OUT) \
	  --exclusions $(COV_EXCLUSIONS) --cases dv/tests/cases/tests.txt \
	  $(foreach build,$(TB_BUILDS),--build $(build):$(TB_OUT)/$(build))
