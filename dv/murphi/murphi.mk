# Murphi models of the metadata protocol

MODEL_DIR := dv/murphi
MODEL_BUILD := build/murphi
MODEL_CHECK := $(MODEL_DIR)/check_model.sh
MESSAGE_MODEL := $(MODEL_DIR)/cie_metadata_msg.m
PIPELINE_MODEL := $(MODEL_DIR)/cie_counter_pipe.m
CHAIN_MODEL := $(MODEL_DIR)/cie_chain_slots.m

# Message model configurations, each run on its own
MSG_TREE :=
MSG_OVERFLOW := ACTIVE_PAGES=1 META_EVICTIONS=false PRESET_MAX=true \
  REPLAY_BUDGET=0 ERROR_BUDGET=0 IDS=2 ALLOW_PARTIAL=true CHECK_PROGRESS=true
MSG_TAGS := ACTIVE_PAGES=1 META_EVICTIONS=false TAG_LINES=true \
  ERROR_BUDGET=0 REQUEST_BUDGET=4 CHECK_PROGRESS=true
MSG_KEYS := ACTIVE_PAGES=1 ZEROIZE_BUDGET=1 INIT_BUDGET=1 \
  REPLAY_BUDGET=0 ERROR_BUDGET=0 CHECK_PROGRESS=true

# Chain slot model configurations
CHAINS_COLLIDE :=
CHAINS_PRISTINE := PRESET_TREE=false REQUEST_BUDGET=4
CHAINS_DISCARD := ERROR_BUDGET=1 REQUEST_BUDGET=2
CHAINS_INIT := INIT_BUDGET=1 REQUEST_BUDGET=2

# Two-level chain slot configurations: two sibling blocks under one L1 node and the top node
PATH_TREE := BLOCKS=2 LEVELS=2 ENTRIES=4
CHAINS_PATH := $(PATH_TREE) REQUEST_BUDGET=2
CHAINS_PATH_PRISTINE := $(PATH_TREE) PRESET_TREE=false REQUEST_BUDGET=3
CHAINS_PATH_DISCARD := $(PATH_TREE) ERROR_BUDGET=1 REQUEST_BUDGET=2
CHAINS_PATH_INIT := $(PATH_TREE) INIT_BUDGET=1 REQUEST_BUDGET=2

.PHONY: model model-variants

model:
	$(MODEL_CHECK) $(MESSAGE_MODEL) msg_tree $(MODEL_BUILD) pass $(MSG_TREE)
	$(MODEL_CHECK) $(MESSAGE_MODEL) msg_overflow $(MODEL_BUILD) pass $(MSG_OVERFLOW)
	$(MODEL_CHECK) $(MESSAGE_MODEL) msg_tags $(MODEL_BUILD) pass $(MSG_TAGS)
	$(MODEL_CHECK) $(MESSAGE_MODEL) msg_keys $(MODEL_BUILD) pass $(MSG_KEYS)
	$(MODEL_CHECK) $(PIPELINE_MODEL) pipe $(MODEL_BUILD) pass
	$(MODEL_CHECK) $(CHAIN_MODEL) chains_collide $(MODEL_BUILD) pass $(CHAINS_COLLIDE)
	$(MODEL_CHECK) $(CHAIN_MODEL) chains_pristine $(MODEL_BUILD) pass $(CHAINS_PRISTINE)
	$(MODEL_CHECK) $(CHAIN_MODEL) chains_discard $(MODEL_BUILD) pass $(CHAINS_DISCARD)
	$(MODEL_CHECK) $(CHAIN_MODEL) chains_init $(MODEL_BUILD) pass $(CHAINS_INIT)
	$(MODEL_CHECK) $(CHAIN_MODEL) chains_path $(MODEL_BUILD) pass $(CHAINS_PATH)
	$(MODEL_CHECK) $(CHAIN_MODEL) chains_path_pristine $(MODEL_BUILD) pass $(CHAINS_PATH_PRISTINE)
	$(MODEL_CHECK) $(CHAIN_MODEL) chains_path_discard $(MODEL_BUILD) pass $(CHAINS_PATH_DISCARD)
	$(MODEL_CHECK) $(CHAIN_MODEL) chains_path_init $(MODEL_BUILD) pass $(CHAINS_PATH_INIT)

