# AES stage synthesis on ASAP7

export PLATFORM = asap7
export DESIGN_NAME = cie_aes_stage
export DESIGN_NICKNAME = aes_stage

export VERILOG_FILES = $(addprefix $(AES_STAGE_REPO)/rtl/aes/, \
  cie_aes_pkg.sv cie_aes_round.sv cie_aes_key_step.sv cie_aes_stage.sv)
# Stage 2 holds two full rounds in both directions, like every stage but the
# last, whose second round has no MixColumns.
export VERILOG_TOP_PARAMS = STAGE 2 LANES 1 TAG_W 1 DECRYPT_EN 1
export SDC_FILE = $(AES_STAGE_DIR)/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export CORNER = WC
export ADDER_MAP_FILE =
