// Metadata engine walk slots

module cie_mde_walks
  import cie_pkg::*;
  import cie_mdc_pkg::*;
  import cie_mde_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input addr_t ctr_base_i,
    input addr_t tree_base_i,
    input node_tag_t root_i[TREE_ARITY],
    input logic abort_i,
    input tree_gen_t generation_i,

    // start of a walk in a free slot, and the slots walking a page
    input  logic                            start_i,
    input  page_idx_t                       start_page_i,
    output logic                            free_o,
    output walk_idx_t                       free_slot_o,
    input  page_idx_t                       miss_page_i,
    output logic                            miss_match_o,
    output walk_idx_t                       miss_slot_o,
    input  page_idx_t                       commit_page_i,
    output logic                            commit_match_o,
    output logic                            idle_o,
    output logic      [(1<<WALK_IDX_W)-1:0] end_o,
    output logic      [(1<<WALK_IDX_W)-1:0] fail_o,

    // key-wait limit, and the slots that gave up at it
    input  logic                              stalled_i,
    input  wait_count_t                       wait_limit_i,
    input  logic        [     WALK_SLOTS-1:0] wait_log_i,
    output logic        [(1<<WALK_IDX_W)-1:0] wait_fail_o,

    // metadata cache lookup and read, after the chain's
    output logic               lookup_o,
    output meta_key_t          lookup_key_o,
    input  logic               lookup_block_i,
    input  mdc_lookup_answer_t lookup_answer_i,
    output logic               read_o,
    output mdc_read_t          read_req_o,
    input  logic               read_block_i,
    input  logic               read_ready_i,
    input  mdc_read_answer_t   read_answer_i,
    output logic               fill_valid_o,
    output mdc_fill_t          fill_o,
    input  logic               fill_ready_i,
    input  logic               fill_refused_i,
    input  logic               fill_blocked_i,
    input  logic               release_i,
    input  mdc_set_t           release_set_i,

    // eviction buffer probe and reservation
    output slot_idx_t                   evb_probe_slot_o,
    input  logic                        evb_hit_i,
    input  evb_idx_t                    evb_entry_i,
    input  logic                        evb_entry_ready_i,
    input  node_tag_t                   evb_slot_tag_i,
    input  logic      [EVB_ENTRIES-1:0] evb_valid_i,
    input  logic      [EVB_ENTRIES-1:0] evb_ready_i,
    input  logic                        evb_room_i,
    output logic                        evb_reserve_o,
    output logic                        fill_done_o,

    // write-back chains: their probes and footprints
    input logic                        chain_lookup_i,
    input logic      [CHAIN_SLOTS-1:0] chain_active_i,
    input page_idx_t                   chain_page_i  [CHAIN_SLOTS],
    input level_t                      chain_low_i   [CHAIN_SLOTS],
    input level_t                      chain_high_i  [CHAIN_SLOTS],

    // metadata line fetches, after the chain's
    output logic       fetch_valid_o,
    output mem_req_t   fetch_o,
    input  logic       fetch_ready_i,
    input  logic       rbeat_valid_i,
    input  mem_rbeat_t rbeat_i,
    input  line_addr_t write_addr_i,
    output logic       write_hold_o,

    // tags, keys and faults, after the chain's
    output logic             tag_req_valid_o,
    input  logic             tag_req_ready_i,
    output meta_tag_req_t    tag_req_o,
    input  logic             tag_answer_valid_i,
    input  meta_tag_answer_t tag_answer_i,
    output logic             key_req_valid_o,
    input  logic             key_req_ready_i,
    output meta_key_req_t    key_req_o,
    output logic             fault_valid_o,
    output fault_event_t     fault_o,
    input  logic             fault_take_i
);

  localparam int unsigned FETCH_ENTRIES = 4 * WALK_SLOTS;
  localparam int unsigned PICK_W = $clog2(WALK_SLOTS);
  localparam int unsigned FETCH_IDX_W = $clog2(FETCH_ENTRIES);

  typedef logic [WALK_SLOTS-1:0] slot_vec_t;
  typedef logic [PICK_W-1:0] pick_t;
  typedef logic [FETCH_ENTRIES-1:0] fetch_vec_t;
  typedef logic [FETCH_IDX_W-1:0] fetch_idx_t;

  function automatic pick_t slot_first(slot_vec_t vector);
    pick_t index = '0;
    for (int s = WALK_SLOTS - 1; s >= 0; s--) begin
      if (vector[s]) begin
        index = pick_t'(s);
      end
    end
    return index;
  endfunction

  // first request after the last grant, wrapping
  function automatic pick_t slot_next(slot_vec_t vector, pick_t last);
    slot_vec_t upper;
    for (int unsigned s = 0; s < WALK_SLOTS; s++) begin
      upper[s] = vector[s] && pick_t'(s) > last;
    end
    return |upper ? slot_first(upper) : slot_first(vector);
  endfunction

  function automatic fetch_idx_t fetch_first(fetch_vec_t vector);
    fetch_idx_t index = '0;
    for (int e = FETCH_ENTRIES - 1; e >= 0; e--) begin
      if (vector[e]) begin
        index = fetch_idx_t'(e);
      end
    end
    return index;
  endfunction

  // two pages share the line of a level when they agree above its slots
  function automatic logic same_line(page_idx_t first, page_idx_t second, level_t level);
    return ((first ^ second) >> (3 * 32'(level))) == '0;
  endfunction

  // per-slot signals
  slot_vec_t                       idle;
  slot_vec_t                       clear;
  slot_vec_t                       ended;
  slot_vec_t                       failed;
  slot_vec_t                       wait_failed;
  slot_vec_t                       start;
  page_idx_t                       page             [   WALK_SLOTS];
  level_t                          level            [   WALK_SLOTS];
  level_t                          reach            [   WALK_SLOTS];
  slot_vec_t                       span_valid;
  level_t                          span             [   WALK_SLOTS];
  slot_vec_t                       stale;
  logic          [CHAIN_SLOTS-1:0] stale_chains     [   WALK_SLOTS];
  slot_vec_t                       installed;
  slot_vec_t                       lookup_want;
  slot_vec_t                       lookup_grant;
  meta_key_t                       lookup_key       [   WALK_SLOTS];
  slot_idx_t                       probe_slot       [   WALK_SLOTS];
  slot_vec_t                       read_want;
  slot_vec_t                       read_grant;
  mdc_read_t                       read_req         [   WALK_SLOTS];
  slot_vec_t                       fill_want;
  slot_vec_t                       fill_request;
  slot_vec_t                       fill_refused;
  slot_vec_t                       fill_blocked;
  slot_vec_t                       try_ok;
  slot_vec_t                       fill_grant;
  slot_vec_t                       fill_wait;
  slot_vec_t                       fill_installed;
  logic                            fill_try;
  pick_t                           install_pick;
  slot_vec_t                       fill_valid;
  mdc_fill_t                       fill             [   WALK_SLOTS];
  slot_vec_t                       line_need;
  slot_vec_t                       line_ready;
  logic                            fill_line_ready;
  line_data_t                      fill_line;
  slot_vec_t                       reserve;
  slot_vec_t                       fill_done;
  slot_vec_t                       fetch_want;
  slot_vec_t                       fetch_grant;
  level_t                          fetch_level      [   WALK_SLOTS];
  slot_vec_t                       tag_want;
  slot_vec_t                       tag_grant;
  meta_tag_req_t                   tag_req          [   WALK_SLOTS];
  level_t                          tag_level        [   WALK_SLOTS];
  logic                            tag_take;
  logic                            child_valid;
  pick_t                           child_slot;
  level_t                          child_level;
  node_tag_t                       child_tag;
  slot_vec_t                       key_want;
  slot_vec_t                       key_grant;
  meta_key_req_t                   key_req          [   WALK_SLOTS];
  slot_vec_t                       fault_want;
  slot_vec_t                       fault_grant;
  fault_event_t                    fault            [   WALK_SLOTS];
  slot_vec_t                       rbeat_valid;

  // round-robin pointers
  pick_t                           lookup_last_q;
  pick_t                           read_last_q;
  pick_t                           fill_last_q;
  pick_t                           fetch_last_q;
  pick_t                           tag_last_q;
  pick_t                           key_last_q;
  pick_t                           fault_last_q;
  pick_t                           lookup_pick;
  pick_t                           read_pick;
  pick_t                           fill_pick;
  pick_t                           fetch_pick;
  pick_t                           tag_pick;
  pick_t                           key_pick;
  pick_t                           fault_pick;

  // pending fetches, by memory ID
  fetch_vec_t                      entry_valid_q;
  fetch_vec_t                      entry_started_q;
  meta_key_t                       entry_key_q      [FETCH_ENTRIES];
  line_addr_t                      entry_addr_q     [FETCH_ENTRIES];
  level_t                          entry_level_q    [FETCH_ENTRIES];
  slot_vec_t                       entry_waiters_q  [FETCH_ENTRIES];
  fetch_vec_t                      join_match;
  logic                            fetch_join;
  fetch_idx_t                      join_entry;
  fetch_idx_t                      free_entry;
  fetch_idx_t                      fetch_entry;
  meta_key_t                       fetch_key;
  level_t                          fetch_level_pick;
  logic                            fetch_issue;
  logic                            fetch_accept;
  logic                            fetch_taker;
  logic                            offer_q;
  pick_t                           offer_slot_q;
  level_t                          offer_level_q;
  meta_key_t                       offer_key_q;
  fetch_idx_t                      offer_entry_q;
  logic                            rbeat_walk;
  fetch_idx_t                      rbeat_entry;

  // fill of one walk, seen by the others a cycle later
  logic                            fill_take_q;
  pick_t                           fill_slot_q;
  page_idx_t                       fill_page_q;
  level_t                          fill_level_q;

  // walk slots
  for (genvar s = 0; s < WALK_SLOTS; s++) begin : gen_slot
    cie_mde_walk #(
        .SLOT(walk_idx_t'(s))
    ) u_walk (
        .clk_i                 (clk_i),
        .rst_ni                (rst_ni),
        .ctr_base_i            (ctr_base_i),
        .tree_base_i           (tree_base_i),
        .root_i                (root_i),
        .abort_i               (abort_i),
        .generation_i          (generation_i),
        .start_i               (start[s]),
        .start_page_i          (start_page_i),
        .idle_o                (idle[s]),
        .clear_o               (clear[s]),
        .end_o                 (ended[s]),
        .fail_o                (failed[s]),
        .page_o                (page[s]),
        .level_o               (level[s]),
        .reach_o               (reach[s]),
        .span_valid_o          (span_valid[s]),
        .span_o                (span[s]),
        .stale_i               (stale[s]),
        .stale_chains_i        (stale_chains[s]),
        .installed_i           (installed[s]),
        .installed_level_i     (fill_level_q),
        .stalled_i             (stalled_i),
        .wait_limit_i          (wait_limit_i),
        .wait_log_i            (wait_log_i[s]),
        .wait_fail_o           (wait_failed[s]),
        .lookup_o              (lookup_want[s]),
        .lookup_grant_i        (lookup_grant[s]),
        .lookup_key_o          (lookup_key[s]),
        .lookup_answer_i       (lookup_answer_i),
        .read_o                (read_want[s]),
        .read_req_o            (read_req[s]),
        .read_ready_i          (read_ready_i && read_grant[s]),
        .read_answer_i         (read_answer_i),
        .fill_want_o           (fill_want[s]),
        .fill_wait_o           (fill_wait[s]),
        .fill_installed_o      (fill_installed[s]),
        .fill_try_i            (fill_try && fill_grant[s]),
        .refused_o             (fill_refused[s]),
        .fill_refused_i        (fill_refused_i),
        .blocked_o             (fill_blocked[s]),
        .fill_blocked_i        (fill_blocked_i),
        .release_i             (release_i),
        .release_set_i         (release_set_i),
        .fill_valid_o          (fill_valid[s]),
        .fill_o                (fill[s]),
        .fill_ready_i          (fill_ready_i && (fill_grant[s] || !fill_want[s])),
        .line_need_o           (line_need[s]),
        .line_ready_i          (line_ready[s]),
        .line_i                (fill_line),
        .evb_probe_slot_o      (probe_slot[s]),
        .evb_hit_i             (evb_hit_i),
        .evb_entry_i           (evb_entry_i),
        .evb_entry_ready_i     (evb_entry_ready_i),
        .evb_slot_tag_i        (evb_slot_tag_i),
        .evb_valid_i           (evb_valid_i),
        .evb_ready_i           (evb_ready_i),
        .evb_room_i            (evb_room_i && fill_grant[s]),
        .evb_reserve_o         (reserve[s]),
        .fill_done_o           (fill_done[s]),
        .fetch_valid_o         (fetch_want[s]),
        .fetch_level_o         (fetch_level[s]),
        .fetch_ready_i         (fetch_accept && fetch_grant[s]),
        .rbeat_valid_i         (rbeat_valid[s]),
        .rbeat_level_i         (entry_level_q[rbeat_entry]),
        .rbeat_i               (rbeat_i),
        .mde_tag_req_valid_o   (tag_want[s]),
        .tag_mde_req_ready_i   (tag_take && tag_grant[s]),
        .mde_tag_req_o         (tag_req[s]),
        .tag_level_o           (tag_level[s]),
        .child_valid_i         (child_valid && child_slot == pick_t'(s)),
        .child_level_i         (child_level),
        .child_tag_i           (child_tag),
        .tag_mde_answer_valid_i(tag_answer_valid_i),
        .tag_mde_answer_i      (tag_answer_i),
        .key_req_valid_o       (key_want[s]),
        .key_req_ready_i       (key_req_ready_i && key_grant[s]),
        .key_req_o             (key_req[s]),
        .fault_valid_o         (fault_want[s]),
        .fault_o               (fault[s]),
        .fault_take_i          (fault_take_i && fault_grant[s])
    );
  end

  // slot allocation and same-page match
  always_comb begin
    slot_vec_t miss_match;
    slot_vec_t commit_match;
    for (int unsigned s = 0; s < WALK_SLOTS; s++) begin
      miss_match[s]   = !idle[s] && page[s] == miss_page_i;
      commit_match[s] = !idle[s] && page[s] == commit_page_i;
    end
    free_o = |idle;
    free_slot_o = walk_idx_t'(slot_first(idle));
    miss_match_o = |miss_match;
    miss_slot_o = walk_idx_t'(slot_first(miss_match));
    commit_match_o = |commit_match;
    idle_o = &idle && !offer_q;
    start = '0;
    start[slot_first(idle)] = start_i;
    end_o = '0;
    fail_o = '0;
    wait_fail_o = '0;
    end_o[WALK_SLOTS-1:0] = ended;
    fail_o[WALK_SLOTS-1:0] = failed;
    wait_fail_o[WALK_SLOTS-1:0] = wait_failed;
  end

  // round-robin grants, after the chain's on the shared ports
  assign lookup_pick = slot_next(lookup_want, lookup_last_q);
  assign read_pick = slot_next(read_want, read_last_q);
  assign fill_pick = slot_next(fill_request, fill_last_q);
  assign fetch_pick = offer_q ? offer_slot_q : slot_next(fetch_want, fetch_last_q);
  assign tag_pick = slot_next(tag_want, tag_last_q);
  assign key_pick = slot_next(key_want, key_last_q);
  assign fault_pick = slot_next(fault_want, fault_last_q);

  always_comb begin
    lookup_grant = '0;
    read_grant = '0;
    fill_grant = '0;
    fetch_grant = '0;
    tag_grant = '0;
    key_grant = '0;
    fault_grant = '0;
    lookup_grant[lookup_pick] = |lookup_want && !lookup_block_i;
    read_grant[read_pick] = |read_want && !read_block_i;
    fill_grant[fill_pick] = |fill_request && !(|fill_wait) && !fill_take_q;
    fetch_grant[fetch_pick] = |fetch_want;
    tag_grant[tag_pick] = |tag_want;
    key_grant[key_pick] = |key_want;
    fault_grant[fault_pick] = |fault_want;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_last_q <= '0;
      read_last_q <= '0;
      fill_last_q <= '0;
      fetch_last_q <= '0;
      tag_last_q <= '0;
      key_last_q <= '0;
      fault_last_q <= '0;
    end else begin
      if (lookup_o) begin
        lookup_last_q <= lookup_pick;
      end
      if (read_o && read_ready_i) begin
        read_last_q <= read_pick;
      end
      if (fill_valid_o && fill_ready_i) begin
        fill_last_q <= fill_pick;
      end
      if (fetch_accept) begin
        fetch_last_q <= fetch_pick;
      end
      if (tag_take) begin
        tag_last_q <= tag_pick;
      end
      if (key_req_valid_o && key_req_ready_i) begin
        key_last_q <= key_pick;
      end
      if (fault_valid_o && fault_take_i) begin
        fault_last_q <= fault_pick;
      end
    end
  end

  // shared ports
  assign lookup_o = |lookup_grant;
  assign lookup_key_o = lookup_key[lookup_pick];
  assign evb_probe_slot_o = probe_slot[lookup_pick];
  assign read_o = |read_grant;
  assign read_req_o = read_req[read_pick];
  assign fill_valid_o = |fill_valid;
  assign fill_o = fill[fill_pick];
  assign evb_reserve_o = |reserve;
  assign fill_done_o = |fill_done;
  assign key_req_valid_o = |key_want;
  assign key_req_o = key_req[key_pick];
  assign fault_valid_o = |fault_want;
  assign fault_o = fault[fault_pick];

  // Pending fetches: a fetch of a line already asked for, whose first beat has
  // not arrived, joins that fetch and takes no memory request. Otherwise it
  // takes a free entry, whose index is its memory ID.
  assign fetch_level_pick = offer_q ? offer_level_q : fetch_level[fetch_pick];
  assign fetch_key = offer_q ? offer_key_q : level_key(fetch_level_pick, page[fetch_pick]);
  assign rbeat_walk = rbeat_valid_i && rbeat_i.id[MEM_ID_W-1-:3] == {MEM_CLASS_META, 1'b0};
  assign rbeat_entry = fetch_idx_t'(rbeat_i.id[FETCH_IDX_W-1:0]);

  always_comb begin
    for (int unsigned e = 0; e < FETCH_ENTRIES; e++) begin
      join_match[e] = entry_valid_q[e] && !entry_started_q[e] && entry_key_q[e] == fetch_key
          && !(rbeat_walk && rbeat_entry == fetch_idx_t'(e));
    end
  end

  // A fetch offered to memory stays offered, unchanged, until memory takes
  // it. If its walk has stopped wanting it meanwhile, it is issued with no
  // waiter and its beats are dropped.
  assign fetch_join = !offer_q && |fetch_want && |join_match;
  assign join_entry = fetch_first(join_match);
  assign free_entry = fetch_first(~entry_valid_q);
  assign fetch_entry = offer_q ? offer_entry_q : free_entry;
  assign fetch_valid_o = offer_q || (|fetch_want && !fetch_join && !(&entry_valid_q));
  assign fetch_o = '{
          id: {MEM_CLASS_META, 1'b0, (MEM_ID_INDEX_W - 1)'(fetch_entry)},
          line_addr: meta_line_addr(ctr_base_i, tree_base_i, fetch_key),
          write: 1'b0
      };
  assign fetch_issue = fetch_valid_o && fetch_ready_i;
  assign fetch_taker = !offer_q || fetch_want[offer_slot_q];
  assign fetch_accept = fetch_join || (fetch_issue && fetch_taker);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_q <= 1'b0;
    end else if (fetch_valid_o && !fetch_ready_i) begin
      offer_q <= 1'b1;
    end else if (fetch_issue) begin
      offer_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fetch_valid_o && !fetch_ready_i && !offer_q) begin
      offer_slot_q  <= fetch_pick;
      offer_level_q <= fetch_level_pick;
      offer_key_q   <= fetch_key;
      offer_entry_q <= free_entry;
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < WALK_SLOTS; s++) begin
      rbeat_valid[s] = rbeat_walk && entry_waiters_q[rbeat_entry][s];
    end
  end

  // A chain's write-back of a line waits while a walk's fetch of it is out,
  // because memory may order the two either way.
  always_comb begin
    write_hold_o = 1'b0;
    for (int unsigned e = 0; e < FETCH_ENTRIES; e++) begin
      write_hold_o |= entry_valid_q[e] && entry_addr_q[e] == write_addr_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q   <= '0;
      entry_started_q <= '0;
      for (int unsigned e = 0; e < FETCH_ENTRIES; e++) begin
        entry_waiters_q[e] <= '0;
      end
    end else begin
      if (rbeat_walk) begin
        entry_started_q[rbeat_entry] <= 1'b1;
        if (rbeat_i.beat == beat_idx_t'(BEATS - 1)) begin
          entry_valid_q[rbeat_entry]   <= 1'b0;
          entry_waiters_q[rbeat_entry] <= '0;
        end
      end
      if (fetch_join) begin
        entry_waiters_q[join_entry][fetch_pick] <= 1'b1;
      end
      if (fetch_issue) begin
        entry_valid_q[fetch_entry] <= 1'b1;
        entry_started_q[fetch_entry] <= 1'b0;
        entry_waiters_q[fetch_entry] <= '0;
        entry_waiters_q[fetch_entry][fetch_pick] <= fetch_taker;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fetch_issue) begin
      entry_key_q[fetch_entry]   <= fetch_key;
      entry_addr_q[fetch_entry]  <= fetch_o.line_addr;
      entry_level_q[fetch_entry] <= fetch_level_pick;
    end
  end

  // Without room in the eviction buffer a walk may still fill a line whose
  // set has a free or clean way, and the cache refuses the fill otherwise.
  // A walk whose fill was refused for a held set waits for a release. No fill is
  // taken in the cycle of a chain probe, which would miss the line and fetch
  // it again.
  always_comb begin
    for (int unsigned s = 0; s < WALK_SLOTS; s++) begin
      try_ok[s] = !chain_lookup_i && !fill_blocked[s] && (evb_room_i || !fill_refused[s]);
    end
    fill_request = fill_want & try_ok;
    fill_try = !evb_room_i;
  end

  // One fill at a time, and the next only once the other walks have seen the
  // last one installed.
  assign install_pick = slot_first(fill_installed);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_take_q <= 1'b0;
    end else begin
      fill_take_q <= |fill_installed;
    end
  end

  always_ff @(posedge clk_i) begin
    if (|fill_installed) begin
      fill_slot_q  <= install_pick;
      fill_page_q  <= page[install_pick];
      fill_level_q <= level[install_pick];
    end
  end

  // A walk is stale once a line it will install is one that a chain holds or
  // brings in. Both sets are runs of levels on one path, so comparing their
  // highest common level is enough. Another walk's fill of a line on this
  // path is passed on as installed.
  always_comb begin
    for (int unsigned s = 0; s < WALK_SLOTS; s++) begin
      for (int unsigned c = 0; c < CHAIN_SLOTS; c++) begin
        level_t top;
        top = span[s] < chain_high_i[c] ? span[s] : chain_high_i[c];
        stale_chains[s][c] = chain_active_i[c] && span_valid[s] && top >= chain_low_i[c]
            && same_line(page[s], chain_page_i[c], top);
      end
      stale[s] = |stale_chains[s];
      installed[s] = fill_take_q && pick_t'(s) != fill_slot_q && fill_level_q <= reach[s]
          && same_line(page[s], fill_page_q, fill_level_q);
    end
  end

  // Fetched lines wait in the line store until their tag requests and fills
  // read them.
  always_comb begin
    line_ready = '0;
    line_ready[fill_pick] = fill_line_ready;
  end

  cie_mde_walk_lines #(
      .FETCH_ENTRIES(FETCH_ENTRIES)
  ) u_lines (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear),
      .issue_i        (fetch_issue),
      .issue_taker_i  (fetch_taker),
      .join_i         (fetch_join),
      .take_slot_i    (fetch_pick),
      .take_level_i   (fetch_level_pick),
      .take_entry_i   (fetch_join ? join_entry : fetch_entry),
      .rbeat_valid_i  (rbeat_walk && |entry_waiters_q[rbeat_entry]),
      .rbeat_entry_i  (rbeat_entry),
      .rbeat_level_i  (entry_level_q[rbeat_entry]),
      .rbeat_beat_i   (rbeat_i.beat),
      .rbeat_data_i   (rbeat_i.data),
      .tag_want_i     (|tag_want),
      .tag_slot_i     (tag_pick),
      .tag_level_i    (tag_level[tag_pick]),
      .tag_page_i     (page[tag_pick]),
      .tag_req_i      (tag_req[tag_pick]),
      .tag_take_o     (tag_take),
      .tag_req_valid_o(tag_req_valid_o),
      .tag_req_o      (tag_req_o),
      .tag_req_ready_i(tag_req_ready_i),
      .child_valid_o  (child_valid),
      .child_slot_o   (child_slot),
      .child_level_o  (child_level),
      .child_tag_o    (child_tag),
      .fill_want_i    (|fill_request && line_need[fill_pick]),
      .fill_slot_i    (fill_pick),
      .fill_level_i   (level[fill_pick]),
      .fill_ready_o   (fill_line_ready),
      .fill_line_o    (fill_line)
  );

endmodule
