# RAM macro tiling testbench

RAM_DV_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
RAM_DV_REPO := $(abspath $(RAM_DV_DIR)/../..)
RAM_DV_WORK ?= $(RAM_DV_REPO)/build/ram/sim
RAM_TEST_SEED ?= 4096
RAM_TEST_SOURCES = rtl/lib/cie_ram_1r1w.sv rtl/lib/cie_ram_1p.sv -f syn/macros.f \
  dv/ram/cie_ram_1r1w_pair.sv dv/ram/cie_ram_1p_pair.sv dv/ram/cie_ram_tb.sv
RAM_VERILATOR_FLAGS = --binary --timing --assert -j 2 --x-assign unique --x-initial unique \
  -Wno-fatal --top-module cie_ram_tb

.PHONY: test-ram
test-ram:
	@mkdir -p $(RAM_DV_WORK)
	@echo "test-ram: building"
	@cd $(RAM_DV_REPO) && verilator $(RAM_VERILATOR_FLAGS) -Mdir $(RAM_DV_WORK)/obj \
	  $(RAM_TEST_SOURCES) > $(RAM_DV_WORK)/build.log 2>&1 \
	  || { echo "test-ram: build failed, see $(RAM_DV_WORK)/build.log"; exit 1; }
	@echo "test-ram: running"
	@$(RAM_DV_WORK)/obj/Vcie_ram_tb +verilator+seed+$(RAM_TEST_SEED) +verilator+rand+reset+2 \
	  2>&1 | tee $(RAM_DV_WORK)/run.log
	@grep -q "^\[ram\] [0-9]* passed, 0 failed" $(RAM_DV_WORK)/run.log
