// Metadata engine eviction buffer

module cie_mde_evb
  import cie_pkg::*;
  import cie_mdc_pkg::*;
  import cie_mde_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input addr_t ctr_base_i,
    input addr_t tree_base_i,
    input node_tag_t root_i[TREE_ARITY],
    input tree_gen_t generation_i,
    input logic abort_i,
    input logic drop_i,
    input logic failed_i,

    // reservation for a walk fill, and the dirty victim it evicts
    output logic                         room_o,
    input  logic                         reserve_i,
    input  logic                         fill_done_i,
    input  logic                         evict_valid_i,
    output logic                         evict_ready_o,
    input  mdc_evict_t                   evict_i,
    output logic                         idle_o,
    output logic                         done_o,
    output logic       [CHAIN_SLOTS-1:0] take_o,
    output logic       [CHAIN_SLOTS-1:0] end_o,

    // footprints of the chains: page, victim level and highest probe
    output logic      [CHAIN_SLOTS-1:0] chain_active_o,
    output page_idx_t                   chain_page_o  [CHAIN_SLOTS],
    output level_t                      chain_low_o   [CHAIN_SLOTS],
    output level_t                      chain_high_o  [CHAIN_SLOTS],

    // probe by the walk, answered with the lookup answer of the cache
    input  logic                        walk_probe_i,
    input  meta_key_t                   walk_probe_key_i,
    input  slot_idx_t                   walk_probe_slot_i,
    output logic                        probe_hit_o,
    output evb_idx_t                    probe_entry_o,
    output logic                        probe_ready_o,
    output node_tag_t                   probe_slot_tag_o,
    output logic      [EVB_ENTRIES-1:0] entry_valid_o,
    output logic      [EVB_ENTRIES-1:0] entry_ready_o,

    // probe by the lookup pipeline, answered with the block's counters
    input  logic      pipe_probe_i,
    input  meta_key_t pipe_probe_key_i,
    input  line_idx_t pipe_probe_line_i,
    output major_t    probe_major_o,
    output minor_t    probe_minor_o,
    output logic      probe_open_o,

    // increments of a block waiting in the buffer
    input  logic               incr_i,
    input  meta_key_t          incr_key_i,
    input  line_idx_t          incr_line_i,
    input  major_t             incr_major_i,
    output logic               incr_hit_o,
    output mdc_update_answer_t incr_answer_o,

    // clean install of a retiring entry that a walk has met
    output logic      install_valid_o,
    output mdc_fill_t install_o,
    input  logic      install_ready_i,

    // metadata cache: lookup, slot read and slot update of the first cached ancestor
    output logic               lookup_o,
    output meta_key_t          lookup_key_o,
    // the held and dirty flags of an answer are not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  mdc_lookup_answer_t lookup_answer_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic               read_o,
    output mdc_read_t          read_req_o,
    input  logic               read_ready_i,
    input  mdc_read_answer_t   read_answer_i,
    output logic               update_o,
    output mdc_update_t        update_req_o,
    input  logic               update_ready_i,
    // the old value of a slot write is not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  mdc_update_answer_t update_answer_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // release of a held ancestor, when the re-encryption job is not releasing
    output logic      release_o,
    output mdc_line_t release_line_o,
    input  logic      release_ready_i,

    // root slot of a top-level node written back
    output logic      root_write_o,
    output tree_gen_t root_generation_o,
    output slot_idx_t root_slot_o,
    output node_tag_t root_tag_o,

    // parent fetches and write-backs
    output logic        fetch_valid_o,
    output mem_req_t    fetch_o,
    input  logic        fetch_ready_i,
    input  logic        rbeat_valid_i,
    input  mem_rbeat_t  rbeat_i,
    output logic        write_valid_o,
    output meta_write_t write_o,
    input  logic        write_ready_i,
    input  logic        bresp_valid_i,
    input  mem_bresp_t  bresp_i,

    // tags of written-back and fetched lines
    output logic             tag_req_valid_o,
    input  logic             tag_req_ready_i,
    output meta_tag_req_t    tag_req_o,
    input  logic             tag_answer_valid_i,
    input  meta_tag_answer_t tag_answer_i,

    // key of the victim's tag, asked for as it enters
    output logic          key_req_valid_o,
    input  logic          key_req_ready_i,
    output meta_key_req_t key_req_o,

    // faults and the tree-failed state
    output logic         tree_fail_o,
    output logic         fault_valid_o,
    output fault_event_t fault_o,
    input  logic         fault_take_i,
    output logic         quiet_o
);

  localparam int unsigned COUNT_W = $clog2(EVB_ENTRIES + 1);
  localparam logic [1:0] ID_FETCH = 2'b10;

  // Every waiting chain holds its victim's entry, so the entries must cover
  // one full chain beside the victims of the others.
  if (EVB_ENTRIES < CHAIN_SLOTS - 1 + CHAIN_ENTRIES) begin : gen_entries_check
    $error("EVB_ENTRIES too small for CHAIN_SLOTS chains");
  end

  typedef logic [EVB_ENTRIES-1:0] entry_vec_t;
  typedef logic [CHAIN_SLOTS-1:0] chain_vec_t;

  function automatic chain_idx_t chain_first(chain_vec_t vector);
    chain_idx_t index = '0;
    for (int c = CHAIN_SLOTS - 1; c >= 0; c--) begin
      if (vector[c]) begin
        index = chain_idx_t'(c);
      end
    end
    return index;
  endfunction

  // first request after the last grant, wrapping
  function automatic chain_idx_t chain_next(chain_vec_t vector, chain_idx_t last);
    chain_vec_t upper;
    for (int unsigned c = 0; c < CHAIN_SLOTS; c++) begin
      upper[c] = vector[c] && chain_idx_t'(c) > last;
    end
    return |upper ? chain_first(upper) : chain_first(vector);
  endfunction

  // level of a victim key, and the first page below it
  function automatic level_t key_level(meta_key_t key);
    level_t level = '0;
    if (key.kind == MDC_NODE) begin
      for (int unsigned l = 1; l <= TOP_LEVEL; l++) begin
        if (key.index >= level_base(level_t'(l))) begin
          level = level_t'(l);
        end
      end
    end
    return level;
  endfunction

  function automatic page_idx_t key_page(logic [META_INDEX_W-1:0] index, level_t level);
    page_idx_t page = page_idx_t'(index);
    for (int unsigned l = 1; l <= TOP_LEVEL; l++) begin
      if (32'(level) == l) begin
        page = page_idx_t'(index - level_base(level_t'(l))) << (3 * l);
      end
    end
    return page;
  endfunction

  // two pages share the line of a level when they agree above its slots
  function automatic logic same_line(page_idx_t first, page_idx_t second, level_t level);
    return ((first ^ second) >> (3 * 32'(level))) == '0;
  endfunction

  // entries
  entry_vec_t                  free_vec;
  logic          [COUNT_W-1:0] free_count;
  logic          [COUNT_W-1:0] claimed_count;
  logic          [COUNT_W-1:0] spare_count;
  evb_idx_t                    free_entry;
  logic                        evict_take;
  logic                        write_fail;
  logic                        write_fault;
  line_addr_t                  write_fault_line;
  logic                        writes_out;
  entry_vec_t                  load_vec;

  // probe
  meta_key_t                   probe_key;
  logic                        probe_any;
  logic                        probe_hit;
  evb_idx_t                    probe_entry;
  chain_vec_t                  conflict;
  logic                        conflict_q;
  chain_idx_t                  conflict_chain_q;
  logic                        owner_valid_q;
  chain_idx_t                  owner_q_chain;
  logic                        owner_keep;

  // per-chain signals
  chain_state_e                chain_state         [CHAIN_SLOTS];
  chain_vec_t                  chain_idle;
  chain_vec_t                  chain_reserved;
  chain_vec_t                  active;
  chain_vec_t                  done;
  page_idx_t                   page                [CHAIN_SLOTS];
  level_t                      low                 [CHAIN_SLOTS];
  level_t                      high                [CHAIN_SLOTS];
  level_t                      reach               [CHAIN_SLOTS];
  evb_idx_t                    level_entry         [CHAIN_SLOTS];
  level_t                      chain_level         [CHAIN_SLOTS];
  chain_vec_t                  key_want_q;
  meta_key_req_t               chain_key_q         [CHAIN_SLOTS];
  chain_idx_t                  key_pick;
  chain_vec_t                  fetch_wait;
  chain_vec_t                  tag_out;
  chain_vec_t                  reserve;
  chain_vec_t                  take;
  chain_vec_t                  probe_want;
  chain_vec_t                  probe_grant;
  meta_key_t                   chain_probe_key     [CHAIN_SLOTS];
  chain_vec_t                  chain_lookup;
  chain_vec_t                  claim_want;
  evb_count_t                  claim_count         [CHAIN_SLOTS];
  chain_vec_t                  claim_grant;
  evb_count_t                  claim_left_q        [CHAIN_SLOTS];
  chain_vec_t                  alloc_want;
  chain_vec_t                  alloc_grant;
  chain_vec_t                  alloc_pristine;
  chain_vec_t                  holding;
  meta_key_t                   hold_key            [CHAIN_SLOTS];
  chain_vec_t                  release_want;
  mdc_line_t                   release_line        [CHAIN_SLOTS];
  meta_key_t                   release_key         [CHAIN_SLOTS];
  chain_vec_t                  release_take;
  logic                        release_held;
  chain_vec_t                  read_want;
  chain_vec_t                  read_grant;
  mdc_read_t                   read_req            [CHAIN_SLOTS];
  chain_vec_t                  update_want;
  chain_vec_t                  update_grant;
  mdc_update_t                 update_req          [CHAIN_SLOTS];
  chain_vec_t                  root_want;
  chain_vec_t                  root_grant;
  tree_gen_t                   root_generation     [CHAIN_SLOTS];
  slot_idx_t                   root_slot           [CHAIN_SLOTS];
  node_tag_t                   root_tag            [CHAIN_SLOTS];
  chain_vec_t                  fetch_want;
  chain_vec_t                  fetch_grant;
  line_addr_t                  fetch_addr          [CHAIN_SLOTS];
  chain_vec_t                  rbeat_mine;
  chain_vec_t                  tag_want;
  chain_vec_t                  tag_grant;
  meta_tag_req_t               tag_req             [CHAIN_SLOTS];
  line_data_t                  load_data           [CHAIN_SLOTS];
  line_data_t                  parent_data         [CHAIN_SLOTS];
  chain_vec_t                  verify_write;
  chain_vec_t                  seal;
  chain_vec_t                  link;
  chain_vec_t                  link_write;
  evb_idx_t                    parent_entry        [CHAIN_SLOTS];
  line_data_t                  parent_write        [CHAIN_SLOTS];
  line_data_t                  work                [CHAIN_SLOTS];
  chain_vec_t                  discard;
  chain_vec_t                  chain_fail;
  chain_vec_t                  fault_want;
  chain_vec_t                  fault_grant;
  fault_event_t                chain_fault         [CHAIN_SLOTS];

  // round-robin pointers and the offered fetch
  chain_idx_t                  probe_pick;
  chain_idx_t                  claim_pick;
  chain_idx_t                  alloc_pick;
  chain_idx_t                  read_pick;
  chain_idx_t                  update_pick;
  chain_idx_t                  root_pick;
  chain_idx_t                  fetch_pick;
  chain_idx_t                  tag_pick;
  chain_idx_t                  fault_pick;
  chain_idx_t                  release_pick;
  chain_idx_t                  tag_last_q;
  chain_idx_t                  fetch_last_q;
  chain_idx_t                  claim_last_q;
  logic                        fetch_offer_q;
  chain_idx_t                  fetch_offer_chain_q;

  logic                        key_req_valid_q;
  meta_key_req_t               key_req_q;
  level_t                      evict_level;
  logic          [       63:7] evict_version;

  // chain slots
  for (genvar c = 0; c < CHAIN_SLOTS; c++) begin : gen_chain
    cie_mde_chain #(
        .SLOT(chain_idx_t'(c))
    ) u_chain (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .ctr_base_i        (ctr_base_i),
        .tree_base_i       (tree_base_i),
        .root_i            (root_i),
        .generation_i      (generation_i),
        .abort_i           (abort_i),
        .drop_i            (drop_i),
        .reserve_i         (reserve[c]),
        .fill_done_i       (fill_done_i),
        .evict_take_i      (take[c]),
        .evict_key_i       (evict_i.key),
        .victim_entry_i    (free_entry),
        .state_o           (chain_state[c]),
        .active_o          (active[c]),
        .done_o            (done[c]),
        .page_o            (page[c]),
        .low_o             (low[c]),
        .high_o            (high[c]),
        .reach_o           (reach[c]),
        .level_entry_o     (level_entry[c]),
        .level_o           (chain_level[c]),
        .fetch_wait_o      (fetch_wait[c]),
        .tag_out_o         (tag_out[c]),
        .probe_want_o      (probe_want[c]),
        .probe_grant_i     (probe_grant[c]),
        .probe_key_o       (chain_probe_key[c]),
        .lookup_o          (chain_lookup[c]),
        .lookup_answer_i   (lookup_answer_i),
        .evb_hit_i         (probe_hit),
        .evb_entry_i       (probe_entry),
        .conflict_i        (conflict_q),
        .conflict_chain_i  (conflict_chain_q),
        .entry_free_i      (free_vec),
        .chain_idle_i      (chain_idle),
        .claim_want_o      (claim_want[c]),
        .claim_count_o     (claim_count[c]),
        .claim_grant_i     (claim_grant[c]),
        .alloc_want_o      (alloc_want[c]),
        .alloc_grant_i     (alloc_grant[c]),
        .alloc_entry_i     (free_entry),
        .alloc_pristine_o  (alloc_pristine[c]),
        .holding_o         (holding[c]),
        .hold_key_o        (hold_key[c]),
        .release_o         (release_want[c]),
        .release_line_o    (release_line[c]),
        .release_key_o     (release_key[c]),
        .release_take_i    (release_take[c]),
        .read_o            (read_want[c]),
        .read_req_o        (read_req[c]),
        .read_ready_i      (read_ready_i && read_grant[c]),
        .read_answer_i     (read_answer_i),
        .update_o          (update_want[c]),
        .update_req_o      (update_req[c]),
        .update_ready_i    (update_ready_i && update_grant[c]),
        .update_answer_i   (update_answer_i),
        .root_write_o      (root_want[c]),
        .root_grant_i      (root_grant[c]),
        .root_generation_o (root_generation[c]),
        .root_slot_o       (root_slot[c]),
        .root_tag_o        (root_tag[c]),
        .fetch_valid_o     (fetch_want[c]),
        .fetch_addr_o      (fetch_addr[c]),
        .fetch_ready_i     (fetch_ready_i && fetch_grant[c]),
        .rbeat_valid_i     (rbeat_mine[c]),
        .rbeat_i           (rbeat_i),
        .tag_req_valid_o   (tag_want[c]),
        .tag_req_ready_i   (tag_req_ready_i && tag_grant[c]),
        .tag_req_o         (tag_req[c]),
        .tag_answer_valid_i(tag_answer_valid_i),
        .tag_answer_i      (tag_answer_i),
        .load_data_i       (load_data[c]),
        .parent_data_i     (parent_data[c]),
        .verify_write_o    (verify_write[c]),
        .seal_o            (seal[c]),
        .link_o            (link[c]),
        .link_write_o      (link_write[c]),
        .parent_entry_o    (parent_entry[c]),
        .parent_write_o    (parent_write[c]),
        .work_o            (work[c]),
        .discard_o         (discard[c]),
        .tree_fail_o       (chain_fail[c]),
        .fault_valid_o     (fault_want[c]),
        .fault_o           (chain_fault[c]),
        .fault_take_i      (fault_take_i && fault_grant[c])
    );

    assign chain_idle[c] = chain_state[c] == CHAIN_IDLE;
    assign chain_reserved[c] = chain_state[c] == CHAIN_RESERVED;
    assign rbeat_mine[c] = rbeat_valid_i && fetch_wait[c]
        && rbeat_i.id[MEM_ID_W-1-:4] == {MEM_CLASS_META, ID_FETCH}
        && rbeat_i.id[EVB_IDX_W-1:0] == level_entry[c];
  end
  // buffer entries
  cie_mde_evb_entries u_entries (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .ctr_base_i        (ctr_base_i),
      .tree_base_i       (tree_base_i),
      .generation_i      (generation_i),
      .abort_i           (abort_i),
      .drop_i            (drop_i),
      .failed_i          (failed_i),
      .free_o            (free_vec),
      .free_entry_o      (free_entry),
      .free_count_o      (free_count),
      .entry_valid_o     (entry_valid_o),
      .entry_ready_o     (entry_ready_o),
      .evict_take_i      (evict_take),
      .evict_i           (evict_i),
      .evict_owner_i     (chain_first(chain_reserved)),
      .alloc_i           (|alloc_grant),
      .alloc_owner_i     (alloc_pick),
      .alloc_key_i       (chain_probe_key[alloc_pick]),
      .alloc_ready_i     (alloc_pristine[alloc_pick]),
      .discard_i         (discard),
      .verify_write_i    (verify_write),
      .seal_i            (seal),
      .link_i            (link),
      .link_write_i      (link_write),
      .level_entry_i     (level_entry),
      .parent_entry_i    (parent_entry),
      .work_i            (work),
      .parent_write_i    (parent_write),
      .load_data_o       (load_data),
      .parent_data_o     (parent_data),
      .probe_i           (probe_any),
      .walk_probe_i      (walk_probe_i && !(|chain_lookup) && !pipe_probe_i),
      .probe_key_i       (probe_key),
      .probe_slot_i      (walk_probe_slot_i),
      .probe_line_i      (pipe_probe_line_i),
      .probe_hit_o       (probe_hit),
      .probe_entry_o     (probe_entry),
      .probe_ready_o     (probe_ready_o),
      .probe_slot_tag_o  (probe_slot_tag_o),
      .probe_major_o     (probe_major_o),
      .probe_minor_o     (probe_minor_o),
      .probe_open_o      (probe_open_o),
      .load_i            (load_vec),
      .incr_i            (incr_i),
      .incr_key_i        (incr_key_i),
      .incr_line_i       (incr_line_i),
      .incr_major_i      (incr_major_i),
      .incr_hit_o        (incr_hit_o),
      .incr_answer_o     (incr_answer_o),
      .install_valid_o   (install_valid_o),
      .install_o         (install_o),
      .install_ready_i   (install_ready_i),
      .write_valid_o     (write_valid_o),
      .write_o           (write_o),
      .write_ready_i     (write_ready_i),
      .bresp_valid_i     (bresp_valid_i),
      .bresp_i           (bresp_i),
      .write_fail_o      (write_fail),
      .write_fault_o     (write_fault),
      .write_fault_line_o(write_fault_line),
      .write_fault_take_i(fault_take_i && !(|fault_want)),
      .writes_out_o      (writes_out)
  );

  // entries that chains load for their tag ops
  always_comb begin
    load_vec = '0;
    for (int unsigned c = 0; c < CHAIN_SLOTS; c++) begin
      if (chain_state[c] == CHAIN_LOAD) begin
        load_vec[level_entry[c]] = 1'b1;
      end
    end
  end

  // spare entries beside those claimed by chains and reserved for victims
  always_comb begin
    claimed_count = '0;
    for (int unsigned c = 0; c < CHAIN_SLOTS; c++) begin
      claimed_count = claimed_count + COUNT_W'(claim_left_q[c]) + COUNT_W'(chain_reserved[c]);
    end
    spare_count = free_count > claimed_count ? free_count - claimed_count : '0;
  end

  // Reservation: a walk fill takes an idle chain slot and one spare entry for
  // its victim, which counts as claimed until the victim arrives. No slot is reserved while a chain waits to claim entries, so
  // that a long chain is not starved by short ones, nor during a tree
  // initialization.
  assign room_o = |chain_idle && !(|chain_reserved) && !(|claim_want) && spare_count != '0
      && !drop_i && !abort_i;
  assign evict_ready_o = |chain_reserved;
  assign evict_take = evict_valid_i && evict_ready_o;
  assign idle_o = &chain_idle;
  assign done_o = |done;
  assign end_o = done;

  always_comb begin
    reserve = '0;
    take = '0;
    reserve[chain_first(chain_idle)] = reserve_i;
    take[chain_first(chain_reserved)] = evict_take;
  end

  assign take_o = take;

  // Probe turn: one chain at a time probes, and keeps the turn until it
  // leaves its probe, so the next chain sees the levels it has claimed.
  assign owner_keep = owner_valid_q
      && chain_state[owner_q_chain] inside {CHAIN_PROBE, CHAIN_ANSWER};
  assign probe_pick = chain_first(probe_want);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_valid_q <= 1'b0;
      owner_q_chain <= '0;
    end else if (!owner_keep) begin
      owner_valid_q <= |probe_want;
      owner_q_chain <= probe_pick;
    end
  end

  always_comb begin
    probe_grant = '0;
    probe_grant[owner_q_chain] = owner_valid_q;
  end

  // probe: a chain's key, the lookup pipeline's, or the walk's
  assign probe_key = |chain_lookup ? chain_probe_key[owner_q_chain]
      : pipe_probe_i ? pipe_probe_key_i : walk_probe_key_i;
  assign probe_any = walk_probe_i || pipe_probe_i || |chain_lookup;
  assign lookup_o = |chain_lookup;
  assign lookup_key_o = chain_probe_key[owner_q_chain];

  // A level another chain has probed and missed is on its way into the
  // buffer, so a chain meeting it waits for that chain.
  always_comb begin
    level_t probe_level;
    probe_level = key_level(chain_probe_key[owner_q_chain]);
    for (int unsigned c = 0; c < CHAIN_SLOTS; c++) begin
      conflict[c] = chain_idx_t'(c) != owner_q_chain && active[c] && probe_level > low[c]
          && probe_level <= reach[c] && same_line(page[owner_q_chain], page[c], probe_level);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      conflict_q <= 1'b0;
    end else begin
      conflict_q <= |chain_lookup && |conflict;
    end
  end

  always_ff @(posedge clk_i) begin
    if (|chain_lookup) begin
      conflict_chain_q <= chain_first(conflict);
    end
  end

  assign probe_hit_o = probe_hit;
  assign probe_entry_o = probe_entry;

  // Claims and allocations: one chain a cycle, and none in the cycle a
  // victim takes the first free entry.
  assign claim_pick = chain_next(claim_want, claim_last_q);
  assign alloc_pick = chain_first(alloc_want);

  always_comb begin
    claim_grant = '0;
    alloc_grant = '0;
    claim_grant[claim_pick] = |claim_want && !evict_take
        && COUNT_W'(claim_count[claim_pick]) <= spare_count;
    alloc_grant[alloc_pick] = |alloc_want && !evict_take;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claim_last_q <= '0;
      for (int unsigned c = 0; c < CHAIN_SLOTS; c++) begin
        claim_left_q[c] <= '0;
      end
    end else begin
      if (|claim_grant) begin
        claim_last_q <= claim_pick;
      end
      for (int unsigned c = 0; c < CHAIN_SLOTS; c++) begin
        if (drop_i || discard[c]) begin
          claim_left_q[c] <= '0;
        end else if (claim_grant[c]) begin
          claim_left_q[c] <= claim_count[c];
        end else if (alloc_grant[c] && claim_left_q[c] != '0) begin
          claim_left_q[c] <= claim_left_q[c] - 1'b1;
        end
      end
    end
  end

  // Release a held ancestor unless another chain holds or probes the same
  // line, which then releases it itself.
  always_comb begin
    release_pick = chain_first(release_want);
    release_held = 1'b0;
    for (int unsigned c = 0; c < CHAIN_SLOTS; c++) begin
      release_held |= (holding[c] && hold_key[c] == release_key[release_pick])
          || (chain_state[c] inside {CHAIN_PROBE, CHAIN_ANSWER}
              && chain_probe_key[c] == release_key[release_pick]);
    end
    release_take = '0;
    release_take[release_pick] = |release_want && (release_ready_i || release_held);
  end

  assign release_o = |release_want && release_ready_i && !release_held;
  assign release_line_o = release_line[release_pick];

  // cache reads and updates, root writes and faults
  assign read_pick = chain_first(read_want);
  assign update_pick = chain_first(update_want);
  assign root_pick = chain_first(root_want);
  assign fault_pick = chain_first(fault_want);

  always_comb begin
    read_grant = '0;
    update_grant = '0;
    root_grant = '0;
    fault_grant = '0;
    read_grant[read_pick] = |read_want;
    update_grant[update_pick] = |update_want;
    root_grant[root_pick] = |root_want;
    fault_grant[fault_pick] = |fault_want;
  end

  assign read_o = |read_want;
  assign read_req_o = read_req[read_pick];
  assign update_o = |update_want;
  assign update_req_o = update_req[update_pick];
  assign root_write_o = |root_want;
  assign root_generation_o = root_generation[root_pick];
  assign root_slot_o = root_slot[root_pick];
  assign root_tag_o = root_tag[root_pick];

  // Parent fetches: a fetch offered to memory stays with its chain until taken.
  assign fetch_pick = fetch_offer_q && fetch_want[fetch_offer_chain_q] ? fetch_offer_chain_q
      : chain_next(
      fetch_want, fetch_last_q
  );

  always_comb begin
    fetch_grant = '0;
    fetch_grant[fetch_pick] = |fetch_want;
  end

  assign fetch_valid_o = |fetch_want;
  assign fetch_o = '{
          id: {MEM_CLASS_META, ID_FETCH, (MEM_ID_INDEX_W - 2)'(level_entry[fetch_pick])},
          line_addr: fetch_addr[fetch_pick],
          write: 1'b0
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_offer_q <= 1'b0;
      fetch_offer_chain_q <= '0;
      fetch_last_q <= '0;
    end else begin
      fetch_offer_q <= fetch_valid_o && !fetch_ready_i;
      fetch_offer_chain_q <= fetch_pick;
      if (fetch_valid_o && fetch_ready_i) begin
        fetch_last_q <= fetch_pick;
      end
    end
  end

  // tag ops, in turn
  assign tag_pick = chain_next(tag_want, tag_last_q);

  always_comb begin
    tag_grant = '0;
    tag_grant[tag_pick] = |tag_want;
  end

  assign tag_req_valid_o = |tag_want;
  assign tag_req_o = tag_req[tag_pick];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_last_q <= '0;
    end else if (tag_req_valid_o && tag_req_ready_i) begin
      tag_last_q <= tag_pick;
    end
  end

  // The victim's tag is the chain's last derivation, so it is asked for as
  // the victim enters and runs beside the parent fetches.
  assign evict_level   = key_level(evict_i.key);
  assign evict_version = 57'((evict_i.data[0] + 64'd1) >> 7);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_req_valid_q <= 1'b0;
      key_req_q <= '0;
    end else begin
      if (key_req_ready_i || drop_i) begin
        key_req_valid_q <= 1'b0;
      end
      if (evict_take && !drop_i) begin
        key_req_valid_q <= 1'b1;
        key_req_q <= '{
            chain: 1'b1,
            kind: evict_level == '0 ? META_BLOCK : META_NODE,
            object:
            evict_level
            == '0 ?
            48'(key_page(evict_i.key.index, evict_level))
            : (
            48'(evict_level) << 40
            ) | 48'(
            key_page(evict_i.key.index, evict_level) >> (3 * 32'(evict_level))
            ),
            epoch: evict_level == '0 ? evict_i.data[0][MAJOR_W-1:0] : 64'(evict_version)
        };
      end
    end
  end

  // Ask for the key of a fetched parent as its first beat lands, with the
  // version it holds, so the derivation runs while the rest of the line
  // arrives and before its tag op.
  assign key_pick = chain_first(key_want_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_want_q <= '0;
    end else if (drop_i) begin
      key_want_q <= '0;
    end else begin
      if (key_req_ready_i && !key_req_valid_q && |key_want_q) begin
        key_want_q[key_pick] <= 1'b0;
      end
      for (int unsigned c = 0; c < CHAIN_SLOTS; c++) begin
        if (rbeat_mine[c] && rbeat_i.beat == '0 && !rbeat_i.error) begin
          key_want_q[c] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned c = 0; c < CHAIN_SLOTS; c++) begin
      if (rbeat_mine[c] && rbeat_i.beat == '0) begin
        chain_key_q[c] <= '{
            chain: 1'b1,
            kind: META_NODE,
            object: (48'(chain_level[c]) << 40) | 48'(page[c] >> (3 * 32'(chain_level[c]))),
            epoch: 64'(rbeat_i.data[63:7])
        };
      end
    end
  end

  assign key_req_valid_o = key_req_valid_q || |key_want_q;
  assign key_req_o = key_req_valid_q ? key_req_q : chain_key_q[key_pick];

  // footprints for the walks
  always_comb begin
    for (int unsigned c = 0; c < CHAIN_SLOTS; c++) begin
      chain_active_o[c] = active[c];
      chain_page_o[c] = page[c];
      chain_low_o[c] = low[c];
      chain_high_o[c] = chain_state[c] inside {CHAIN_PROBE, CHAIN_ANSWER} ? high[c] : reach[c];
    end
  end

  // a discarded chain or a failed write-back of this generation
  assign tree_fail_o   = |chain_fail || write_fail;

  // faults: discarded chains, then failed write-backs
  assign fault_valid_o = |fault_want || write_fault;

  always_comb begin
    if (|fault_want) begin
      fault_o = chain_fault[fault_pick];
    end else begin
      fault_o = '0;
      fault_o.slot = slot_t'(KEY_IDS);
      fault_o.internal = 1'b1;
      fault_o.kind = FAULT_META_WRITE;
      fault_o.line_addr = write_fault_line;
    end
  end

  assign quiet_o = &chain_idle && !writes_out && !(|tag_out);

endmodule
