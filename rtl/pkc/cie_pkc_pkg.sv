// Page-key cache types

package cie_pkc_pkg;
  import cie_pkg::*;

  localparam int unsigned DOMAIN_W = 8;
  localparam int unsigned OBJECT_W = 48;
  localparam int unsigned EPOCH_W = 64;
  localparam int unsigned SEQ_W = MDU_TAG_W - PKC_IDX_W;
  localparam int unsigned WAIT_COUNT_W = 32;

  localparam logic [DOMAIN_W-1:0] DOMAIN_CTR_LINE = 8'h10;
  localparam logic [DOMAIN_W-1:0] DOMAIN_XTS = 8'h11;
  localparam logic [DOMAIN_W-1:0] DOMAIN_CTR_BLOCK = 8'h20;
  localparam logic [DOMAIN_W-1:0] DOMAIN_CTR_NODE = 8'h21;

  localparam slot_t TREE_SLOT = slot_t'(KEY_IDS);

  // tag requests in flight in the tagger, each holding at most one pin
  localparam int unsigned TAG_SLOTS = (TRACKERS >= 64) ? 4 : 2;
  localparam int unsigned TAG_SLOT_W = $clog2(TAG_SLOTS);

  // waiters: one per tracker entry, then one per tagger slot
  localparam int unsigned WAITERS = TRACKERS + TAG_SLOTS;
  localparam int unsigned WAITER_W = $clog2(WAITERS);
  localparam int unsigned PIN_W = $clog2(WAITERS + 1);

  // GHASH length block of a 64-byte AAD and an empty ciphertext, in bits
  localparam block_t GCM_LENGTH_BLOCK = {64'd512, 64'd0};

  // derivation context of one entry
  typedef struct packed {
    slot_t               slot;
    logic [DOMAIN_W-1:0] domain;
    logic [OBJECT_W-1:0] object;
    logic [EPOCH_W-1:0]  epoch;
    gen_t                gen;
  } pkc_tag_t;

  typedef logic [PIN_W-1:0] pin_count_t;
  typedef logic [TAG_SLOT_W-1:0] tag_slot_t;
  typedef logic [WAITER_W-1:0] waiter_idx_t;

  // Tree keys of level 2 and above keep a share of the cache that page keys
  // cannot take, and write-back chains pass at most CHAIN_RUN waiting keys in
  // a row.
  localparam int unsigned TREE_RESERVE = (PKC_ENTRIES >= 128) ? 16 : 8;

  // shared entries needed for the pins of trackers, walks and chains at once
  localparam int unsigned PIN_ROOM = TRACKERS + 2 * WALK_SLOTS + 2 * CHAIN_SLOTS + 4;
  localparam int unsigned CHAIN_RUN = 3;
  localparam int unsigned UPPER_LEVEL = 2;

  // longest wait for a key, as the specification computes it
  localparam int unsigned DERIVE2_CYCLES = 510;
  localparam int unsigned DERIVE4_CYCLES = 958;
  localparam int unsigned DERIVE_ALLOWANCE = 64;
  localparam int unsigned WAIT_KEYS_ASKED = TRACKERS + WALK_SLOTS * (TREE_LEVELS + 1) + EVB_ENTRIES;
  localparam int unsigned WAIT_KEYS = (PKC_ENTRIES < WAIT_KEYS_ASKED) ? PKC_ENTRIES : WAIT_KEYS_ASKED;
  localparam int unsigned WAIT_JOBS = WAIT_KEYS + CHAIN_RUN * WAIT_KEYS;
  localparam int unsigned WAIT_PAIRS = (KEY_IDS < TRACKERS) ? KEY_IDS : TRACKERS;
  localparam int unsigned KEY_WAIT_BOUND = WAIT_JOBS * (DERIVE2_CYCLES + DERIVE_ALLOWANCE)
      + WAIT_PAIRS * (DERIVE4_CYCLES - DERIVE2_CYCLES) + WAITERS;

  // longest wait of a chain's key and of a counter-mode request, as the
  // specification computes them
  localparam int unsigned CHAIN_TURNS = (EVB_ENTRIES + CHAIN_RUN - 1) / CHAIN_RUN;
  localparam int unsigned CHAIN_KEY_WAIT_BOUND = (EVB_ENTRIES + CHAIN_TURNS)
      * (DERIVE2_CYCLES + DERIVE_ALLOWANCE) + (1 + CHAIN_TURNS) * (DERIVE4_CYCLES - DERIVE2_CYCLES)
      + WAITERS;
  localparam int unsigned MEM_LATENCY_CYCLES = 45;
  localparam int unsigned MEM_LINES_AHEAD = 2 * TRACKERS + 4 * WALK_SLOTS + EVB_ENTRIES
      + 2 * REENC_SLOTS;
  localparam int unsigned MEM_ACCESS_CYCLES = MEM_LATENCY_CYCLES
      + (MEM_LINES_AHEAD * 9 * BEATS + 7) / 8;
  localparam int unsigned PATH_LINES = TREE_LEVELS + 1;
  localparam int unsigned LEVEL_ALLOWANCE = 64;
  localparam int unsigned CHAIN_RUN_CYCLES = 2 * MEM_ACCESS_CYCLES + CHAIN_KEY_WAIT_BOUND
      + PATH_LINES * LEVEL_ALLOWANCE;
  localparam int unsigned CHAIN_END_CYCLES = CHAIN_SLOTS * CHAIN_RUN_CYCLES;
  localparam int unsigned VICTIM_WAIT_CYCLES = ((WALK_SLOTS + CHAIN_SLOTS - 1) / CHAIN_SLOTS + 1)
      * CHAIN_END_CYCLES;
  localparam int unsigned WALK_CYCLES = KEY_WAIT_BOUND + MEM_ACCESS_CYCLES + CHAIN_END_CYCLES
      + PATH_LINES * (LEVEL_ALLOWANCE + VICTIM_WAIT_CYCLES);
  localparam int unsigned WALK_SLOT_WAIT_CYCLES = ((TRACKERS - 1 + WALK_SLOTS - 1) / WALK_SLOTS)
      * WALK_CYCLES;
  localparam int unsigned PAGE_LINES = 1 << (PAGE_OFFSET_W - LINE_OFFSET_W);
  localparam int unsigned JOB_CYCLES = KEY_WAIT_BOUND
      + ((PAGE_LINES - 1 + REENC_SLOTS - 1) / REENC_SLOTS)
      * (2 * MEM_ACCESS_CYCLES + LEVEL_ALLOWANCE);
  localparam int unsigned CTR_REQUEST_BOUND = WALK_SLOT_WAIT_CYCLES + WALK_CYCLES + JOB_CYCLES
      + KEY_WAIT_BOUND + MEM_ACCESS_CYCLES + LEVEL_ALLOWANCE;

  // lookup into the cache from any client, a prefetch without a waiter
  typedef struct packed {
    waiter_idx_t waiter;
    logic prefetch;
    logic chain;
    logic ctr;
    pkc_tag_t tag;
  } pkc_request_t;

  // lookup of a tree-derived key by the tagger
  typedef struct packed {
    tag_slot_t slot;
    logic chain;
    meta_kind_e kind;
    logic [OBJECT_W-1:0] object;
    logic [EPOCH_W-1:0] epoch;
  } tag_lookup_t;

  // answer to a waiter, for the tracker or the tagger
  typedef struct packed {
    waiter_idx_t waiter;
    pkc_status_e status;
    pkc_idx_t entry;
  } wait_answer_t;

  // state of a lookup between its arrival and its answer
  typedef enum logic [1:0] {
    WAIT_PENDING = 2'd0,
    WAIT_READY   = 2'd1,
    WAIT_NO_KEY  = 2'd2,
    WAIT_TIMEOUT = 2'd3
  } wait_state_e;

endpackage
