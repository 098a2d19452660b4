# Layout of one unit of cie_top on ASAP7

# the caller names the build and the unit
PNR_REPO ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
PNR_DIR := $(PNR_REPO)/syn/pnr

export PLATFORM = asap7
export DESIGN_NAME = $(PNR_MODULE)
export DESIGN_NICKNAME = $(PNR_UNIT)
export FLOW_VARIANT = $(PNR_BUILD)

# every source of the build, with the RAM wrappers' macro tiling
export VERILOG_FILES = $(PNR_REPO)/rtl/build/$(PNR_BUILD)/cie_build_pkg.sv \
  $(addprefix $(PNR_REPO)/,$(shell cat $(PNR_REPO)/rtl/cie_units.f)) \
  $(PNR_REPO)/rtl/lib/cie_ram_1r1w_macro.sv $(PNR_REPO)/rtl/lib/cie_ram_1p_macro.sv
export VERILOG_DEFINES = -D CIE_RAM_MACROS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# Parameters that cie_top sets on a unit instance. The constraints compare
# every port width with the top level's connections, so a stale value fails.
PNR_PARAMS_aes = TAG_W 16 SIDE_TAG_W 17
export VERILOG_TOP_PARAMS = $(PNR_PARAMS_$(PNR_UNIT))

export SDC_FILE = $(PNR_DIR)/constraint.sdc

# the RAM and register-file macros of both builds
PNR_MACROS = fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46 \
  fakeram7_128x64 fakeram_32x46 fakeram_256x128 fakeram7_64x256
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# slow and fast corners; the macros have one Liberty view for both
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60

# The units have wide ports for their size, so pins go on two layers in each
# direction at one track apart.
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# timing repair after the clock tree and after global routing
export PRE_CTS_TCL = $(PNR_DIR)/repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(PNR_DIR)/repair.tcl
