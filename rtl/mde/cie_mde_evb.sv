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

    // reservation for a walk fill, and the dirty victim it evicts
    output logic       room_o,
    input  logic       reserve_i,
    input  logic       fill_done_i,
    input  logic       evict_valid_i,
    output logic       evict_ready_o,
    input  mdc_evict_t evict_i,
    output logic       idle_o,
    output logic       done_o,

    // probe by the walk, answered with the lookup answer of the cache
    input  logic                        walk_probe_i,
    input  meta_key_t                   walk_probe_key_i,
    input  slot_idx_t                   walk_probe_slot_i,
    output logic                        probe_hit_o,
    output evb_idx_t                    probe_entry_o,
    output node_tag_t                   probe_slot_tag_o,
    output logic      [EVB_ENTRIES-1:0] entry_valid_o,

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

  localparam int unsigned LEVELS = TOP_LEVEL + 1;
  localparam int unsigned BEAT_COUNT_W = $clog2(BEATS + 1);
  localparam int unsigned SUM_GROUPS = 8;
  localparam int unsigned GROUP_SUM_W = MINOR_W + 3;
  localparam int unsigned MINOR_SUM_W = MINOR_W + 6;
  localparam int unsigned COUNT_W = $clog2(EVB_ENTRIES + 1);
  localparam logic [1:0] ID_FETCH = 2'b10;
  localparam logic [1:0] ID_WRITE = 2'b11;

  typedef logic [EVB_ENTRIES-1:0] entry_vec_t;
  typedef logic [BEAT_COUNT_W-1:0] beat_count_t;

  function automatic evb_idx_t entry_first(entry_vec_t vector);
    evb_idx_t index = '0;
    for (int e = EVB_ENTRIES - 1; e >= 0; e--) begin
      if (vector[e]) begin
        index = evb_idx_t'(e);
      end
    end
    return index;
  endfunction

  function automatic node_tag_t slot_tag(line_data_t data, slot_idx_t slot);
    logic [LINE_W-1:0] line;
    line = data;
    return line[SLOT_BASE+32'(slot)*NODE_TAG_W+:NODE_TAG_W];
  endfunction

  function automatic line_data_t slot_write(line_data_t data, slot_idx_t slot, node_tag_t tag);
    logic [LINE_W-1:0] line;
    line = data;
    line[SLOT_BASE+32'(slot)*NODE_TAG_W+:NODE_TAG_W] = tag;
    return line;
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

  // entries
  evb_state_e                      state_q          [EVB_ENTRIES];
  meta_key_t                       key_q            [EVB_ENTRIES];
  tree_gen_t                       entry_gen_q      [EVB_ENTRIES];
  entry_vec_t                      entry_fresh;
  line_data_t    [EVB_ENTRIES-1:0] data_q;
  entry_vec_t                      issued_q;
  entry_vec_t                      acked_q;
  entry_vec_t                      linked_q;
  entry_vec_t                      write_fault_q;
  entry_vec_t                      free_vec;
  entry_vec_t                      open_vec;
  entry_vec_t                      retire_vec;
  entry_vec_t                      write_candidates;
  logic          [    COUNT_W-1:0] free_count;
  evb_idx_t                        free_entry;
  evb_idx_t                        write_entry;
  logic                            write_take;
  evb_idx_t                        bresp_entry;
  logic                            bresp_meta;

  // probe
  meta_key_t                       probe_key;
  slot_idx_t                       probe_slot;
  entry_vec_t                      probe_match;
  logic                            probe_hit_q;
  evb_idx_t                        probe_entry_q;
  node_tag_t                       probe_slot_tag_q;

  // chain
  chain_state_e                    chain_state_q;
  tree_gen_t                       chain_gen_q;
  logic                            stale;
  logic                            tag_out_q;
  // the walk slot and level of an answer are not used here
  /* verilator lint_off UNUSEDSIGNAL */
  mde_tag_op_t                     answer_op;
  /* verilator lint_on UNUSEDSIGNAL */
  mde_tag_op_t                     chain_op;
  level_t                          victim_level_q;
  page_idx_t                       page_q;
  level_t                          level_q;
  chain_top_t                      top_q;
  mdc_line_t                       top_line_q;
  evb_idx_t                        chain_entry_q    [     LEVELS];
  evb_idx_t                        held_entry_q;
  node_tag_t                       parent_tag_q;
  node_tag_t                       tag_value_q;
  logic          [     LINE_W-1:0] work_q;
  logic                            fetch_sent_q;
  beat_count_t                     beats_q;
  logic                            fetch_error_q;
  logic                            tag_sent_q;
  logic          [            1:0] wait_q;
  logic                            discard_fault_q;
  line_addr_t                      discard_addr_q;
  logic                            rbeat_chain;
  logic                            answer_chain;
  logic                            verify_ok;
  logic                            no_key;
  level_t                          level_below;
  evb_idx_t                        level_entry;
  logic                            allocate;
  logic                            seal;
  logic                            parent_in_chain;
  logic                            parent_is_root;
  logic                            abort_point;
  logic                            key_req_valid_q;
  meta_key_req_t                   key_req_q;
  level_t                          evict_level;
  logic          [           63:7] evict_version;

  // sum of the minors of the loaded block, two stages
  logic          [GROUP_SUM_W-1:0] group_sum_q      [ SUM_GROUPS];
  logic          [MINOR_SUM_W-1:0] minor_sum_q;

  // entry vectors
  always_comb begin
    free_count = '0;
    for (int unsigned e = 0; e < EVB_ENTRIES; e++) begin
      entry_fresh[e] = entry_gen_q[e] == generation_i;
      free_vec[e] = state_q[e] == EVB_FREE;
      open_vec[e] = state_q[e] == EVB_OPEN;
      retire_vec[e] = state_q[e] == EVB_SEALED && acked_q[e] && linked_q[e];
      write_candidates[e] = state_q[e] == EVB_SEALED && !issued_q[e] && entry_fresh[e];
      entry_valid_o[e] = !free_vec[e];
      free_count = free_count + COUNT_W'(free_vec[e]);
    end
  end

  assign free_entry = entry_first(free_vec);
  assign level_below = level_q - 1'b1;
  assign level_entry = chain_entry_q[level_q];

  // A chain reserves every entry it may need before its victim is taken.
  // No chain starts while a tree initialization runs.
  assign room_o = chain_state_q == CHAIN_IDLE && free_count >= COUNT_W'(CHAIN_ENTRIES) && !drop_i
      && !abort_i;
  assign evict_ready_o = chain_state_q == CHAIN_RESERVED;
  assign idle_o = chain_state_q == CHAIN_IDLE;

  // probe: the walk's key, or the chain's own
  assign probe_key = chain_state_q == CHAIN_PROBE ? level_key(level_q, page_q) : walk_probe_key_i;
  assign probe_slot = walk_probe_slot_i;

  always_comb begin
    for (int unsigned e = 0; e < EVB_ENTRIES; e++) begin
      probe_match[e] = !free_vec[e] && entry_fresh[e] && key_q[e] == probe_key;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      probe_hit_q <= 1'b0;
    end else begin
      probe_hit_q <= (walk_probe_i || chain_state_q == CHAIN_PROBE) && |probe_match && !drop_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (walk_probe_i || chain_state_q == CHAIN_PROBE) begin
      probe_entry_q <= entry_first(probe_match);
      probe_slot_tag_q <= slot_tag(data_q[entry_first(probe_match)], probe_slot);
    end
  end

  assign probe_hit_o = probe_hit_q;
  assign probe_entry_o = probe_entry_q;
  assign probe_slot_tag_o = probe_slot_tag_q;

  // cache ports of the chain
  assign lookup_o = chain_state_q == CHAIN_PROBE;
  assign lookup_key_o = level_key(level_q, page_q);
  assign read_o = chain_state_q == CHAIN_READ;
  assign read_req_o = '{line: top_line_q, key: level_key(level_t'(top_q), page_q), slices: '1};
  assign update_o = chain_state_q == CHAIN_LINK && !parent_in_chain && !parent_is_root && !stale;
  assign update_req_o = '{
          line: top_line_q,
          key: level_key(level_t'(top_q), page_q),
          op: FIELD_WRITE,
          offset:
          LINE_BIT_W
          '(
          SLOT_BASE
          ) +
          LINE_BIT_W
          '(
          parent_slot(level_q, page_q)
          ) *
          LINE_BIT_W
          '(
          NODE_TAG_W
          ),
          width_m1: FIELD_WIDTH_W'(NODE_TAG_W - 1),
          value: FIELD_W'(tag_value_q),
          check_major: 1'b0
      };

  assign parent_is_root = {1'b0, level_q} == chain_top_t'(TOP_LEVEL);
  assign parent_in_chain = {1'b0, level_q} + 1'b1 < top_q;

  // root slot of a top-level node
  assign root_write_o = chain_state_q == CHAIN_LINK && parent_is_root && !abort_i && !stale;
  assign root_generation_o = chain_gen_q;
  assign root_slot_o = parent_slot(level_q, page_q);
  assign root_tag_o = tag_value_q;

  // parent fetch into the entry of its level
  assign fetch_valid_o = chain_state_q == CHAIN_FETCH && !fetch_sent_q && !stale;
  assign fetch_o = '{
          id: {MEM_CLASS_META, ID_FETCH, (MEM_ID_INDEX_W - 2)'(level_entry)},
          line_addr: meta_line_addr(ctr_base_i, tree_base_i, level_key(level_q, page_q)),
          write: 1'b0
      };
  assign rbeat_chain = rbeat_valid_i && rbeat_i.id[MEM_ID_W-1-:4] == {MEM_CLASS_META, ID_FETCH};

  // tag requests: a fetched node to verify, or a line to seal
  assign tag_req_valid_o = chain_state_q inside {CHAIN_VERIFY, CHAIN_TAG} && !tag_sent_q && !stale;

  // An answer to a tag op of an older generation is dropped.
  assign answer_op = mde_tag_op_t'(tag_answer_i.op);
  assign answer_chain = tag_answer_valid_i && answer_op.chain && answer_op.generation == generation_i
      && !stale;

  assign chain_op = '{chain: 1'b1, generation: chain_gen_q, default: '0};

  always_comb begin
    tag_req_o = '{
        chain: 1'b1,
        op: chain_op,
        kind: level_q == '0 ? META_BLOCK : META_NODE,
        object: (48'(level_q) << 40) | 48'(page_q >> (3 * 32'(level_q))),
        epoch: 64'(work_q[63:7]),
        nonce: 16'(work_q[6:0]),
        content: work_q
    };
    if (level_q == '0) begin
      tag_req_o.object = 48'(page_q);
      tag_req_o.epoch  = work_q[MAJOR_W-1:0];
      tag_req_o.nonce  = 16'(minor_sum_q);
    end
  end

  assign verify_ok = tag_answer_i.value == parent_tag_q;
  assign no_key = answer_chain && tag_answer_i.no_key;

  // The victim's tag is the chain's last derivation, so it is asked for as
  // the victim enters and runs beside the parent fetches.
  assign evict_level = key_level(evict_i.key);
  assign evict_version = 57'((evict_i.data[0] + 64'd1) >> 7);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_req_valid_q <= 1'b0;
      key_req_q <= '0;
    end else begin
      if (key_req_ready_i || drop_i) begin
        key_req_valid_q <= 1'b0;
      end
      if (evict_valid_i && evict_ready_o && !drop_i) begin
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

  assign key_req_valid_o = key_req_valid_q;
  assign key_req_o = key_req_q;

  // The block tag needs the sum of its 64 minors, added in groups of eight
  // and then across the groups, so its request waits two cycles after the load.
  always_ff @(posedge clk_i) begin
    for (int unsigned g = 0; g < SUM_GROUPS; g++) begin
      logic [GROUP_SUM_W-1:0] group;
      group = '0;
      for (int unsigned m = 0; m < 8; m++) begin
        group = group + GROUP_SUM_W'(work_q[MINOR_BASE+(8*g+m)*MINOR_W+:MINOR_W]);
      end
      group_sum_q[g] <= group;
    end
    minor_sum_q <= MINOR_SUM_W'(group_sum_q[0]) + MINOR_SUM_W'(group_sum_q[1])
        + MINOR_SUM_W'(group_sum_q[2]) + MINOR_SUM_W'(group_sum_q[3])
        + MINOR_SUM_W'(group_sum_q[4]) + MINOR_SUM_W'(group_sum_q[5])
        + MINOR_SUM_W'(group_sum_q[6]) + MINOR_SUM_W'(group_sum_q[7]);
  end

  // A chain of an older generation stops at once, except with a parent fetch
  // in flight, whose beats would land in the next chain's working line. Its
  // tag op may still be out, and the answer is dropped by its generation.
  assign stale = chain_state_q != CHAIN_IDLE && chain_gen_q != generation_i;
  assign abort_point = (abort_i && chain_state_q inside {CHAIN_PROBE, CHAIN_HELD, CHAIN_DOWN,
                                                          CHAIN_LOAD})
      || (stale && !(chain_state_q inside {CHAIN_RESERVED, CHAIN_DISCARD})
          && !(chain_state_q == CHAIN_FETCH && fetch_sent_q && beats_q != beat_count_t'(BEATS)));
  assign allocate = chain_state_q == CHAIN_DOWN && !abort_i;

  // Seal in the cycle the tag op takes the content, so nothing changes under it.
  assign seal = chain_state_q == CHAIN_TAG && tag_req_valid_o && tag_req_ready_i;

  // Chain: probe upward to the first cached ancestor, waiting out any sealed
  // entry on the way, then bring the levels between in from the top down,
  // verified or pristine. Tags are then computed from the victim upward, each
  // into the slot of its parent.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chain_state_q <= CHAIN_IDLE;
      chain_gen_q <= '0;
      victim_level_q <= '0;
      page_q <= '0;
      level_q <= '0;
      top_q <= '0;
      top_line_q <= '0;
      held_entry_q <= '0;
      parent_tag_q <= '0;
      tag_value_q <= '0;
      fetch_sent_q <= 1'b0;
      beats_q <= '0;
      fetch_error_q <= 1'b0;
      tag_sent_q <= 1'b0;
      wait_q <= '0;
      discard_fault_q <= 1'b0;
      discard_addr_q <= '0;
      for (int unsigned l = 0; l < LEVELS; l++) begin
        chain_entry_q[l] <= '0;
      end
    end else if (drop_i) begin
      chain_state_q   <= CHAIN_IDLE;
      discard_fault_q <= 1'b0;
    end else begin
      if (discard_fault_q && fault_take_i) begin
        discard_fault_q <= 1'b0;
      end
      if (tag_req_valid_o && tag_req_ready_i) begin
        tag_sent_q <= 1'b1;
      end
      if (fetch_valid_o && fetch_ready_i) begin
        fetch_sent_q <= 1'b1;
        beats_q <= '0;
        fetch_error_q <= 1'b0;
      end
      if (rbeat_chain) begin
        beats_q <= beats_q + 1'b1;
        if (rbeat_i.error) begin
          fetch_error_q <= 1'b1;
        end
      end
      if (abort_point) begin
        chain_state_q <= CHAIN_IDLE;
      end else begin
        unique case (chain_state_q)
          CHAIN_IDLE: begin
            if (reserve_i) begin
              chain_state_q <= CHAIN_RESERVED;
              chain_gen_q   <= generation_i;
            end
          end
          CHAIN_RESERVED: begin
            if (evict_valid_i) begin
              victim_level_q <= key_level(evict_i.key);
              level_q <= key_level(evict_i.key);
              page_q <= key_page(evict_i.key.index, key_level(evict_i.key));
              chain_entry_q[key_level(evict_i.key)] <= free_entry;
              if (32'(key_level(evict_i.key)) == TOP_LEVEL) begin
                top_q <= chain_top_t'(TOP_LEVEL + 1);
                chain_state_q <= CHAIN_LOAD;
              end else begin
                chain_state_q <= CHAIN_PROBE;
                level_q <= key_level(evict_i.key) + 1'b1;
              end
            end else if (fill_done_i) begin
              chain_state_q <= CHAIN_IDLE;
            end
          end
          CHAIN_PROBE: chain_state_q <= CHAIN_ANSWER;
          CHAIN_ANSWER: begin
            if (probe_hit_q) begin
              chain_state_q <= CHAIN_HELD;
              held_entry_q  <= probe_entry_q;
            end else if (lookup_answer_i.status == LOOKUP_HIT) begin
              chain_state_q <= CHAIN_READ;
              top_q <= {1'b0, level_q};
              top_line_q <= lookup_answer_i.line;
            end else if (lookup_answer_i.status == LOOKUP_MISS) begin
              if (32'(level_q) == TOP_LEVEL) begin
                top_q <= chain_top_t'(TOP_LEVEL + 1);
                parent_tag_q <= root_i[parent_slot(level_q, page_q)];
                chain_state_q <= CHAIN_DOWN;
              end else begin
                level_q <= level_q + 1'b1;
                chain_state_q <= CHAIN_PROBE;
              end
            end else begin
              chain_state_q <= CHAIN_PROBE;
            end
          end
          CHAIN_HELD: begin
            if (free_vec[held_entry_q]) begin
              chain_state_q <= CHAIN_PROBE;
            end
          end
          CHAIN_READ: begin
            if (read_ready_i) begin
              chain_state_q <= CHAIN_SLOT;
            end
          end
          CHAIN_SLOT: begin
            level_q <= level_below;
            parent_tag_q <= slot_tag(read_answer_i.data, parent_slot(level_below, page_q));
            chain_state_q <= level_below == victim_level_q ? CHAIN_LOAD : CHAIN_DOWN;
            if (!read_answer_i.hit) begin
              level_q <= victim_level_q + 1'b1;
              chain_state_q <= CHAIN_PROBE;
            end
          end
          CHAIN_DOWN: begin
            chain_entry_q[level_q] <= free_entry;
            if (parent_tag_q == '0) begin
              level_q <= level_below;
              chain_state_q <= level_below == victim_level_q ? CHAIN_LOAD : CHAIN_DOWN;
            end else begin
              chain_state_q <= CHAIN_FETCH;
              fetch_sent_q  <= 1'b0;
            end
          end
          CHAIN_FETCH: begin
            if (fetch_sent_q && beats_q == beat_count_t'(BEATS)) begin
              if (fetch_error_q) begin
                chain_state_q   <= CHAIN_DISCARD;
                discard_fault_q <= 1'b1;
                discard_addr_q  <= fetch_o.line_addr;
              end else begin
                chain_state_q <= CHAIN_VERIFY;
                tag_sent_q <= 1'b0;
              end
            end
          end
          CHAIN_VERIFY: begin
            // A missing key is not a failed parent, so ask again.
            if (no_key) begin
              tag_sent_q <= 1'b0;
            end else if (answer_chain) begin
              if (verify_ok) begin
                parent_tag_q <= slot_tag(work_q, parent_slot(level_below, page_q));
                level_q <= level_below;
                chain_state_q <= level_below == victim_level_q ? CHAIN_LOAD : CHAIN_DOWN;
              end else begin
                chain_state_q   <= CHAIN_DISCARD;
                discard_fault_q <= 1'b1;
                discard_addr_q  <= fetch_o.line_addr;
              end
            end
          end
          CHAIN_LOAD: begin
            chain_state_q <= CHAIN_SUM;
            wait_q <= '0;
          end
          CHAIN_SUM: begin
            wait_q <= wait_q + 1'b1;
            if (wait_q == 2'd2) begin
              chain_state_q <= CHAIN_TAG;
              tag_sent_q <= 1'b0;
            end
          end
          CHAIN_TAG: begin
            if (no_key) begin
              tag_sent_q <= 1'b0;
            end else if (answer_chain) begin
              tag_value_q   <= tag_answer_i.value;
              chain_state_q <= CHAIN_LINK;
            end
          end
          CHAIN_LINK: begin
            if (parent_is_root) begin
              chain_state_q <= CHAIN_IDLE;
            end else if (parent_in_chain) begin
              level_q <= level_q + 1'b1;
              chain_state_q <= CHAIN_LOAD;
            end else if (update_ready_i) begin
              chain_state_q <= CHAIN_LINK_WAIT;
              wait_q <= '0;
            end
          end
          CHAIN_LINK_WAIT: begin
            wait_q <= wait_q + 1'b1;
            if (wait_q == 2'd1) begin
              if (update_answer_i.status == UPDATE_DONE) begin
                chain_state_q <= CHAIN_IDLE;
              end else begin
                chain_state_q <= CHAIN_DISCARD;
                discard_fault_q <= 1'b1;
                discard_addr_q <= meta_line_addr(
                    ctr_base_i, tree_base_i, level_key(level_t'(top_q), page_q)
                );
              end
            end
          end
          CHAIN_DISCARD: chain_state_q <= CHAIN_IDLE;
          default: chain_state_q <= CHAIN_IDLE;
        endcase
      end
    end
  end

  assign done_o = chain_state_q != CHAIN_IDLE && chain_state_q != CHAIN_RESERVED
      && (abort_point || drop_i || chain_state_q == CHAIN_DISCARD
      || (chain_state_q == CHAIN_LINK && parent_is_root)
      || (chain_state_q == CHAIN_LINK_WAIT && wait_q == 2'd1));
  // a discarded chain or a failed write-back of this generation
  assign tree_fail_o = (chain_state_q == CHAIN_DISCARD && !abort_i)
      || (bresp_meta && bresp_i.error && entry_fresh[bresp_entry]);

  // working line: fetched beats, or the entry to seal with a node's version raised
  always_ff @(posedge clk_i) begin
    if (rbeat_chain) begin
      for (int unsigned b = 0; b < BEATS; b++) begin
        if (rbeat_i.beat == beat_idx_t'(b)) begin
          work_q[b*DATA_W+:DATA_W] <= rbeat_i.data;
        end
      end
    end
    if (chain_state_q == CHAIN_LOAD) begin
      work_q <= data_q[level_entry];
      if (level_q != '0) begin
        work_q[63:0] <= data_q[level_entry][0] + 64'd1;
      end
    end
  end

  // entry state
  assign write_entry = entry_first(write_candidates);
  assign write_valid_o = |write_candidates && !abort_i && !drop_i;
  assign write_o = '{
          id: {MEM_CLASS_META, ID_WRITE, (MEM_ID_INDEX_W - 2)'(write_entry)},
          line_addr: meta_line_addr(ctr_base_i, tree_base_i, key_q[write_entry]),
          data: data_q[write_entry]
      };
  assign write_take = write_valid_o && write_ready_i;
  assign bresp_meta = bresp_valid_i && bresp_i.id[MEM_ID_W-1-:4] == {MEM_CLASS_META, ID_WRITE};
  assign bresp_entry = evb_idx_t'(bresp_i.id[EVB_IDX_W-1:0]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= '0;
      acked_q <= '0;
      linked_q <= '0;
      write_fault_q <= '0;
      for (int unsigned e = 0; e < EVB_ENTRIES; e++) begin
        state_q[e] <= EVB_FREE;
        entry_gen_q[e] <= '0;
      end
    end else if (drop_i) begin
      issued_q <= '0;
      acked_q <= '0;
      linked_q <= '0;
      write_fault_q <= '0;
      for (int unsigned e = 0; e < EVB_ENTRIES; e++) begin
        state_q[e] <= EVB_FREE;
      end
    end else begin
      // retire written and linked entries
      for (int unsigned e = 0; e < EVB_ENTRIES; e++) begin
        if (retire_vec[e]) begin
          state_q[e]  <= EVB_FREE;
          issued_q[e] <= 1'b0;
          acked_q[e]  <= 1'b0;
          linked_q[e] <= 1'b0;
        end
      end

      // Free the open entries of a discarded or stopped chain. Its sealed
      // entries are marked linked so that they retire once written.
      if (chain_state_q == CHAIN_DISCARD || abort_point) begin
        for (int unsigned e = 0; e < EVB_ENTRIES; e++) begin
          if (open_vec[e]) begin
            state_q[e] <= EVB_FREE;
          end
          if (state_q[e] == EVB_SEALED) begin
            linked_q[e] <= 1'b1;
          end
        end
      end

      // take the victim, or a parent, under the chain's generation
      if (evict_valid_i && evict_ready_o) begin
        state_q[free_entry] <= EVB_OPEN;
        entry_gen_q[free_entry] <= chain_gen_q;
      end
      if (allocate) begin
        state_q[free_entry] <= EVB_OPEN;
        entry_gen_q[free_entry] <= chain_gen_q;
      end

      // seal as the tag op takes the content, linked once the parent holds it
      if (seal) begin
        state_q[level_entry] <= EVB_SEALED;
      end
      if (chain_state_q == CHAIN_LINK && (parent_is_root || parent_in_chain)) begin
        linked_q[level_entry] <= 1'b1;
      end
      if (chain_state_q == CHAIN_LINK_WAIT && wait_q == 2'd1
          && update_answer_i.status == UPDATE_DONE) begin
        linked_q[level_entry] <= 1'b1;
      end

      // write-back and its response
      if (write_take) begin
        issued_q[write_entry] <= 1'b1;
      end
      if (bresp_meta) begin
        acked_q[bresp_entry] <= 1'b1;
        if (bresp_i.error && entry_fresh[bresp_entry]) begin
          write_fault_q[bresp_entry] <= 1'b1;
        end
      end
      if (fault_take_i && !discard_fault_q && |write_fault_q) begin
        write_fault_q[entry_first(write_fault_q)] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (evict_valid_i && evict_ready_o) begin
      key_q[free_entry]  <= evict_i.key;
      data_q[free_entry] <= evict_i.data;
    end
    if (allocate) begin
      key_q[free_entry]  <= level_key(level_q, page_q);
      data_q[free_entry] <= '0;
    end
    if (chain_state_q == CHAIN_VERIFY && answer_chain && verify_ok) begin
      data_q[level_entry] <= work_q;
    end
    if (seal) begin
      data_q[level_entry] <= work_q;
    end
    if (chain_state_q == CHAIN_LINK && parent_in_chain) begin
      data_q[chain_entry_q[level_q+1'b1]] <= slot_write(data_q[chain_entry_q[level_q+1'b1]],
                                                        parent_slot(level_q, page_q), tag_value_q);
    end
  end

  // faults: a discarded chain, then failed write-backs
  assign fault_valid_o = discard_fault_q || |write_fault_q;

  always_comb begin
    fault_o = '0;
    fault_o.slot = slot_t'(KEY_IDS);
    fault_o.internal = 1'b1;
    if (discard_fault_q) begin
      fault_o.kind = FAULT_CHAIN_DISCARD;
      fault_o.line_addr = discard_addr_q;
    end else begin
      fault_o.kind = FAULT_META_WRITE;
      fault_o.line_addr =
          meta_line_addr(ctr_base_i, tree_base_i, key_q[entry_first(write_fault_q)]);
    end
  end

  // one chain tag op at most is out, and a tree initialization waits for its answer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_out_q <= 1'b0;
    end else if (tag_req_valid_o && tag_req_ready_i) begin
      tag_out_q <= 1'b1;
    end else if (tag_answer_valid_i && answer_op.chain && answer_op.generation == chain_gen_q) begin
      tag_out_q <= 1'b0;
    end
  end

  assign quiet_o = chain_state_q == CHAIN_IDLE && (issued_q & ~acked_q) == '0 && !tag_out_q;

endmodule