# Each rule of the architecture switched off must give its counterexample.
# The variants are independent, so you can run them with make -j.
MODEL_VARIANTS := variant-msg_drain_all \
  variant-msg_drain_response \
  variant-msg_sealed_merge \
  variant-msg_private_fetch \
  variant-msg_no_reservation \
  variant-msg_no_tree_failed \
  variant-msg_early_retire \
  variant-msg_tag_early_retire \
  variant-msg_tag_fetch_order \
  variant-pipe_sealed_write \
  variant-pipe_evict_race \
  variant-pipe_slice_forward \
  variant-pipe_fill_bypass \
  variant-pipe_early_increment \
  variant-pipe_install_generation \
  variant-pipe_init_generation \
  variant-chains_chain_copy \
  variant-chains_walk_copy \
  variant-chains_tag_window \
  variant-chains_install_dirty \
  variant-chains_no_reserve \
  variant-chains_discard_asleep \
  variant-chains_init_early \
  variant-chains_path_zero_slot \
  variant-chains_path_discard_fetch \
  variant-chains_path_stale_join \
  variant-chains_path_held_set

.PHONY: $(MODEL_VARIANTS)

model-variants: $(MODEL_VARIANTS)

variant-msg_drain_all:
	$(MODEL_CHECK) $(MESSAGE_MODEL) msg_drain_all $(MODEL_BUILD) \
	  "deadlock" $(MSG_OVERFLOW) RULE_DRAIN=0

variant-msg_drain_response:
	$(MODEL_CHECK) $(MESSAGE_MODEL) msg_drain_response $(MODEL_BUILD) \
	  "deadlock" $(MSG_OVERFLOW) RULE_DRAIN=1

variant-msg_sealed_merge:
	$(MODEL_CHECK) $(MESSAGE_MODEL) msg_sealed_merge $(MODEL_BUILD) \
	  "counters never decrease" RULE_SEALED_WAIT=false

variant-msg_private_fetch:
	$(MODEL_CHECK) $(MESSAGE_MODEL) msg_private_fetch $(MODEL_BUILD) \
	  "at most one copy" RULE_SHARED_FETCH=false

variant-msg_no_reservation:
	$(MODEL_CHECK) $(MESSAGE_MODEL) msg_no_reservation $(MODEL_BUILD) \
	  "deadlock" RULE_CHAIN_RESERVE=false

variant-msg_no_tree_failed:
	$(MODEL_CHECK) $(MESSAGE_MODEL) msg_no_tree_failed $(MODEL_BUILD) \
	  "stale" RULE_TREE_FAILED=false CHECK_ROLLBACK=false

variant-msg_early_retire:
	$(MODEL_CHECK) $(MESSAGE_MODEL) msg_early_retire $(MODEL_BUILD) \
	  "clean access flagged" RULE_META_HOLD=false

variant-msg_tag_early_retire:
	$(MODEL_CHECK) $(MESSAGE_MODEL) msg_tag_early_retire $(MODEL_BUILD) \
	  "clean access flagged" $(MSG_TAGS) RULE_TAG_HOLD=false

variant-msg_tag_fetch_order:
	$(MODEL_CHECK) $(MESSAGE_MODEL) msg_tag_fetch_order $(MODEL_BUILD) \
	  "clean access flagged" $(MSG_TAGS) RULE_TAG_FETCH_ORDER=false

variant-pipe_sealed_write:
	$(MODEL_CHECK) $(PIPELINE_MODEL) pipe_sealed_write $(MODEL_BUILD) \
	  "counters never decrease" RULE_SEALED_CHECK=false CHECK_PROGRESS=false

variant-pipe_evict_race:
	$(MODEL_CHECK) $(PIPELINE_MODEL) pipe_evict_race $(MODEL_BUILD) \
	  "counters never decrease" RULE_EVICT_STALL=false CHECK_PROGRESS=false

