// Page-key cache

module cie_pkc
  import cie_pkg::*;
  import cie_pkc_pkg::*;
#(
    parameter int unsigned ENTRIES = PKC_ENTRIES,
    parameter int unsigned RESERVE = TREE_RESERVE
) (
    input logic clk_i,
    input logic rst_ni,

    // lookups and pins from the tracker
    input  logic        trk_pkc_lookup_valid_i,
    output logic        pkc_trk_lookup_ready_o,
    input  pkc_lookup_t trk_pkc_lookup_i,
    output logic        pkc_trk_answer_valid_o,
    output pkc_answer_t pkc_trk_answer_o,
    input  logic        trk_pkc_release_valid_i,
    input  pkc_idx_t    trk_pkc_release_entry_i,

    // key reads, data one cycle after the read
    input  logic          trk_pkc_issue_rd_valid_i,
    input  pkc_idx_t      trk_pkc_issue_rd_entry_i,
    output key256_t       pkc_trk_issue_key_o,
    input  logic          trk_pkc_data_rd_valid_i,
    input  pkc_idx_t      trk_pkc_data_rd_entry_i,
    output xts_data_key_t pkc_trk_data_key_o,
    output ctr_data_key_t pkc_trk_ctr_data_o,

    // derivations through the key store
    output logic                         pkc_ks_derive_valid_o,
    input  logic                         ks_pkc_derive_ready_i,
    output ks_derive_req_t               pkc_ks_derive_o,
    input  gen_t           [  SLOTS-1:0] ks_pkc_gen_i,
    input  logic           [KEY_IDS-1:0] ks_pkc_xts_valid_i,
    input  logic           [  SLOTS-1:0] ks_pkc_ctr_valid_i,
    output logic           [  SLOTS-1:0] pkc_ks_slot_pinned_o,
    input  logic                         ks_zeroize_valid_i,
    input  slot_t                        ks_zeroize_slot_i,
    input  logic                         mdu_pkc_key_valid_i,
    input  mdu_session_t                 mdu_pkc_key_i,
    input  logic                         mde_tree_init_i,

    // AES side lane: XTS key expansion, H and the tagger's E_K(J0)
    output logic                         pkc_aes_side_valid_o,
    input  logic                         aes_pkc_side_ready_i,
    output key256_t                      pkc_aes_side_key_o,
    output block_t                       pkc_aes_side_data_o,
    output logic                         pkc_aes_side_final_key_o,
    output logic    [AES_SIDE_TAG_W-1:0] pkc_aes_side_tag_o,
    input  logic                         aes_pkc_side_valid_i,
    input  block_t                       aes_pkc_side_data_i,
    input  logic    [AES_SIDE_TAG_W-1:0] aes_pkc_side_tag_i,
    input  key256_t                      aes_pkc_side_final_pair_i,

    // GHASH side port: H powers, L*H and metadata tags
    output logic          pkc_ghash_valid_o,
    input  logic          ghash_pkc_ready_i,
    output ghash_req_t    pkc_ghash_req_o,
    input  logic          ghash_pkc_valid_i,
    input  ghash_result_t ghash_pkc_result_i,

    // counter block and node tags for the metadata engine
    input  logic             mde_tag_req_valid_i,
    output logic             tag_mde_req_ready_o,
    input  meta_tag_req_t    mde_tag_req_i,
    output logic             tag_mde_answer_valid_o,
    output meta_tag_answer_t tag_mde_answer_o,

    // tree-derived keys asked for ahead of their tag ops
    input  logic          mde_key_req_valid_i,
    input  meta_key_req_t mde_key_req_i,
    output logic          key_mde_req_ready_o,

    // key-wait limit and miss counter
    input  logic [31:0] regs_pkc_key_wait_limit_i,
    input  logic        rng_pkc_stalled_i,
    output logic        pkc_cnt_key_miss_o
);

  localparam int unsigned ENTRY_W = $clog2(ENTRIES);
  localparam int unsigned SLOT_SPAN = 2 ** SLOT_W;
  localparam int unsigned XTS_BANK_W = $bits(xts_data_key_t);
  localparam int unsigned CTR_BANK_W = $bits(ctr_data_key_t);
  localparam int unsigned BANK_W = (CTR_BANK_W > XTS_BANK_W) ? CTR_BANK_W : XTS_BANK_W;
  localparam int unsigned POWER_STEPS = 4;
  localparam int unsigned STEP_W = 3;
  localparam logic CLIENT_INSTALL = 1'b0;
  localparam logic CLIENT_TAGGER = 1'b1;
  localparam int unsigned PREFETCH_MARGIN = 4;
  localparam int unsigned PREFETCH_MAX = ENTRIES - RESERVE - WAITERS - PREFETCH_MARGIN;
  localparam int unsigned COUNT_W = ENTRY_W + 1;
  localparam int unsigned LEAF_COUNT = 2 ** ENTRY_W;

  typedef logic [ENTRIES-1:0] entry_vec_t;
  typedef logic [BANK_W-1:0] bank_word_t;
  typedef logic [STEP_W-1:0] step_t;
  typedef logic [COUNT_W-1:0] queue_count_t;

  // next victim of one share, found a cycle ahead of its use
  typedef struct packed {
    logic     found;
    logic     free;
    logic     cold;
    logic     waiting;
    pkc_idx_t entry;
  } victim_t;

  // check the size against the pins that can be held at once
  if (ENTRIES > PKC_ENTRIES || ENTRIES < 2) begin : gen_entries_check
    $error("ENTRIES must lie between 2 and PKC_ENTRIES");
  end
  if (ENTRIES < RESERVE + PIN_ROOM) begin : gen_pin_room_check
    $error(
        "%0d entries outside the reserved share, below the %0d pins of trackers, walks and chains",
        ENTRIES - RESERVE,
        PIN_ROOM
    );
  end
  if (TAG_SLOTS > 2 * WALK_SLOTS + 2 * CHAIN_SLOTS + 4) begin : gen_tag_slots_check
    $error("TAG_SLOTS %0d pins more than the entry rule leaves", TAG_SLOTS);
  end
  if (ENTRIES < RESERVE + WAITERS + PREFETCH_MARGIN + 1) begin : gen_reserve_check
    $error("RESERVE %0d leaves no room for prefetches beside the pins", RESERVE);
  end
  if (SEQ_W < 1) begin : gen_seq_check
    $error("MDU_TAG_W leaves no sequence bits beside the entry index");
  end

  // Find the lowest set bit with a tree of two-way picks, zero if none. A
  // loop that overwrites the index maps to a chain as long as the vector.
  function automatic pkc_idx_t first_entry(entry_vec_t vector);
    logic     [  LEAF_COUNT-1:0] leaf;
    logic     [2*LEAF_COUNT-1:0] found;
    pkc_idx_t                    index [2*LEAF_COUNT];
    leaf = LEAF_COUNT'(vector);
    found[0] = 1'b0;
    index[0] = '0;
    for (int unsigned i = 0; i < LEAF_COUNT; i++) begin
      found[LEAF_COUNT+i] = leaf[i];
      index[LEAF_COUNT+i] = leaf[i] ? pkc_idx_t'(i) : '0;
    end
    for (int unsigned n = LEAF_COUNT - 1; n >= 1; n--) begin
      found[n] = found[2*n] || found[2*n+1];
      index[n] = found[2*n] ? index[2*n] : index[2*n+1];
    end
    return index[1];
  endfunction

  // first set bit at or after start, wrapping
  function automatic pkc_idx_t next_entry(entry_vec_t vector, pkc_idx_t start);
    entry_vec_t upper;
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      upper[i] = vector[i] && pkc_idx_t'(i) >= start;
    end
    return |upper ? first_entry(upper) : first_entry(vector);
  endfunction

  // entries from start up to and including stop, wrapping
  function automatic entry_vec_t entry_span(pkc_idx_t start, pkc_idx_t stop);
    entry_vec_t vector;
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      vector[i] = start <= stop ? pkc_idx_t'(i) >= start && pkc_idx_t'(i) <= stop
                                : pkc_idx_t'(i) >= start || pkc_idx_t'(i) <= stop;
    end
    return vector;
  endfunction

  function automatic entry_vec_t entry_onehot(logic valid, pkc_idx_t index);
    entry_vec_t vector = '0;
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      vector[i] = valid && index == pkc_idx_t'(i);
    end
    return vector;
  endfunction

  // entry state, key material lives in the banks
  entry_vec_t                   entry_valid_q;
  entry_vec_t                   entry_ready_q;
  entry_vec_t                   entry_need_q;
  entry_vec_t                   entry_ctr_q;
  entry_vec_t                   entry_again_q;
  // Tags are matched in parallel, so keep them packed and out of memory inference.
  pkc_tag_t     [  ENTRIES-1:0] entry_tag_q;
  pin_count_t                   entry_pins_q         [    ENTRIES];
  entry_vec_t                   entry_pinned;
  pin_count_t                   entry_pins_next      [    ENTRIES];
  entry_vec_t                   victim_pinned_q;
  entry_vec_t                   entry_kill;

  // key state per slot, padded to every slot number
  gen_t         [    SLOTS-1:0] gen_q;
  logic                         tree_init_q;
  gen_t         [SLOT_SPAN-1:0] gen_span;
  logic         [SLOT_SPAN-1:0] xts_valid_span;
  logic         [SLOT_SPAN-1:0] ctr_valid_span;
  logic         [SLOT_SPAN-1:0] gen_moved;
  logic         [SLOT_SPAN-1:0] kill_xts;
  logic         [SLOT_SPAN-1:0] kill_ctr;
  logic         [SLOT_SPAN-1:0] kill_gen;

  // lookup pipeline
  logic                         lookup_ready_q;
  logic                         lookup_take;
  pkc_request_t                 request_in;
  logic                         lookup_valid_s1_q;
  pkc_request_t                 request_s1_q;
  pkc_tag_t                     tag_s1;
  entry_vec_t                   match_s1;
  logic                         lookup_valid_s2_q;
  waiter_idx_t                  waiter_s2_q;
  logic                         ctr_s2_q;
  pkc_tag_t                     tag_s2_q;
  entry_vec_t                   match_s2_q;
  entry_vec_t                   match_s2;
  logic                         prev_alloc_q;
  pkc_idx_t                     prev_entry_q;
  entry_vec_t                   prev_onehot_q;
  pkc_tag_t                     prev_tag_q;
  logic                         hit_s2;
  logic                         hit_ready_s2;
  pkc_idx_t                     hit_entry_s2;
  logic                         join_s2;
  logic                         no_key_s2;
  logic                         alloc_s2;
  logic                         prefetch_s2_q;
  logic                         chain_s2_q;
  entry_vec_t                   free_vec;
  entry_vec_t                   evict_vec;
  entry_vec_t                   wait_vec;
  logic                         load_hold;
  entry_vec_t                   keep_mask;
  entry_vec_t                   shared_drop_mask;
  entry_vec_t                   upper_drop_mask;
  logic                         may_alloc_s2;
  entry_vec_t                   entry_used_q;
  pkc_idx_t                     hand_q;
  pkc_idx_t                     upper_hand_q;
  logic                         hand_move;
  pkc_idx_t                     victim_entry;

  // reserved share for tree keys of level 2 and above
  entry_vec_t                   reserved_vec;
  victim_t                      shared_keep;
  victim_t                      shared_drop;
  victim_t                      upper_keep;
  victim_t                      upper_drop;
  victim_t                      shared_victim_q;
  victim_t                      upper_victim_q;
  entry_vec_t                   shared_used_clear;
  entry_vec_t                   upper_used_clear;
  entry_vec_t                   used_clear;
  logic                         upper_s2;
  logic                         upper_room;

  // prefetches, held back while many unpinned entries wait for their key
  logic                         prefetch_take;
  queue_count_t                 waiting_count;
  logic                         prefetch_room_q;

  // resolved lookup into the waiter table
  logic                         attach_valid;
  wait_state_e                  attach_state;
  pkc_idx_t                     attach_entry;
  logic                         attach_pin;
  logic                         waiter_answer_valid;
  wait_answer_t                 waiter_answer;

  // pins taken and given back, the taken ones and error answers a cycle late
  logic                         attach_pin_valid_q;
  pkc_idx_t                     attach_pin_entry_q;
  logic                         pick_unpin_valid;
  pkc_idx_t                     pick_unpin_entry;
  logic                         pick_unpin_valid_q;
  pkc_idx_t                     pick_unpin_entry_q;
  logic                         late_unpin_valid;
  pkc_idx_t                     late_unpin_entry;
  logic                         late_unpin_valid_q;
  pkc_idx_t                     late_unpin_entry_q;
  logic                         tag_release_valid_q;
  pkc_idx_t                     tag_release_entry_q;

  // derivation request and the one job in flight
  logic                         derive_load;
  logic                         derive_free;
  logic                         retry;
  logic                         result_take;
  pkc_idx_t                     outstanding_entry;

  // derivation queues in arrival order, chain keys apart
  logic                         promote_valid;
  logic                         candidate_valid;
  pkc_idx_t                     candidate_entry;
  entry_vec_t                   candidate_onehot;
  queue_count_t                 order_count;
  queue_count_t                 chain_count;

  // install: side lane, then the H powers on the GHASH side port
  logic                         install_busy_q;
  logic                         install_ctr_q;
  logic                         install_side_q;
  logic                         install_h_valid_q;
  logic                         install_ghash_valid;
  step_t                        install_issue_q;
  logic                         install_live_q;
  pkc_idx_t                     install_entry_q;
  key256_t                      install_k1_q;
  key256_t                      install_k2_q;
  block_t                       install_h_q;
  block_t                       install_power_q      [POWER_STEPS];
  step_t                        install_step_q;
  logic                         install_side_back;
  logic                         install_ghash_back;
  logic                         install_finish;
  logic                         install_write;
  entry_vec_t                   install_onehot;
  ghash_req_t                   install_ghash_req;
  key256_t                      issue_write_data;
  bank_word_t                   data_write_data;

  // tagger and its shares of the cache
  logic                         tag_lookup_valid;
  logic                         tag_lookup_ready;
  tag_lookup_t                  tag_lookup;
  logic                         tag_answer_valid;
  logic                         tag_release_valid;
  pkc_idx_t                     tag_release_entry;
  logic                         tag_key_read_valid;
  logic                         tag_power_read_valid;
  logic                         tag_key_read_grant;
  logic                         tag_power_read_grant;
  pkc_idx_t                     tag_read_entry;
  logic                         tag_side_valid;
  logic                         tag_side_ready;
  key256_t                      tag_side_key;
  block_t                       tag_side_data;
  tag_slot_t                    tag_side_slot;
  logic                         tag_ghash_valid;
  logic                         ghash_install_turn;
  logic                         ghash_wait_q;
  logic                         ghash_wait_tagger_q;
  logic                         tag_ghash_ready;
  ghash_req_t                   tag_ghash_req;
  tag_slot_t                    tag_ghash_slot;

  // bank reads
  logic                         issue_rd_valid;
  pkc_idx_t                     issue_rd_entry;
  logic                         data_rd_valid;
  pkc_idx_t                     data_rd_entry;
  bank_word_t                   data_rd_word;

  // key state per slot and the withdrawals it causes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_q <= '0;
      tree_init_q <= 1'b0;
    end else begin
      gen_q <= ks_pkc_gen_i;
      tree_init_q <= mde_tree_init_i;
    end
  end

  // Zeroize withdraws every entry of its slot. A generation change or a tree
  // initialization withdraws counter-mode entries only, so XTS pairs survive
  // the tree initialization. The tree initialization is taken a cycle late,
  // in the cycle the key store moves every generation, to keep the metadata
  // engine's tree state off the answer and the tracker's bank reads.
  always_comb begin
    gen_span = '0;
    xts_valid_span = '0;
    ctr_valid_span = '0;
    gen_moved = '0;
    for (int unsigned s = 0; s < SLOTS; s++) begin
      gen_span[s] = ks_pkc_gen_i[s];
      ctr_valid_span[s] = ks_pkc_ctr_valid_i[s];
      gen_moved[s] = gen_q[s] != ks_pkc_gen_i[s];
    end
    for (int unsigned s = 0; s < KEY_IDS; s++) begin
      xts_valid_span[s] = ks_pkc_xts_valid_i[s];
    end
    for (int unsigned s = 0; s < SLOT_SPAN; s++) begin
      kill_xts[s] = ks_zeroize_valid_i && ks_zeroize_slot_i == slot_t'(s);
      kill_gen[s] = kill_xts[s] || gen_moved[s];
      kill_ctr[s] = kill_gen[s] || tree_init_q;
    end
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      entry_kill[e] = kill_xts[entry_tag_q[e].slot]
          || (entry_ctr_q[e] && kill_ctr[entry_tag_q[e].slot]);
      entry_pinned[e] = entry_pins_q[e] != '0
          || (attach_pin_valid_q && attach_pin_entry_q == pkc_idx_t'(e));
    end
  end

  // accept lookups from the cycle after reset, the tracker first, prefetches last
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_ready_q <= 1'b0;
    end else begin
      lookup_ready_q <= 1'b1;
    end
  end

  assign pkc_trk_lookup_ready_o = lookup_ready_q;
  assign tag_lookup_ready = lookup_ready_q && !trk_pkc_lookup_valid_i;
  assign key_mde_req_ready_o = lookup_ready_q && !trk_pkc_lookup_valid_i && !tag_lookup_valid
      && prefetch_room_q;
  assign prefetch_take = mde_key_req_valid_i && key_mde_req_ready_o;
  assign lookup_take = lookup_ready_q && (trk_pkc_lookup_valid_i || tag_lookup_valid)
      || prefetch_take;

  always_comb begin
    request_in = '0;
    if (trk_pkc_lookup_valid_i) begin
      request_in.waiter = waiter_idx_t'(trk_pkc_lookup_i.idx);
      request_in.ctr = trk_pkc_lookup_i.ctr;
      request_in.tag.slot = slot_t'(trk_pkc_lookup_i.key_id);
      if (trk_pkc_lookup_i.ctr) begin
        request_in.tag.domain = DOMAIN_CTR_LINE;
        request_in.tag.object = OBJECT_W'(trk_pkc_lookup_i.page);
        request_in.tag.epoch  = trk_pkc_lookup_i.major;
      end else begin
        request_in.tag.domain = DOMAIN_XTS;
      end
    end else if (tag_lookup_valid) begin
      request_in.waiter = waiter_idx_t'(TRACKERS) + waiter_idx_t'(tag_lookup.slot);
      request_in.chain = tag_lookup.chain;
      request_in.ctr = 1'b1;
      request_in.tag.slot = TREE_SLOT;
      request_in.tag.domain = tag_lookup.kind == META_NODE ? DOMAIN_CTR_NODE : DOMAIN_CTR_BLOCK;
      request_in.tag.object = tag_lookup.object;
      request_in.tag.epoch = tag_lookup.epoch;
    end else begin
      request_in.prefetch = 1'b1;
      request_in.chain = mde_key_req_i.chain;
      request_in.ctr = 1'b1;
      request_in.tag.slot = TREE_SLOT;
      request_in.tag.domain = mde_key_req_i.kind == META_NODE ? DOMAIN_CTR_NODE : DOMAIN_CTR_BLOCK;
      request_in.tag.object = mde_key_req_i.object;
      request_in.tag.epoch = mde_key_req_i.epoch;
    end
  end

  // Count the entries that wait for a key without a pin, which only
  // prefetches and timed-out lookups leave. Prefetches stop short of the
  // shared entries that the waiters' pins may need, with a margin for the
  // lookups in flight and the count taken a cycle late.
  always_comb begin
    waiting_count = '0;
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      waiting_count += queue_count_t'(entry_valid_q[e] && !entry_ready_q[e] && !entry_pinned[e]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefetch_room_q <= 1'b0;
    end else begin
      prefetch_room_q <= waiting_count < queue_count_t'(PREFETCH_MAX);
    end
  end

  // stage 1: match the context against every entry
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_valid_s1_q <= 1'b0;
    end else begin
      lookup_valid_s1_q <= lookup_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lookup_take) begin
      request_s1_q <= request_in;
    end
  end

  // XTS pairs carry no generation, so only a zeroize withdraws them
  always_comb begin
    tag_s1 = request_s1_q.tag;
    tag_s1.gen = request_s1_q.ctr ? gen_span[request_s1_q.tag.slot] : '0;
  end

  always_comb begin
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      match_s1[e] = entry_valid_q[e] && entry_tag_q[e] == tag_s1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_valid_s2_q <= 1'b0;
    end else begin
      lookup_valid_s2_q <= lookup_valid_s1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lookup_valid_s1_q) begin
      waiter_s2_q <= request_s1_q.waiter;
      prefetch_s2_q <= request_s1_q.prefetch;
      chain_s2_q <= request_s1_q.chain;
      ctr_s2_q <= request_s1_q.ctr;
      tag_s2_q <= tag_s1;
      match_s2_q <= match_s1;
    end
  end

  // Stage 2: resolve. The match was taken before the previous lookup's
  // allocation, so that entry is masked out and a lookup of the same key
  // joins it instead. Tags of valid entries are unique, so at most one entry
  // matches and the reads below are AND-OR reductions over the match.
  assign install_onehot = entry_onehot(install_write, install_entry_q);
  assign match_s2 = match_s2_q & entry_valid_q & ~prev_onehot_q;
  assign hit_s2 = |match_s2;
  assign hit_entry_s2 = first_entry(match_s2);
  assign hit_ready_s2 = |(match_s2 & (entry_ready_q | install_onehot));
  assign join_s2 = prev_alloc_q && prev_tag_q == tag_s2_q;
  assign no_key_s2 = ctr_s2_q
      ? !ctr_valid_span[tag_s2_q.slot] || kill_ctr[tag_s2_q.slot]
      : !xts_valid_span[tag_s2_q.slot] || kill_xts[tag_s2_q.slot];
  assign alloc_s2 = lookup_valid_s2_q && !no_key_s2 && !hit_s2 && !join_s2;

  // the top RESERVE entries form the reserved share
  always_comb begin
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      reserved_vec[e] = e >= ENTRIES - RESERVE;
    end
  end

  assign upper_s2 = tag_s2_q.slot == TREE_SLOT && tag_s2_q.domain == DOMAIN_CTR_NODE
      && tag_s2_q.object[OBJECT_W-1-:8] >= 8'(UPPER_LEVEL);

  // victim within one share: free, else cold, else from the hand, else waiting
  function automatic victim_t share_victim(entry_vec_t free, entry_vec_t cold, entry_vec_t evict,
                                           entry_vec_t waiting, pkc_idx_t hand);
    victim_t victim;
    victim.found   = |(free | evict | waiting);
    victim.free    = |free;
    victim.cold    = |cold;
    victim.waiting = !(|(free | evict));
    if (|free) begin
      victim.entry = first_entry(free);
    end else if (|cold) begin
      victim.entry = next_entry(cold, hand);
    end else if (|evict) begin
      victim.entry = next_entry(evict, hand);
    end else begin
      victim.entry = first_entry(waiting);
    end
    return victim;
  endfunction

  // Replace a free entry first, then an installed one nobody pins. The
  // installed ones are taken in turn from a hand that passes over entries
  // used since it last came by, so a key derived for a chain or a hot page
  // outlives a burst of misses on other pages. Keys of tree levels 2 and up
  // take the reserved share while it has room and spill into the shared
  // entries, and every other key stays in the shared entries, so page-key
  // churn never evicts the upper tree keys. Each share has its own hand.
  //
  // Keys whose lookups all timed out in a health alarm stay queued without a
  // pin, and nothing bounds their number. When the shared entries hold
  // nothing else to replace, such a key gives up its entry, as long as its
  // derivation has not started: still queued, not the pick of this cycle, not
  // a retry, and not allocated in the previous cycle, whose pin is not counted
  // yet.
  always_comb begin
    free_vec = ~entry_valid_q & ~victim_pinned_q;
    evict_vec = entry_valid_q & entry_ready_q & ~victim_pinned_q;
    wait_vec  = entry_valid_q & ~entry_ready_q & entry_need_q & ~entry_again_q & ~victim_pinned_q
        & ~prev_onehot_q & ~(candidate_valid ? candidate_onehot : '0);
  end

  // search one share, leaving out the entries of a mask
  function automatic victim_t search_share(entry_vec_t mask, entry_vec_t share, pkc_idx_t hand,
                                           logic take_waiting);
    entry_vec_t free;
    entry_vec_t evict;
    entry_vec_t waiting;
    free    = free_vec & mask & share;
    evict   = evict_vec & mask & share;
    waiting = take_waiting ? wait_vec & mask & share : '0;
    return share_victim(free, evict & ~entry_used_q, evict, waiting, hand);
  endfunction

  // Search for the next victim of each share in the cycle before it is used,
  // so that an allocation starts from flops. Leave out the entries that this
  // cycle's lookup hits, and search each share a second time without its
  // current victim, which the lookup may allocate. The miss check then only
  // picks one of the two results. A miss answered no_key also takes the
  // second result, which narrows the choice for a cycle.
  assign may_alloc_s2 = lookup_valid_s2_q && !hit_s2 && !join_s2;

  always_comb begin
    keep_mask = lookup_valid_s2_q ? ~match_s2_q : '1;
    shared_drop_mask = keep_mask & ~entry_onehot(1'b1, shared_victim_q.entry);
    upper_drop_mask = keep_mask & ~entry_onehot(1'b1, upper_victim_q.entry);
    shared_keep = search_share(keep_mask, ~reserved_vec, hand_q, 1'b1);
    shared_drop = search_share(shared_drop_mask, ~reserved_vec, hand_q, 1'b1);
    upper_keep = search_share(keep_mask, reserved_vec, upper_hand_q, 1'b0);
    upper_drop = search_share(upper_drop_mask, reserved_vec, upper_hand_q, 1'b0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shared_victim_q <= '0;
      upper_victim_q  <= '0;
    end else begin
      shared_victim_q <= may_alloc_s2 && !upper_room ? shared_drop : shared_keep;
      upper_victim_q  <= may_alloc_s2 && upper_room ? upper_drop : upper_keep;
    end
  end

  assign upper_room   = upper_s2 && upper_victim_q.found;
  assign victim_entry = upper_room ? upper_victim_q.entry : shared_victim_q.entry;

  // hand moves and the used bits they pass over, per share
  always_comb begin
    shared_used_clear = ~reserved_vec &
        (shared_victim_q.cold ? entry_span(hand_q, shared_victim_q.entry) : '1);
    upper_used_clear = reserved_vec &
        (upper_victim_q.cold ? entry_span(upper_hand_q, upper_victim_q.entry) : '1);
    if (upper_room) begin
      hand_move  = alloc_s2 && !upper_victim_q.free && !upper_victim_q.waiting;
      used_clear = upper_used_clear;
    end else begin
      hand_move  = alloc_s2 && !shared_victim_q.free && !shared_victim_q.waiting;
      used_clear = shared_used_clear;
    end
  end

  // a freshly installed key counts as used, so a prefetched one waits for its tag op
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_used_q <= '0;
      hand_q <= '0;
      upper_hand_q <= '0;
    end else begin
      if (hand_move) begin
        if (upper_room) begin
          upper_hand_q <= upper_victim_q.entry + 1'b1;
        end else begin
          hand_q <= shared_victim_q.entry + 1'b1;
        end
        entry_used_q <= entry_used_q & ~used_clear;
      end
      if (lookup_valid_s2_q && hit_s2) begin
        entry_used_q <= entry_used_q | match_s2;
      end
      if (install_write) begin
        entry_used_q[install_entry_q] <= 1'b1;
      end
    end
  end

  // a prefetch attaches no waiter and takes no pin
  always_comb begin
    attach_valid = lookup_valid_s2_q && !prefetch_s2_q;
    attach_pin   = !no_key_s2;
    attach_entry = hit_s2 ? hit_entry_s2 : join_s2 ? prev_entry_q : victim_entry;
    if (no_key_s2) begin
      attach_state = WAIT_NO_KEY;
    end else if (hit_s2 && hit_ready_s2) begin
      attach_state = WAIT_READY;
    end else begin
      attach_state = WAIT_PENDING;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_alloc_q  <= 1'b0;
      prev_onehot_q <= '0;
      prev_entry_q  <= '0;
    end else begin
      prev_alloc_q  <= alloc_s2;
      prev_onehot_q <= entry_onehot(alloc_s2, victim_entry);
      if (alloc_s2) begin
        prev_entry_q <= victim_entry;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_s2) begin
      prev_tag_q <= tag_s2_q;
    end
  end

  // waiters and answers
  cie_pkc_waiters #(
      .SLOT_SPAN(SLOT_SPAN)
  ) u_waiters (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .attach_valid_i    (attach_valid),
      .attach_waiter_i   (waiter_s2_q),
      .attach_slot_i     (tag_s2_q.slot),
      .attach_ctr_i      (ctr_s2_q),
      .attach_state_i    (attach_state),
      .attach_entry_i    (attach_entry),
      .attach_pinned_i   (attach_pin),
      .install_valid_i   (install_write),
      .install_entry_i   (install_entry_q),
      .kill_xts_i        (kill_xts),
      .kill_ctr_i        (kill_ctr),
      .kill_gen_i        (kill_gen),
      .tree_init_i       (mde_tree_init_i),
      .stalled_i         (rng_pkc_stalled_i),
      .wait_limit_i      (regs_pkc_key_wait_limit_i),
      .answer_valid_o    (waiter_answer_valid),
      .answer_o          (waiter_answer),
      .pick_unpin_valid_o(pick_unpin_valid),
      .pick_unpin_entry_o(pick_unpin_entry),
      .late_unpin_valid_o(late_unpin_valid),
      .late_unpin_entry_o(late_unpin_entry)
  );

  // split the answers between the tracker and the tagger
  assign pkc_trk_answer_valid_o = waiter_answer_valid
      && waiter_answer.waiter < waiter_idx_t'(TRACKERS);
  assign pkc_trk_answer_o = '{
          idx: trk_idx_t'(waiter_answer.waiter),
          status: waiter_answer.status,
          entry: waiter_answer.entry
      };
  assign tag_answer_valid = waiter_answer_valid && waiter_answer.waiter >= waiter_idx_t'(TRACKERS);

  // Register the pins that a lookup takes and that answers and the tagger
  // give back, so the count update starts from flops. The taken pin already
  // counts in entry_pinned while it waits, and a pin given back late only
  // keeps its entry from replacement a cycle longer.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      attach_pin_valid_q  <= 1'b0;
      attach_pin_entry_q  <= '0;
      pick_unpin_valid_q  <= 1'b0;
      pick_unpin_entry_q  <= '0;
      late_unpin_valid_q  <= 1'b0;
      late_unpin_entry_q  <= '0;
      tag_release_valid_q <= 1'b0;
      tag_release_entry_q <= '0;
    end else begin
      attach_pin_valid_q  <= attach_valid && attach_pin;
      pick_unpin_valid_q  <= pick_unpin_valid;
      late_unpin_valid_q  <= late_unpin_valid;
      tag_release_valid_q <= tag_release_valid;
      if (attach_valid && attach_pin) begin
        attach_pin_entry_q <= attach_entry;
      end
      if (pick_unpin_valid) begin
        pick_unpin_entry_q <= pick_unpin_entry;
      end
      if (late_unpin_valid) begin
        late_unpin_entry_q <= late_unpin_entry;
      end
      if (tag_release_valid) begin
        tag_release_entry_q <= tag_release_entry;
      end
    end
  end

  // pin counts after this cycle's takes and returns
  always_comb begin
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      entry_pins_next[e] = entry_pins_q[e]
          + pin_count_t'(attach_pin_valid_q && attach_pin_entry_q == pkc_idx_t'(e))
          - pin_count_t'(pick_unpin_valid_q && pick_unpin_entry_q == pkc_idx_t'(e))
          - pin_count_t'(trk_pkc_release_valid_i && trk_pkc_release_entry_i == pkc_idx_t'(e))
          - pin_count_t'(tag_release_valid_q && tag_release_entry_q == pkc_idx_t'(e))
          - pin_count_t'(late_unpin_valid_q && late_unpin_entry_q == pkc_idx_t'(e));
    end
  end

  // Keep the pins of the victim search in flops of their own, so that the
  // search starts from registers. They also hold the pin that this cycle's hit
  // or join takes, and a hit answered no_key counts as pinned for one cycle,
  // which only narrows the choice. An entry allocated in this cycle is left
  // out of the next search through prev_onehot_q instead.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      victim_pinned_q <= '0;
    end else begin
      for (int unsigned e = 0; e < ENTRIES; e++) begin
        victim_pinned_q[e] <= entry_pins_next[e] != '0 || (attach_valid
            && (match_s2[e] || (join_s2 && prev_onehot_q[e])));
      end
    end
  end

  // entry flags, pins and tags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q <= '0;
      entry_ready_q <= '0;
      entry_need_q  <= '0;
      entry_ctr_q   <= '0;
      entry_again_q <= '0;
      for (int unsigned e = 0; e < ENTRIES; e++) begin
        entry_pins_q[e] <= '0;
      end
    end else begin
      for (int unsigned e = 0; e < ENTRIES; e++) begin
        entry_pins_q[e] <= entry_pins_next[e];

        if (alloc_s2 && victim_entry == pkc_idx_t'(e)) begin
          entry_valid_q[e] <= 1'b1;
          entry_ready_q[e] <= 1'b0;
          entry_need_q[e]  <= 1'b1;
          entry_ctr_q[e]   <= ctr_s2_q;
          entry_again_q[e] <= 1'b0;
        end else if (entry_kill[e]) begin
          entry_valid_q[e] <= 1'b0;
          entry_ready_q[e] <= 1'b0;
          entry_need_q[e]  <= 1'b0;
        end else begin
          if (install_onehot[e]) begin
            entry_ready_q[e] <= 1'b1;
          end
          if (derive_load && candidate_onehot[e]) begin
            entry_need_q[e]  <= 1'b0;
            entry_again_q[e] <= 1'b0;
          end else if (retry && outstanding_entry == pkc_idx_t'(e)) begin
            entry_need_q[e]  <= 1'b1;
            entry_again_q[e] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_s2) begin
      entry_tag_q[victim_entry] <= tag_s2_q;
    end
  end

  // Derivation queues. An entry that needs a key joins the order queue when
  // it is allocated, or the chain queue when a write-back chain asked for it.
  // A chain lookup or prefetch that finds its key still waiting also puts the
  // entry in the chain queue. Pushes are taken a cycle after the lookup so
  // that they start from flops.
  assign promote_valid = lookup_valid_s2_q && chain_s2_q && !no_key_s2
      && |((match_s2 | (join_s2 ? prev_onehot_q : '0)) & entry_need_q);

  // A waiting key that gives up its entry in the cycle the queue picks it is
  // not loaded, and the new key goes back into a queue with the allocation.
  assign load_hold = alloc_s2 && candidate_valid && candidate_entry == victim_entry;

  cie_pkc_queue #(
      .ENTRIES(ENTRIES)
  ) u_queue (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .push_valid_i      (alloc_s2 || promote_valid),
      .push_chain_i      (chain_s2_q),
      .push_entry_i      (attach_entry),
      .unit_free_i       (derive_free),
      .load_hold_i       (load_hold),
      .retry_valid_i     (retry),
      .retry_entry_i     (outstanding_entry),
      .entry_need_i      (entry_need_q),
      .candidate_valid_o (candidate_valid),
      .candidate_entry_o (candidate_entry),
      .candidate_onehot_o(candidate_onehot),
      .load_o            (derive_load),
      .order_count_o     (order_count),
      .chain_count_o     (chain_count)
  );

  // request and the one job in flight
  cie_pkc_derive #(
      .ENTRIES  (ENTRIES),
      .SLOT_SPAN(SLOT_SPAN)
  ) u_derive (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .candidate_valid_i    (candidate_valid),
      .candidate_entry_i    (candidate_entry),
      .candidate_onehot_i   (candidate_onehot),
      .load_i               (derive_load),
      .entry_tag_i          (entry_tag_q),
      .entry_ctr_i          (entry_ctr_q),
      .entry_again_i        (entry_again_q),
      .entry_kill_i         (entry_kill),
      .gen_span_i           (gen_span),
      .gen_moved_i          (gen_moved),
      .pkc_ks_derive_valid_o(pkc_ks_derive_valid_o),
      .ks_pkc_derive_ready_i(ks_pkc_derive_ready_i),
      .pkc_ks_derive_o      (pkc_ks_derive_o),
      .mdu_pkc_key_valid_i  (mdu_pkc_key_valid_i),
      .mdu_pkc_key_tag_i    (mdu_pkc_key_i.tag),
      .rng_pkc_stalled_i    (rng_pkc_stalled_i),
      .install_free_i       (!install_busy_q),
      .free_o               (derive_free),
      .result_take_o        (result_take),
      .retry_o              (retry),
      .outstanding_entry_o  (outstanding_entry),
      .key_miss_o           (pkc_cnt_key_miss_o)
  );

  // Install: the side lane expands K1 for an XTS pair or computes H = E_K(0)
  // for a counter-mode key, then the GHASH side port forms H^2 to H^5 and L*H.
  assign install_side_back = aes_pkc_side_valid_i && aes_pkc_side_tag_i[0] == CLIENT_INSTALL;
  assign install_ghash_back = ghash_pkc_valid_i && ghash_pkc_result_i.tag[0] == CLIENT_INSTALL;
  assign install_finish = install_busy_q && (install_ctr_q
      ? install_ghash_back && install_step_q == step_t'(POWER_STEPS)
      : install_side_back);
  assign install_write = install_finish && install_live_q && !entry_kill[install_entry_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      install_busy_q    <= 1'b0;
      install_ctr_q     <= 1'b0;
      install_side_q    <= 1'b0;
      install_h_valid_q <= 1'b0;
      install_live_q    <= 1'b0;
      install_entry_q   <= '0;
      install_issue_q   <= '0;
      install_step_q    <= '0;
    end else begin
      if (result_take) begin
        install_busy_q    <= 1'b1;
        install_ctr_q     <= entry_ctr_q[outstanding_entry];
        install_side_q    <= 1'b1;
        install_h_valid_q <= 1'b0;
        install_live_q    <= 1'b1;
        install_entry_q   <= outstanding_entry;
        install_issue_q   <= '0;
        install_step_q    <= '0;
      end else begin
        if (pkc_aes_side_valid_o && aes_pkc_side_ready_i && install_side_q) begin
          install_side_q <= 1'b0;
        end
        if (install_busy_q && install_ctr_q && install_side_back) begin
          install_h_valid_q <= 1'b1;
        end
        if (install_ghash_valid && ghash_pkc_ready_i && ghash_install_turn) begin
          install_issue_q <= install_issue_q + 1'b1;
        end
        if (install_busy_q && install_ghash_back) begin
          install_step_q <= install_step_q + 1'b1;
        end
        if (install_finish) begin
          install_busy_q <= 1'b0;
        end
        if (entry_kill[install_entry_q]) begin
          install_live_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (result_take) begin
      install_k1_q <= {mdu_pkc_key_i.key[0], mdu_pkc_key_i.key[1]};
      install_k2_q <= {mdu_pkc_key_i.key[2], mdu_pkc_key_i.key[3]};
    end
    if (install_busy_q && install_side_back) begin
      install_h_q <= aes_pkc_side_data_i;
    end
    for (int unsigned step = 0; step < POWER_STEPS; step++) begin
      if (install_ghash_back && install_step_q == step_t'(step)) begin
        install_power_q[step] <= ghash_pkc_result_i.hash;
      end
    end
  end

  // Issue each product once its factors are back, so the five products take
  // three GHASH round trips (H^2, then H^3 and H^2 * H^2, then H^2 * H^3 and
  // L*H). Results return in issue order, and L*H goes last because it is
  // written to the bank straight from the port.
  always_comb begin
    unique case (install_issue_q)
      3'd0: install_ghash_valid = install_h_valid_q;
      3'd1, 3'd2: install_ghash_valid = install_step_q >= 3'd1;
      3'd3: install_ghash_valid = install_step_q >= 3'd2;
      3'd4: install_ghash_valid = 1'b1;
      default: install_ghash_valid = 1'b0;
    endcase
    install_ghash_valid = install_ghash_valid && install_busy_q && install_ctr_q;
  end

  always_comb begin
    install_ghash_req = '0;
    unique case (install_issue_q)
      3'd0: begin
        install_ghash_req.pair[0].power = install_h_q;
        install_ghash_req.pair[0].block = install_h_q;
      end
      3'd1: begin
        install_ghash_req.pair[0].power = install_h_q;
        install_ghash_req.pair[0].block = install_power_q[0];
      end
      3'd2: begin
        install_ghash_req.pair[0].power = install_power_q[0];
        install_ghash_req.pair[0].block = install_power_q[0];
      end
      3'd3: begin
        install_ghash_req.pair[0].power = install_power_q[0];
        install_ghash_req.pair[0].block = install_power_q[1];
      end
      default: begin
        install_ghash_req.pair[0].power = install_h_q;
        install_ghash_req.pair[0].block = GCM_LENGTH_BLOCK;
      end
    endcase
    install_ghash_req.tag = {{(GHASH_TAG_W - 1) {1'b0}}, CLIENT_INSTALL};
  end

  // side lane, the install first
  assign tag_side_ready = aes_pkc_side_ready_i && !install_side_q;
  assign pkc_aes_side_valid_o = install_side_q || tag_side_valid;
  assign pkc_aes_side_key_o = install_side_q ? install_k1_q : tag_side_key;
  assign pkc_aes_side_data_o = install_side_q ? '0 : tag_side_data;
  assign pkc_aes_side_final_key_o = install_side_q && !install_ctr_q;
  assign pkc_aes_side_tag_o = install_side_q ? {{(AES_SIDE_TAG_W - 1) {1'b0}}, CLIENT_INSTALL}
                                             : {
    (AES_SIDE_TAG_W - 1 - TAG_SLOT_W)'(0), tag_side_slot, CLIENT_TAGGER
  };

  // GHASH side port, the install first. The unit wants a refused op held
  // unchanged, so the client that was refused keeps the port.
  assign ghash_install_turn = ghash_wait_q ? !ghash_wait_tagger_q : install_ghash_valid;
  assign tag_ghash_ready = ghash_pkc_ready_i && !ghash_install_turn;
  assign pkc_ghash_valid_o = install_ghash_valid || tag_ghash_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ghash_wait_q <= 1'b0;
      ghash_wait_tagger_q <= 1'b0;
    end else begin
      ghash_wait_q <= pkc_ghash_valid_o && !ghash_pkc_ready_i;
      ghash_wait_tagger_q <= !ghash_install_turn;
    end
  end

  always_comb begin
    if (ghash_install_turn) begin
      pkc_ghash_req_o = install_ghash_req;
    end else begin
      pkc_ghash_req_o = tag_ghash_req;
      pkc_ghash_req_o.tag = {(GHASH_TAG_W - 1 - TAG_SLOT_W)'(0), tag_ghash_slot, CLIENT_TAGGER};
    end
  end

  // bank contents per mode
  always_comb begin
    ctr_data_key_t ctr_word;
    ctr_word.power = {
      install_power_q[0], install_power_q[1], install_power_q[2], install_power_q[3]
    };
    ctr_word.length_product = ghash_pkc_result_i.hash;
    if (install_ctr_q) begin
      issue_write_data = install_k1_q;
      data_write_data  = bank_word_t'(ctr_word);
    end else begin
      issue_write_data = install_k2_q;
      data_write_data  = {install_k1_q, aes_pkc_side_final_pair_i, (BANK_W - XTS_BANK_W)'(0)};
    end
  end

  // bank reads, the tracker first
  assign tag_key_read_grant = tag_key_read_valid && !trk_pkc_issue_rd_valid_i;
  assign tag_power_read_grant = tag_power_read_valid && !trk_pkc_data_rd_valid_i;
  assign issue_rd_valid = trk_pkc_issue_rd_valid_i || tag_key_read_grant;
  assign issue_rd_entry = trk_pkc_issue_rd_valid_i ? trk_pkc_issue_rd_entry_i : tag_read_entry;
  assign data_rd_valid = trk_pkc_data_rd_valid_i || tag_power_read_grant;
  assign data_rd_entry = trk_pkc_data_rd_valid_i ? trk_pkc_data_rd_entry_i : tag_read_entry;

  // issue bank: K2 of a pair, or the counter-mode K
  cie_ram_1r1w #(
      .WIDTH($bits(key256_t)),
      .DEPTH(ENTRIES)
  ) u_issue_bank (
      .clk_i    (clk_i),
      .wr_en_i  (install_write),
      .wr_addr_i(install_entry_q[ENTRY_W-1:0]),
      .wr_data_i(issue_write_data),
      .rd_en_i  (issue_rd_valid),
      .rd_addr_i(issue_rd_entry[ENTRY_W-1:0]),
      .rd_data_o(pkc_trk_issue_key_o)
  );

  // data bank: K1 and its final round key pair, or the H powers and L*H
  cie_ram_1r1w #(
      .WIDTH(BANK_W),
      .DEPTH(ENTRIES)
  ) u_data_bank (
      .clk_i    (clk_i),
      .wr_en_i  (install_write),
      .wr_addr_i(install_entry_q[ENTRY_W-1:0]),
      .wr_data_i(data_write_data),
      .rd_en_i  (data_rd_valid),
      .rd_addr_i(data_rd_entry[ENTRY_W-1:0]),
      .rd_data_o(data_rd_word)
  );

  assign pkc_trk_data_key_o = xts_data_key_t'(data_rd_word[BANK_W-1-:XTS_BANK_W]);
  assign pkc_trk_ctr_data_o = ctr_data_key_t'(data_rd_word[CTR_BANK_W-1:0]);

  // counter block and node tags
  cie_pkc_tagger u_tagger (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .mde_tag_req_valid_i       (mde_tag_req_valid_i),
      .tag_mde_req_ready_o       (tag_mde_req_ready_o),
      .mde_tag_req_i             (mde_tag_req_i),
      .tag_mde_answer_valid_o    (tag_mde_answer_valid_o),
      .tag_mde_answer_o          (tag_mde_answer_o),
      .tag_pkc_lookup_valid_o    (tag_lookup_valid),
      .pkc_tag_lookup_ready_i    (tag_lookup_ready),
      .tag_pkc_lookup_o          (tag_lookup),
      .pkc_tag_answer_valid_i    (tag_answer_valid),
      .pkc_tag_answer_slot_i     (tag_slot_t'(waiter_answer.waiter - waiter_idx_t'(TRACKERS))),
      .pkc_tag_answer_status_i   (waiter_answer.status),
      .pkc_tag_answer_entry_i    (waiter_answer.entry),
      .tag_pkc_release_valid_o   (tag_release_valid),
      .tag_pkc_release_entry_o   (tag_release_entry),
      .tag_pkc_key_read_valid_o  (tag_key_read_valid),
      .pkc_tag_key_read_ready_i  (!trk_pkc_issue_rd_valid_i),
      .tag_pkc_power_read_valid_o(tag_power_read_valid),
      .pkc_tag_power_read_ready_i(!trk_pkc_data_rd_valid_i),
      .tag_pkc_read_entry_o      (tag_read_entry),
      .pkc_tag_key_i             (pkc_trk_issue_key_o),
      .pkc_tag_powers_i          (pkc_trk_ctr_data_o),
      .tag_side_valid_o          (tag_side_valid),
      .side_tag_ready_i          (tag_side_ready),
      .tag_side_key_o            (tag_side_key),
      .tag_side_data_o           (tag_side_data),
      .tag_side_slot_o           (tag_side_slot),
      .side_tag_valid_i          (aes_pkc_side_valid_i && aes_pkc_side_tag_i[0] == CLIENT_TAGGER),
      .side_tag_slot_i           (aes_pkc_side_tag_i[TAG_SLOT_W:1]),
      .side_tag_data_i           (aes_pkc_side_data_i),
      .tag_ghash_valid_o         (tag_ghash_valid),
      .ghash_tag_ready_i         (tag_ghash_ready),
      .tag_ghash_req_o           (tag_ghash_req),
      .tag_ghash_slot_o          (tag_ghash_slot),
      .ghash_tag_valid_i         (ghash_pkc_valid_i && ghash_pkc_result_i.tag[0] == CLIENT_TAGGER),
      .ghash_tag_slot_i          (ghash_pkc_result_i.tag[TAG_SLOT_W:1]),
      .ghash_tag_hash_i          (ghash_pkc_result_i.hash)
  );

  // slots with a withdrawn entry still pinned
  always_comb begin
    pkc_ks_slot_pinned_o = '0;
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      if (!entry_valid_q[e] && entry_pinned[e]) begin
        pkc_ks_slot_pinned_o[entry_tag_q[e].slot] = 1'b1;
      end
    end
  end

endmodule
