# AES stage synthesis and timing

AES_STAGE_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
AES_STAGE_REPO := $(abspath $(AES_STAGE_DIR)/../..)
AES_STAGE_WORK ?= $(AES_STAGE_REPO)/build/aes/syn
AES_STAGE_FLOW = $(MAKE) --no-print-directory -C $(AES_STAGE_WORK) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(AES_STAGE_DIR)/config.mk WORK_HOME=$(AES_STAGE_WORK) \
  AES_STAGE_DIR=$(AES_STAGE_DIR) AES_STAGE_REPO=$(AES_STAGE_REPO) NUM_CORES=$(shell nproc)

.PHONY: synth-aes-stage
synth-aes-stage:
	@test -n "$(FLOW_HOME)" || { echo "synth-aes-stage: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(AES_STAGE_WORK)
	@echo "synth-aes-stage: synthesizing cie_aes_stage for ASAP7 WC"
	@rm -rf $(AES_STAGE_WORK)/results $(AES_STAGE_WORK)/logs $(AES_STAGE_WORK)/reports $(AES_STAGE_WORK)/objects
	TMPDIR=/tmp $(AES_STAGE_FLOW) synth
	@echo "synth-aes-stage: timing at 2222 ps"
	$(AES_STAGE_FLOW) run RUN_SCRIPT=$(AES_STAGE_DIR)/report_timing.tcl RUN_LOG_NAME_STEM=aes_stage_timing
	@grep -E "^(worst slack|tns|Design area|worst path cells)" $(AES_STAGE_WORK)/logs/asap7/aes_stage/base/aes_stage_timing.log