variant-pipe_slice_forward:
	$(MODEL_CHECK) $(PIPELINE_MODEL) pipe_slice_forward $(MODEL_BUILD) \
	  "counters never decrease" RULE_SLICE_FORWARD=false CHECK_PROGRESS=false

variant-pipe_fill_bypass:
	$(MODEL_CHECK) $(PIPELINE_MODEL) pipe_fill_bypass $(MODEL_BUILD) \
	  "every request completes" RULE_FILL_BYPASS=false

variant-pipe_early_increment:
	$(MODEL_CHECK) $(PIPELINE_MODEL) pipe_early_increment $(MODEL_BUILD) \
	  "clean read flagged" RULE_KEY_BEFORE_INCREMENT=false CHECK_PROGRESS=false

variant-pipe_install_generation:
	$(MODEL_CHECK) $(PIPELINE_MODEL) pipe_install_generation $(MODEL_BUILD) \
	  "zeroized or replaced key" RULE_GENERATION=false CHECK_PROGRESS=false

variant-pipe_init_generation:
	$(MODEL_CHECK) $(PIPELINE_MODEL) pipe_init_generation $(MODEL_BUILD) \
	  "zeroized or replaced key" RULE_INIT_GENERATION=false CHECK_PROGRESS=false

variant-chains_chain_copy:
	$(MODEL_CHECK) $(CHAIN_MODEL) chains_chain_copy $(MODEL_BUILD) \
	  "at most one copy" RULE_CHAIN_WAITS=false

variant-chains_walk_copy:
	$(MODEL_CHECK) $(CHAIN_MODEL) chains_walk_copy $(MODEL_BUILD) \
	  "at most one copy" RULE_ENTRY_ONLY_COPY=false

variant-chains_tag_window:
	$(MODEL_CHECK) $(CHAIN_MODEL) chains_tag_window $(MODEL_BUILD) \
	  "clean access flagged" RULE_SEAL_AT_TAG=false

variant-chains_install_dirty:
	$(MODEL_CHECK) $(CHAIN_MODEL) chains_install_dirty $(MODEL_BUILD) \
	  "deadlock" RULE_INSTALL_CLEAN_ONLY=false

variant-chains_no_reserve:
	$(MODEL_CHECK) $(CHAIN_MODEL) chains_no_reserve $(MODEL_BUILD) \
	  "deadlock" ENTRIES=2 RULE_RESERVE_PATH=false

variant-chains_discard_asleep:
	$(MODEL_CHECK) $(CHAIN_MODEL) chains_discard_asleep $(MODEL_BUILD) \
	  "deadlock" $(CHAINS_DISCARD) RULE_DISCARD_WAKES=false

variant-chains_init_early:
	$(MODEL_CHECK) $(CHAIN_MODEL) chains_init_early $(MODEL_BUILD) \
	  "clean access flagged" $(CHAINS_INIT) RULE_INIT_DRAIN=false

variant-chains_path_zero_slot:
	$(MODEL_CHECK) $(CHAIN_MODEL) chains_path_zero_slot $(MODEL_BUILD) \
	  "clean access flagged" $(CHAINS_PATH_PRISTINE) RULE_ZERO_SLOT_CREATES=false

variant-chains_path_discard_fetch:
	$(MODEL_CHECK) $(CHAIN_MODEL) chains_path_discard_fetch $(MODEL_BUILD) \
	  "deadlock" $(CHAINS_PATH_DISCARD) RULE_DISCARD_FETCHES=false

variant-chains_path_stale_join:
	$(MODEL_CHECK) $(CHAIN_MODEL) chains_path_stale_join $(MODEL_BUILD) \
	  "deadlock" $(CHAINS_PATH_DISCARD) RULE_STALE_FETCH_WAIT=false

variant-chains_path_held_set:
	$(MODEL_CHECK) $(CHAIN_MODEL) chains_path_held_set $(MODEL_BUILD) \
	  "deadlock" $(CHAINS_PATH) RULE_RELEASE_WAKES=false
