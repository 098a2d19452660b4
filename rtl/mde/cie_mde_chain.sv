// Metadata engine write-back chain slot

module cie_mde_chain
  import cie_pkg::*;
  import cie_mdc_pkg::*;
  import cie_mde_pkg::*;
#(
    parameter chain_idx_t SLOT = '0
) (
    input logic clk_i,
    input logic rst_ni,

    input addr_t ctr_base_i,
    input addr_t tree_base_i,
    input node_tag_t root_i[TREE_ARITY],
    input tree_gen_t generation_i,
    input logic abort_i,
    input logic drop_i,

    // reservation by a walk fill, and the victim it evicts
    input logic      reserve_i,
    input logic      fill_done_i,
    input logic      evict_take_i,
    input meta_key_t evict_key_i,
    input evb_idx_t  victim_entry_i,

    // state seen by the eviction buffer and the walks
    output chain_state_e state_o,
    output logic         active_o,
    output logic         done_o,
    output page_idx_t    page_o,
    output level_t       low_o,
    output level_t       high_o,
    output level_t       reach_o,
    output evb_idx_t     level_entry_o,
    output level_t       level_o,
    output logic         fetch_wait_o,
    output logic         tag_out_o,

    // probe of the next level while this slot owns the probe turn
    output logic                                 probe_want_o,
    input  logic                                 probe_grant_i,
    output meta_key_t                            probe_key_o,
    output logic                                 lookup_o,
    // the held and dirty flags of an answer are not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  mdc_lookup_answer_t                   lookup_answer_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                 evb_hit_i,
    input  evb_idx_t                             evb_entry_i,
    input  logic                                 conflict_i,
    input  chain_idx_t                           conflict_chain_i,
    input  logic               [EVB_ENTRIES-1:0] entry_free_i,
    input  logic               [CHAIN_SLOTS-1:0] chain_idle_i,

    // entries for the levels between the victim and the first cached ancestor
    output logic       claim_want_o,
    output evb_count_t claim_count_o,
    input  logic       claim_grant_i,
    output logic       alloc_want_o,
    input  logic       alloc_grant_i,
    input  evb_idx_t   alloc_entry_i,
    output logic       alloc_pristine_o,

    // held ancestor in the metadata cache
    output logic      holding_o,
    output meta_key_t hold_key_o,
    output logic      release_o,
    output mdc_line_t release_line_o,
    output meta_key_t release_key_o,
    input  logic      release_take_i,

    // slot read and slot update of the held ancestor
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

    // root slot of a top-level node
    output logic      root_write_o,
    input  logic      root_grant_i,
    output tree_gen_t root_generation_o,
    output slot_idx_t root_slot_o,
    output node_tag_t root_tag_o,

    // parent fetch into the entry of its level
    output logic       fetch_valid_o,
    output line_addr_t fetch_addr_o,
    input  logic       fetch_ready_i,
    input  logic       rbeat_valid_i,
    // beats arrive already matched to this slot's fetch
    /* verilator lint_off UNUSEDSIGNAL */
    input  mem_rbeat_t rbeat_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // tag ops
    output logic             tag_req_valid_o,
    input  logic             tag_req_ready_i,
    output meta_tag_req_t    tag_req_o,
    input  logic             tag_answer_valid_i,
    input  meta_tag_answer_t tag_answer_i,

    // entry content: the loaded line, and the writes of this slot
    input  line_data_t load_data_i,
    input  line_data_t parent_data_i,
    output logic       verify_write_o,
    output logic       seal_o,
    output logic       link_o,
    output logic       link_write_o,
    output evb_idx_t   parent_entry_o,
    output line_data_t parent_write_o,
    output line_data_t work_o,
    output logic       discard_o,

    // chain discard fault
    output logic         tree_fail_o,
    output logic         fault_valid_o,
    output fault_event_t fault_o,
    input  logic         fault_take_i
);

  localparam int unsigned LEVELS = TOP_LEVEL + 1;
  localparam int unsigned BEAT_COUNT_W = $clog2(BEATS + 1);
  localparam int unsigned SUM_GROUPS = 8;
  localparam int unsigned GROUP_SUM_W = MINOR_W + 3;
  localparam int unsigned MINOR_SUM_W = MINOR_W + 6;

  typedef logic [BEAT_COUNT_W-1:0] beat_count_t;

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

  chain_state_e                   state_q;
  tree_gen_t                      gen_q;
  level_t                         victim_level_q;
  page_idx_t                      page_q;
  level_t                         level_q;
  level_t                         high_q;
  level_t                         reach_q;
  chain_top_t                     top_q;
  mdc_line_t                      top_line_q;
  logic                           holding_q;
  evb_count_t                     claim_q;
  evb_idx_t                       entry_q         [    LEVELS];
  evb_idx_t                       held_entry_q;
  chain_idx_t                     held_chain_q;
  logic                           held_on_chain_q;
  node_tag_t                      parent_tag_q;
  node_tag_t                      tag_value_q;
  logic         [     LINE_W-1:0] work_q;
  logic                           fetch_sent_q;
  beat_count_t                    beats_q;
  logic                           fetch_error_q;
  logic                           tag_sent_q;
  logic                           tag_out_q;
  logic         [            1:0] wait_q;
  logic                           discard_fault_q;
  line_addr_t                     discard_addr_q;
  logic                           release_q;
  mdc_line_t                      release_line_q;
  meta_key_t                      release_key_q;
  logic                           stale;
  logic                           abort_point;
  logic                           answer_mine;
  logic                           verify_ok;
  logic                           no_key;
  logic                           parent_in_chain;
  logic                           parent_is_root;
  logic                           finish;
  logic                           root_done;
  level_t                         level_below;
  evb_idx_t                       level_entry;
  // the level of an answer is not used, since one tag op at most is out
  /* verilator lint_off UNUSEDSIGNAL */
  mde_tag_op_t                    answer_op;
  /* verilator lint_on UNUSEDSIGNAL */
  mde_tag_op_t                    chain_op;
  logic         [GROUP_SUM_W-1:0] group_sum_q     [SUM_GROUPS];
  logic         [MINOR_SUM_W-1:0] minor_sum_q;

  assign level_below = level_q - 1'b1;
  assign level_entry = entry_q[level_q];
  assign parent_is_root = {1'b0, level_q} == chain_top_t'(TOP_LEVEL);
  assign parent_in_chain = {1'b0, level_q} + 1'b1 < top_q;

  // footprint: the victim up to the highest level probed
  assign state_o = state_q;
  assign active_o = !(state_q inside {CHAIN_IDLE, CHAIN_RESERVED});
  assign page_o = page_q;
  assign low_o = victim_level_q;
  assign high_o = high_q;
  assign reach_o = reach_q;
  assign level_entry_o = level_entry;
  assign level_o = level_q;
  assign fetch_wait_o = state_q == CHAIN_FETCH && fetch_sent_q;
  assign tag_out_o = tag_out_q;

  // probe
  assign probe_want_o = state_q == CHAIN_PROBE && !stale && !abort_i;
  assign probe_key_o = level_key(level_q, page_q);
  assign lookup_o = probe_want_o && probe_grant_i;

  // claim
  assign claim_want_o = state_q == CHAIN_CLAIM && !stale && !abort_i;
  assign claim_count_o = top_q > chain_top_t'(TOP_LEVEL)
      ? evb_count_t'(chain_top_t'(TOP_LEVEL + 1) - {1'b0, victim_level_q} - 1'b1)
      : evb_count_t'(top_q - {1'b0, victim_level_q} - 1'b1);
  assign alloc_want_o = state_q == CHAIN_DOWN && !abort_i && !stale;
  assign alloc_pristine_o = parent_tag_q == '0;

  // held ancestor
  assign holding_o = holding_q;
  assign hold_key_o = level_key(level_t'(top_q), page_q);
  assign release_o = release_q;
  assign release_line_o = release_line_q;
  assign release_key_o = release_key_q;

  // cache ports
  assign read_o = state_q == CHAIN_READ && !stale;
  assign read_req_o = '{line: top_line_q, key: level_key(level_t'(top_q), page_q), slices: '1};
  assign update_o = state_q == CHAIN_LINK && !parent_in_chain && !parent_is_root && !stale;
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

  // root slot
  assign root_write_o = state_q == CHAIN_LINK && parent_is_root && !abort_i && !stale;
  assign root_generation_o = gen_q;
  assign root_slot_o = parent_slot(level_q, page_q);
  assign root_tag_o = tag_value_q;

  // parent fetch
  assign fetch_valid_o = state_q == CHAIN_FETCH && !fetch_sent_q && !stale;
  assign fetch_addr_o = meta_line_addr(ctr_base_i, tree_base_i, level_key(level_q, page_q));

  // tag ops and their answers, of this slot and generation only
  assign tag_req_valid_o = state_q inside {CHAIN_VERIFY, CHAIN_TAG} && !tag_sent_q && !stale;
  assign answer_op = mde_tag_op_t'(tag_answer_i.op);
  assign answer_mine = tag_answer_valid_i && answer_op.chain && answer_op.generation == generation_i
      && answer_op.slot == walk_idx_t'(SLOT) && !stale;
  assign chain_op = '{chain: 1'b1, generation: gen_q, slot: walk_idx_t'(SLOT), level: level_q};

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
  assign no_key = answer_mine && tag_answer_i.no_key;

  // sum the minors of the loaded block in two stages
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
  assign stale = state_q != CHAIN_IDLE && gen_q != generation_i;
  assign abort_point = (abort_i && state_q inside {CHAIN_PROBE, CHAIN_HELD, CHAIN_CLAIM, CHAIN_DOWN,
                                                    CHAIN_LOAD})
      || (stale && !(state_q inside {CHAIN_RESERVED, CHAIN_DISCARD})
          && !(state_q == CHAIN_FETCH && fetch_sent_q && beats_q != beat_count_t'(BEATS)));

  // entry writes of this slot
  assign verify_write_o = state_q == CHAIN_VERIFY && answer_mine && !tag_answer_i.no_key
      && verify_ok;
  assign seal_o = state_q == CHAIN_TAG && tag_req_valid_o && tag_req_ready_i;
  assign link_o = (state_q == CHAIN_LINK && (root_done || parent_in_chain))
      || (state_q == CHAIN_LINK_WAIT && wait_q == 2'd1 && update_answer_i.status == UPDATE_DONE);
  assign link_write_o = state_q == CHAIN_LINK && parent_in_chain;
  assign parent_entry_o = entry_q[level_q+1'b1];
  assign parent_write_o = slot_write(parent_data_i, parent_slot(level_q, page_q), tag_value_q);
  assign work_o = work_q;
  assign discard_o = state_q == CHAIN_DISCARD || abort_point;

  // A top-level node ends without its root write during a tree initialization,
  // which replaces the root.
  assign root_done = parent_is_root && (root_grant_i || abort_i);
  assign finish = (state_q == CHAIN_LINK && root_done)
      || (state_q == CHAIN_LINK_WAIT && wait_q == 2'd1);

  // Chain: probe upward to the first cached ancestor, holding it, and wait
  // out any line another chain has taken on the way. Claim the entries of the
  // levels between, bring them in from the top down, verified or pristine,
  // then compute the tags from the victim upward, each into its parent's slot.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= CHAIN_IDLE;
      gen_q <= '0;
      victim_level_q <= '0;
      page_q <= '0;
      level_q <= '0;
      high_q <= '0;
      reach_q <= '0;
      top_q <= '0;
      top_line_q <= '0;
      holding_q <= 1'b0;
      claim_q <= '0;
      held_entry_q <= '0;
      held_chain_q <= '0;
      held_on_chain_q <= 1'b0;
      parent_tag_q <= '0;
      tag_value_q <= '0;
      fetch_sent_q <= 1'b0;
      beats_q <= '0;
      fetch_error_q <= 1'b0;
      tag_sent_q <= 1'b0;
      wait_q <= '0;
      discard_fault_q <= 1'b0;
      discard_addr_q <= '0;
      release_q <= 1'b0;
      release_line_q <= '0;
      release_key_q <= '0;
      for (int unsigned l = 0; l < LEVELS; l++) begin
        entry_q[l] <= '0;
      end
    end else if (drop_i) begin
      state_q <= CHAIN_IDLE;
      discard_fault_q <= 1'b0;
      holding_q <= 1'b0;
      release_q <= 1'b0;
      claim_q <= '0;
    end else begin
      if (discard_fault_q && fault_take_i) begin
        discard_fault_q <= 1'b0;
      end
      if (release_take_i) begin
        release_q <= 1'b0;
      end
      if (tag_req_valid_o && tag_req_ready_i) begin
        tag_sent_q <= 1'b1;
      end
      if (fetch_valid_o && fetch_ready_i) begin
        fetch_sent_q <= 1'b1;
        beats_q <= '0;
        fetch_error_q <= 1'b0;
      end
      if (rbeat_valid_i) begin
        beats_q <= beats_q + 1'b1;
        if (rbeat_i.error) begin
          fetch_error_q <= 1'b1;
        end
      end
      if (lookup_o && level_q > high_q) begin
        high_q <= level_q;
      end
      if (alloc_grant_i) begin
        claim_q <= claim_q - 1'b1;
      end

      // release the held ancestor as the chain ends, unless stopped for a
      // tree initialization, whose invalidation clears every hold
      if (holding_q && (finish || state_q == CHAIN_DISCARD)) begin
        holding_q <= 1'b0;
        release_q <= 1'b1;
        release_line_q <= top_line_q;
        release_key_q <= level_key(level_t'(top_q), page_q);
      end

      if (abort_point) begin
        state_q   <= CHAIN_IDLE;
        holding_q <= 1'b0;
        claim_q   <= '0;
      end else begin
        unique case (state_q)
          CHAIN_IDLE: begin
            if (reserve_i) begin
              state_q <= CHAIN_RESERVED;
              gen_q   <= generation_i;
            end
          end
          CHAIN_RESERVED: begin
            if (evict_take_i) begin
              victim_level_q <= key_level(evict_key_i);
              level_q <= key_level(evict_key_i);
              high_q <= key_level(evict_key_i);
              reach_q <= key_level(evict_key_i);
              page_q <= key_page(evict_key_i.index, key_level(evict_key_i));
              entry_q[key_level(evict_key_i)] <= victim_entry_i;
              if (32'(key_level(evict_key_i)) == TOP_LEVEL) begin
                top_q   <= chain_top_t'(TOP_LEVEL + 1);
                state_q <= CHAIN_LOAD;
              end else begin
                state_q <= CHAIN_PROBE;
                level_q <= key_level(evict_key_i) + 1'b1;
              end
            end else if (fill_done_i) begin
              state_q <= CHAIN_IDLE;
            end
          end
          CHAIN_PROBE: begin
            if (lookup_o) begin
              state_q <= CHAIN_ANSWER;
            end
          end
          // Probe again at once when the entry or chain met retires in the
          // answer cycle. Waiting on it would wait on whatever takes it next,
          // which may itself wait on this chain.
          CHAIN_ANSWER: begin
            if (evb_hit_i && entry_free_i[evb_entry_i]) begin
              state_q <= CHAIN_PROBE;
            end else if (evb_hit_i) begin
              state_q <= CHAIN_HELD;
              held_entry_q <= evb_entry_i;
              held_on_chain_q <= 1'b0;
            end else if (conflict_i && chain_idle_i[conflict_chain_i]) begin
              state_q <= CHAIN_PROBE;
            end else if (conflict_i) begin
              state_q <= CHAIN_HELD;
              held_chain_q <= conflict_chain_i;
              held_on_chain_q <= 1'b1;
            end else if (lookup_answer_i.status == LOOKUP_HIT) begin
              state_q <= CHAIN_CLAIM;
              top_q <= {1'b0, level_q};
              top_line_q <= lookup_answer_i.line;
              holding_q <= 1'b1;
            end else if (lookup_answer_i.status == LOOKUP_MISS) begin
              reach_q <= level_q;
              if (32'(level_q) == TOP_LEVEL) begin
                top_q <= chain_top_t'(TOP_LEVEL + 1);
                parent_tag_q <= root_i[parent_slot(level_q, page_q)];
                state_q <= CHAIN_CLAIM;
              end else begin
                level_q <= level_q + 1'b1;
                state_q <= CHAIN_PROBE;
              end
            end else begin
              state_q <= CHAIN_PROBE;
            end
          end
          CHAIN_HELD: begin
            if (held_on_chain_q ? chain_idle_i[held_chain_q] : entry_free_i[held_entry_q]) begin
              state_q <= CHAIN_PROBE;
            end
          end
          CHAIN_CLAIM: begin
            if (claim_grant_i) begin
              claim_q <= claim_count_o;
              state_q <= top_q > chain_top_t'(TOP_LEVEL) ? CHAIN_DOWN : CHAIN_READ;
            end
          end
          CHAIN_READ: begin
            if (read_ready_i) begin
              state_q <= CHAIN_SLOT;
            end
          end
          CHAIN_SLOT: begin
            level_q <= level_below;
            parent_tag_q <= slot_tag(read_answer_i.data, parent_slot(level_below, page_q));
            state_q <= level_below == victim_level_q ? CHAIN_LOAD : CHAIN_DOWN;
            if (!read_answer_i.hit) begin
              level_q   <= victim_level_q + 1'b1;
              reach_q   <= victim_level_q;
              holding_q <= 1'b0;
              claim_q   <= '0;
              state_q   <= CHAIN_PROBE;
            end
          end
          CHAIN_DOWN: begin
            if (alloc_grant_i) begin
              entry_q[level_q] <= alloc_entry_i;
              if (parent_tag_q == '0) begin
                level_q <= level_below;
                state_q <= level_below == victim_level_q ? CHAIN_LOAD : CHAIN_DOWN;
              end else begin
                state_q <= CHAIN_FETCH;
                fetch_sent_q <= 1'b0;
              end
            end
          end
          CHAIN_FETCH: begin
            if (fetch_sent_q && beats_q == beat_count_t'(BEATS)) begin
              if (fetch_error_q) begin
                state_q <= CHAIN_DISCARD;
                discard_fault_q <= 1'b1;
                discard_addr_q <= fetch_addr_o;
              end else begin
                state_q <= CHAIN_VERIFY;
                tag_sent_q <= 1'b0;
              end
            end
          end
          CHAIN_VERIFY: begin
            // A missing key is not a failed parent, so ask again.
            if (no_key) begin
              tag_sent_q <= 1'b0;
            end else if (answer_mine) begin
              if (verify_ok) begin
                parent_tag_q <= slot_tag(work_q, parent_slot(level_below, page_q));
                level_q <= level_below;
                state_q <= level_below == victim_level_q ? CHAIN_LOAD : CHAIN_DOWN;
              end else begin
                state_q <= CHAIN_DISCARD;
                discard_fault_q <= 1'b1;
                discard_addr_q <= fetch_addr_o;
              end
            end
          end
          CHAIN_LOAD: begin
            state_q <= CHAIN_SUM;
            wait_q  <= '0;
          end
          CHAIN_SUM: begin
            wait_q <= wait_q + 1'b1;
            if (wait_q == 2'd2) begin
              state_q <= CHAIN_TAG;
              tag_sent_q <= 1'b0;
            end
          end
          CHAIN_TAG: begin
            if (no_key) begin
              tag_sent_q <= 1'b0;
            end else if (answer_mine) begin
              tag_value_q <= tag_answer_i.value;
              state_q <= CHAIN_LINK;
            end
          end
          CHAIN_LINK: begin
            if (parent_is_root) begin
              if (root_done) begin
                state_q <= CHAIN_IDLE;
              end
            end else if (parent_in_chain) begin
              level_q <= level_q + 1'b1;
              state_q <= CHAIN_LOAD;
            end else if (update_ready_i) begin
              state_q <= CHAIN_LINK_WAIT;
              wait_q  <= '0;
            end
          end
          CHAIN_LINK_WAIT: begin
            wait_q <= wait_q + 1'b1;
            if (wait_q == 2'd1) begin
              if (update_answer_i.status == UPDATE_DONE) begin
                state_q <= CHAIN_IDLE;
              end else begin
                state_q <= CHAIN_DISCARD;
                discard_fault_q <= 1'b1;
                discard_addr_q <= meta_line_addr(
                    ctr_base_i, tree_base_i, level_key(level_t'(top_q), page_q)
                );
              end
            end
          end
          CHAIN_DISCARD: begin
            state_q <= CHAIN_IDLE;
            claim_q <= '0;
          end
          default: state_q <= CHAIN_IDLE;
        endcase
      end
    end
  end

  assign done_o = state_q != CHAIN_IDLE && state_q != CHAIN_RESERVED
      && (abort_point || drop_i || state_q == CHAIN_DISCARD || finish);
  assign tree_fail_o = state_q == CHAIN_DISCARD && !abort_i;

  // working line: fetched beats, or the entry to seal with a node's version raised
  always_ff @(posedge clk_i) begin
    if (rbeat_valid_i) begin
      for (int unsigned b = 0; b < BEATS; b++) begin
        if (rbeat_i.beat == beat_idx_t'(b)) begin
          work_q[b*DATA_W+:DATA_W] <= rbeat_i.data;
        end
      end
    end
    if (state_q == CHAIN_LOAD) begin
      work_q <= load_data_i;
      if (level_q != '0) begin
        work_q[63:0] <= load_data_i[0] + 64'd1;
      end
    end
  end

  // one tag op at most is out, and a tree initialization waits for its answer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_out_q <= 1'b0;
    end else if (tag_req_valid_o && tag_req_ready_i) begin
      tag_out_q <= 1'b1;
    end else if (tag_answer_valid_i && answer_op.chain && answer_op.slot == walk_idx_t'(SLOT)
                 && answer_op.generation == gen_q) begin
      tag_out_q <= 1'b0;
    end
  end

  assign fault_valid_o = discard_fault_q;
  always_comb begin
    fault_o = '0;
    fault_o.slot = slot_t'(KEY_IDS);
    fault_o.internal = 1'b1;
    fault_o.kind = FAULT_CHAIN_DISCARD;
    fault_o.line_addr = discard_addr_q;
  end

endmodule
