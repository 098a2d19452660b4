// Metadata engine counter walk

module cie_mde_walk
  import cie_pkg::*;
  import cie_mdc_pkg::*;
  import cie_mde_pkg::*;
#(
    parameter walk_idx_t SLOT = '0
) (
    input logic clk_i,
    input logic rst_ni,

    input addr_t ctr_base_i,
    input addr_t tree_base_i,
    input node_tag_t root_i[TREE_ARITY],
    input logic abort_i,
    input tree_gen_t generation_i,

    // start and end of this slot's walk
    input  logic                        start_i,
    input  page_idx_t                   start_page_i,
    output logic                        idle_o,
    output logic                        end_o,
    output logic                        fail_o,
    output page_idx_t                   page_o,
    output level_t                      level_o,
    output level_t                      reach_o,
    output logic                        span_valid_o,
    output level_t                      span_o,
    input  logic                        stale_i,
    input  logic      [CHAIN_SLOTS-1:0] stale_chains_i,
    input  logic                        installed_i,
    input  level_t                      installed_level_i,

    // metadata cache: the lookup and read ports when granted, and the fill port
    output logic               lookup_o,
    input  logic               lookup_grant_i,
    output meta_key_t          lookup_key_o,
    // no line is held, so the held flag of an answer is not read
    /* verilator lint_off UNUSEDSIGNAL */
    input  mdc_lookup_answer_t lookup_answer_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic               read_o,
    output mdc_read_t          read_req_o,
    input  logic               read_ready_i,
    input  mdc_read_answer_t   read_answer_i,
    output logic               fill_want_o,
    output logic               fill_wait_o,
    output logic               fill_installed_o,
    input  logic               fill_try_i,
    output logic               refused_o,
    input  logic               fill_refused_i,
    output logic               fill_valid_o,
    output mdc_fill_t          fill_o,
    input  logic               fill_ready_i,

    // eviction buffer: its probe answer, and room for the victim of a fill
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

    // metadata line fetches, by level, and the beats of this slot's fetches
    output logic       fetch_valid_o,
    output level_t     fetch_level_o,
    input  logic       fetch_ready_i,
    input  logic       rbeat_valid_i,
    input  level_t     rbeat_level_i,
    // the ID of a beat is read where it is routed
    /* verilator lint_off UNUSEDSIGNAL */
    input  mem_rbeat_t rbeat_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // tags of fetched lines
    output logic             mde_tag_req_valid_o,
    input  logic             tag_mde_req_ready_i,
    output meta_tag_req_t    mde_tag_req_o,
    input  logic             tag_mde_answer_valid_i,
    input  meta_tag_answer_t tag_mde_answer_i,

    // tree-derived keys asked for as each fetched line's version arrives
    output logic          key_req_valid_o,
    input  logic          key_req_ready_i,
    output meta_key_req_t key_req_o,

    // one fault per walk, held until taken
    output logic         fault_valid_o,
    output fault_event_t fault_o,
    input  logic         fault_take_i
);

  localparam int unsigned LEVELS = TOP_LEVEL + 1;
  localparam int unsigned BEAT_COUNT_W = $clog2(BEATS + 1);
  localparam int unsigned SLICES_PER_BEAT = DATA_W / SLICE_W;
  localparam int unsigned SUM_GROUPS = 8;
  localparam int unsigned GROUP_SUM_W = MINOR_W + 3;
  localparam int unsigned MINOR_SUM_W = MINOR_W + 6;

  typedef logic [LEVELS-1:0] level_vec_t;
  typedef logic [BEAT_COUNT_W-1:0] beat_count_t;

  function automatic level_t level_first(level_vec_t vector);
    level_t level = '0;
    for (int l = 0; l < LEVELS; l++) begin
      if (vector[l]) begin
        level = level_t'(l);
      end
    end
    return level;
  endfunction

  function automatic node_tag_t slot_tag(line_data_t data, slot_idx_t slot);
    logic [LINE_W-1:0] line;
    line = data;
    return line[SLOT_BASE+32'(slot)*NODE_TAG_W+:NODE_TAG_W];
  endfunction

  walk_state_e                    state_q;
  page_idx_t                      page_q;
  level_t                         level_q;
  logic                           top_root_q;
  mdc_line_t                      line_q;
  node_tag_t                      parent_tag_q;
  logic                           pristine_q;
  logic                           fail_q;
  logic                           fetching_q;
  logic                           stale_q;
  logic                           restart_q;
  logic         [CHAIN_SLOTS-1:0] wait_chains_q;
  logic                           restart;
  logic                           skip_q;
  logic                           unreserved_q;
  logic                           refused_q;
  logic                           installed;
  logic                           stale;
  level_t                         reach_q;
  logic                           span_valid_q;
  level_t                         span_q;
  logic                           held_wait;
  tree_gen_t                      generation_q;
  logic                           current;
  level_t                         fetch_level_q;
  evb_idx_t                       held_entry_q;

  // fetched lines and their tags, per level
  level_vec_t                     out_q;
  level_vec_t                     done_q;
  level_vec_t                     error_q;
  level_vec_t                     tag_sent_q;
  level_vec_t                     tag_done_q;
  level_vec_t                     no_key_q;
  level_vec_t                     installed_q;
  level_vec_t                     key_want_q;
  level_t                         key_level;
  logic                           key_take;
  beat_count_t                    beats_q        [    LEVELS];
  line_data_t                     data_q         [    LEVELS];
  node_tag_t                      tag_q          [    LEVELS];
  level_t                         rbeat_level;
  logic                           rbeat_meta;
  mde_tag_op_t                    answer_op;
  mde_tag_op_t                    tag_op;
  level_vec_t                     tag_candidates;
  level_t                         tag_level;
  logic                           tag_take;
  level_t                         answer_level;
  logic                           walk_answer;

  // sum of the minors of the fetched block, two stages
  logic         [GROUP_SUM_W-1:0] group_sum_q    [SUM_GROUPS];
  logic         [MINOR_SUM_W-1:0] minor_sum_q;
  logic         [            1:0] sum_age_q;
  logic         [     LINE_W-1:0] block_line;

  // verification of the current level
  logic                           verify_ready;
  logic                           verify_error;
  logic                           verify_no_key;
  logic                           verify_match;
  node_tag_t                      child_tag;
  logic                           settled;
  level_t                         slot_below;
  node_tag_t                      slot_below_tag;

  // fault
  logic                           fault_valid_q;
  fault_event_t                   fault_q;

  assign idle_o = state_q == WALK_IDLE;
  assign end_o = state_q == WALK_END;
  assign fail_o = fail_q;
  assign page_o = page_q;
  assign level_o = level_q;
  assign reach_o = reach_q;
  assign span_valid_o = span_valid_q;
  assign span_o = span_q;
  assign lookup_o = state_q == WALK_PROBE && !abort_i && !stale;
  assign evb_probe_slot_o = parent_slot(level_q - 1'b1, page_q);
  assign lookup_key_o = level_key(level_q, page_q);
  assign read_o = state_q == WALK_READ && !stale;
  assign read_req_o = '{line: line_q, key: level_key(level_q, page_q), slices: '1};

  // Fill a verified line, or a pristine one as zeros. Every fill waits for
  // room in the eviction buffer, reserves it, and may then evict a dirty line.
  assign fill_want_o = state_q == WALK_FILL && !stale && !installed;
  assign fill_valid_o = fill_want_o && (evb_room_i || (fill_try_i && !refused_q));
  assign evb_reserve_o = fill_valid_o && fill_ready_i && evb_room_i;
  assign fill_wait_o = state_q == WALK_FILL_WAIT && !skip_q;
  assign refused_o = refused_q;
  assign fill_done_o = fill_wait_o && fill_ready_i && !unreserved_q;
  assign fill_installed_o = fill_wait_o && fill_ready_i;
  assign fill_o = '{
          key: level_key(level_q, page_q),
          dirty: 1'b0,
          keep_dirty: !evb_room_i,
          data: pristine_q ? '0 : data_q[level_q]
      };

  // fetch every missing level, the highest first
  assign fetch_valid_o = fetching_q && !fail_q && !stale;
  assign fetch_level_o = fetch_level_q;

  assign rbeat_meta = rbeat_valid_i;
  assign rbeat_level = rbeat_level_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q   <= '0;
      done_q  <= '0;
      error_q <= '0;
      for (int unsigned l = 0; l < LEVELS; l++) begin
        beats_q[l] <= '0;
      end
    end else begin
      if (state_q inside {WALK_IDLE, WALK_RESTART}) begin
        done_q  <= '0;
        error_q <= '0;
      end
      if (fetch_valid_o && fetch_ready_i) begin
        out_q[fetch_level_q]   <= 1'b1;
        beats_q[fetch_level_q] <= '0;
      end
      if (rbeat_meta) begin
        beats_q[rbeat_level] <= beats_q[rbeat_level] + 1'b1;
        if (rbeat_i.error) begin
          error_q[rbeat_level] <= 1'b1;
        end
        if (beats_q[rbeat_level] == beat_count_t'(BEATS - 1)) begin
          out_q[rbeat_level]  <= 1'b0;
          done_q[rbeat_level] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rbeat_meta) begin
      for (int unsigned b = 0; b < BEATS; b++) begin
        if (rbeat_i.beat == beat_idx_t'(b)) begin
          data_q[rbeat_level][b*SLICES_PER_BEAT+:SLICES_PER_BEAT] <= rbeat_i.data;
        end
      end
    end
  end

  // The block tag needs the sum of its 64 minors, added in groups of eight
  // and then across the groups, so its request waits two cycles after the data.
  assign block_line = data_q[0];

  always_ff @(posedge clk_i) begin
    for (int unsigned g = 0; g < SUM_GROUPS; g++) begin
      logic [GROUP_SUM_W-1:0] group;
      group = '0;
      for (int unsigned m = 0; m < 8; m++) begin
        group = group + GROUP_SUM_W'(block_line[MINOR_BASE+(8*g+m)*MINOR_W+:MINOR_W]);
      end
      group_sum_q[g] <= group;
    end
    minor_sum_q <= MINOR_SUM_W'(group_sum_q[0]) + MINOR_SUM_W'(group_sum_q[1])
        + MINOR_SUM_W'(group_sum_q[2]) + MINOR_SUM_W'(group_sum_q[3])
        + MINOR_SUM_W'(group_sum_q[4]) + MINOR_SUM_W'(group_sum_q[5])
        + MINOR_SUM_W'(group_sum_q[6]) + MINOR_SUM_W'(group_sum_q[7]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_age_q <= '0;
    end else if (rbeat_meta && rbeat_level == '0) begin
      sum_age_q <= '0;
    end else if (sum_age_q != 2'd2) begin
      sum_age_q <= sum_age_q + 1'b1;
    end
  end

  // Ask for the key of a level once its first beat, holding the major or
  // version, has landed, so that the derivations of every missing level queue
  // together while the rest of the lines arrive.
  assign key_level = level_first(key_want_q);
  assign key_req_valid_o = |key_want_q;
  assign key_take = key_req_valid_o && key_req_ready_i;

  always_comb begin
    logic [SLICE_W-1:0] first_slice;
    first_slice = data_q[key_level][0];
    key_req_o = '{
        chain: 1'b0,
        kind: key_level == '0 ? META_BLOCK : META_NODE,
        object: (48'(key_level) << 40) | 48'(page_q >> (3 * 32'(key_level))),
        epoch: 64'(first_slice[63:7])
    };
    if (key_level == '0) begin
      key_req_o.object = 48'(page_q);
      key_req_o.epoch  = first_slice;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_want_q <= '0;
    end else begin
      if (key_take) begin
        key_want_q[key_level] <= 1'b0;
      end
      if (rbeat_meta && rbeat_i.beat == '0 && !rbeat_i.error && !fail_q) begin
        key_want_q[rbeat_level] <= 1'b1;
      end
      if (tag_take) begin
        key_want_q[tag_level] <= 1'b0;
      end
      if (fail_q || state_q inside {WALK_DRAIN, WALK_END, WALK_IDLE, WALK_RESTART}) begin
        key_want_q <= '0;
      end
    end
  end

  // Tag requests as lines arrive, the highest level first. None is sent once
  // the walk drains, because its answer would reach the next walk.
  always_comb begin
    for (int unsigned l = 0; l < LEVELS; l++) begin
      tag_candidates[l] = done_q[l] && !error_q[l] && !tag_sent_q[l] && !fail_q
          && !(state_q inside {WALK_DRAIN, WALK_END, WALK_IDLE, WALK_RESTART})          && (l != 0 || sum_age_q == 2'd2);
    end
  end

  assign tag_level = level_first(tag_candidates);
  assign mde_tag_req_valid_o = |tag_candidates;
  assign tag_take = mde_tag_req_valid_o && tag_mde_req_ready_i;

  assign tag_op = '{chain: 1'b0, generation: generation_q, slot: SLOT, level: tag_level};

  always_comb begin
    logic [LINE_W-1:0] line;
    line = data_q[tag_level];
    mde_tag_req_o = '{
        chain: 1'b0,
        op: tag_op,
        kind: tag_level == '0 ? META_BLOCK : META_NODE,
        object: '0,
        epoch: '0,
        nonce: '0,
        content: line
    };
    if (tag_level == '0) begin
      mde_tag_req_o.object = 48'(page_q);
      mde_tag_req_o.epoch  = line[MAJOR_W-1:0];
      mde_tag_req_o.nonce  = 16'(minor_sum_q);
    end else begin
      mde_tag_req_o.object = (48'(tag_level) << 40) | 48'(page_q >> (3 * 32'(tag_level)));
      mde_tag_req_o.epoch  = 64'(line[63:7]);
      mde_tag_req_o.nonce  = 16'(line[6:0]);
    end
  end

  // answers of this slot and generation only
  assign answer_op = mde_tag_op_t'(tag_mde_answer_i.op);
  assign answer_level = answer_op.level;
  assign walk_answer = tag_mde_answer_valid_i && !answer_op.chain && answer_op.slot == SLOT
      && answer_op.generation == generation_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_sent_q <= '0;
      tag_done_q <= '0;
      no_key_q   <= '0;
    end else begin
      if (state_q inside {WALK_IDLE, WALK_RESTART}) begin
        tag_sent_q <= '0;
        tag_done_q <= '0;
        no_key_q   <= '0;
      end
      if (tag_take) begin
        tag_sent_q[tag_level] <= 1'b1;
      end
      if (walk_answer) begin
        tag_done_q[answer_level] <= 1'b1;
        no_key_q[answer_level]   <= tag_mde_answer_i.no_key;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (walk_answer) begin
      tag_q[answer_level] <= tag_mde_answer_i.value;
    end
  end

  // verify the current level against its parent's slot
  assign verify_ready = done_q[level_q] && (error_q[level_q] || tag_done_q[level_q]);
  assign verify_error = error_q[level_q];
  assign verify_no_key = no_key_q[level_q];
  assign verify_match = tag_q[level_q] == parent_tag_q;
  assign child_tag = slot_tag(data_q[level_q], parent_slot(level_q - 1'b1, page_q));
  assign slot_below = top_root_q ? level_q : level_q - 1'b1;
  assign slot_below_tag = top_root_q ? parent_tag_q : slot_tag(
      read_answer_i.data, parent_slot(slot_below, page_q)
  );
  assign settled = out_q == '0 && tag_sent_q == (tag_done_q & tag_sent_q) && !fetching_q;

  // A line that another walk installs, or that a write-back chain takes, at
  // or below the highest level this walk has reached makes its lines stale.
  // It then installs nothing more and ends without a fault, and its waiters
  // look up again.
  assign current = generation_q == generation_i;
  assign stale = stale_q || stale_i || !current;

  // A walk made stale keeps its slot and its waiters. Once its fetches and
  // tag ops are answered it waits until the chains that covered its path
  // then have ended, then probes again from the counter block. Chains that
  // start meanwhile are not waited for, so that a busy subtree cannot hold
  // the walk off for ever.
  assign restart = state_q == WALK_RESTART && !abort_i && current
      && (wait_chains_q & stale_chains_i) == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_chains_q <= '0;
    end else if (state_q == WALK_DRAIN) begin
      wait_chains_q <= stale_chains_i;
    end else if (state_q == WALK_RESTART) begin
      wait_chains_q <= wait_chains_q & stale_chains_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_q <= 1'b0;
    end else if (state_q inside {WALK_IDLE, WALK_RESTART}) begin
      restart_q <= 1'b0;
    end else if (stale && current && !abort_i && !fail_q
                 && state_q inside {WALK_PROBE, WALK_ANSWER, WALK_READ, WALK_SLOT, WALK_VERIFY,
                                    WALK_FILL, WALK_FILL_WAIT}) begin
      restart_q <= 1'b1;
    end
  end

  // Another walk that installs a line of this path after it was fetched here
  // installed the same content, verified against the same slot, so the walk
  // skips that fill. Before the walk has chosen its levels it ends instead.
  assign installed = installed_q[level_q] || (installed_i && installed_level_i == level_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      installed_q <= '0;
    end else if (state_q inside {WALK_IDLE, WALK_RESTART}) begin
      installed_q <= '0;
    end else if (installed_i) begin
      installed_q[installed_level_i] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_q <= 1'b0;
      reach_q <= '0;
      generation_q <= '0;
    end else begin
      if (state_q == WALK_IDLE && start_i) begin
        stale_q <= 1'b0;
        reach_q <= '0;
        generation_q <= generation_i;
      end else if (restart) begin
        stale_q <= 1'b0;
        reach_q <= '0;
      end else if (state_q == WALK_HELD && held_wait) begin
        stale_q <= 1'b0;
      end else if (stale_i && state_q != WALK_HELD) begin
        stale_q <= 1'b1;
      end else if (installed_i && state_q inside {WALK_PROBE, WALK_ANSWER, WALK_READ, WALK_SLOT})
          begin
        stale_q <= 1'b1;
      end
      if (state_q == WALK_ANSWER && level_q >= reach_q && !evb_hit_i
          && lookup_answer_i.status == LOOKUP_MISS && level_q != level_t'(TOP_LEVEL)) begin
        reach_q <= level_q + 1'b1;
      end
    end
  end

  // Levels this walk will install: every level that missed both the cache
  // and the eviction buffer. A chain bringing in one of them is a conflict.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      span_valid_q <= 1'b0;
      span_q <= '0;
    end else if ((state_q == WALK_IDLE && start_i) || restart) begin
      span_valid_q <= 1'b0;
      span_q <= '0;
    end else if (state_q == WALK_ANSWER && !evb_hit_i && lookup_answer_i.status == LOOKUP_MISS
                 && (!span_valid_q || level_q > span_q)) begin
      span_valid_q <= 1'b1;
      span_q <= level_q;
    end
  end

  // A block in the buffer is waited on until it retires. A node entry that a
  // chain has not yet filled is waited on until it holds verified content.
  assign held_wait = !evb_valid_i[held_entry_q] || (level_q != '0 && evb_ready_i[held_entry_q]);

  // Walk: probe upward to the first cached level or the root. A zero slot
  // makes every level below pristine, created as zero lines without a fetch.
  // Otherwise every missing level is fetched at once and verified from the
  // top down.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= WALK_IDLE;
      page_q        <= '0;
      level_q       <= '0;
      top_root_q    <= 1'b0;
      line_q        <= '0;
      parent_tag_q  <= '0;
      pristine_q    <= 1'b0;
      fail_q        <= 1'b0;
      fetching_q    <= 1'b0;
      fetch_level_q <= '0;
      fault_valid_q <= 1'b0;
      fault_q       <= '0;
      held_entry_q  <= '0;
      skip_q        <= 1'b0;
      unreserved_q  <= 1'b0;
      refused_q     <= 1'b0;
    end else begin
      if (fault_valid_q && (fault_take_i || !current)) begin
        fault_valid_q <= 1'b0;
      end
      if (fetch_valid_o && fetch_ready_i) begin
        if (fetch_level_q == '0) begin
          fetching_q <= 1'b0;
        end else begin
          fetch_level_q <= fetch_level_q - 1'b1;
        end
      end
      unique case (state_q)
        WALK_IDLE: begin
          refused_q <= 1'b0;
          if (start_i) begin
            state_q    <= WALK_PROBE;
            page_q     <= start_page_i;
            level_q    <= '0;
            fail_q     <= 1'b0;
            pristine_q <= 1'b0;
          end
        end
        WALK_PROBE: begin
          if (abort_i) begin
            state_q <= WALK_DRAIN;
            fail_q  <= 1'b1;
          end else if (stale) begin
            state_q <= WALK_DRAIN;
          end else if (lookup_grant_i) begin
            state_q <= WALK_ANSWER;
          end
        end
        WALK_ANSWER: begin
          if (stale) begin
            state_q <= WALK_DRAIN;
          end else if (evb_hit_i) begin
            // a line held in the eviction buffer serves reads only
            if (level_q == '0 || !evb_entry_ready_i) begin
              state_q <= WALK_HELD;
              held_entry_q <= evb_entry_i;
            end else begin
              parent_tag_q <= evb_slot_tag_i;
              level_q <= level_q - 1'b1;
              top_root_q <= 1'b0;
              if (evb_slot_tag_i == '0) begin
                state_q    <= WALK_FILL;
                pristine_q <= 1'b1;
              end else begin
                state_q       <= WALK_VERIFY;
                fetching_q    <= 1'b1;
                fetch_level_q <= level_q - 1'b1;
              end
            end
          end else begin
            unique case (lookup_answer_i.status)
              LOOKUP_HIT: begin
                if (level_q == '0) begin
                  state_q <= WALK_DRAIN;
                end else begin
                  state_q <= WALK_READ;
                  line_q <= lookup_answer_i.line;
                  top_root_q <= 1'b0;
                end
              end
              LOOKUP_MISS: begin
                if (level_q != level_t'(TOP_LEVEL)) begin
                  state_q <= WALK_PROBE;
                  level_q <= level_q + 1'b1;
                end else begin
                  state_q      <= WALK_SLOT;
                  top_root_q   <= 1'b1;
                  parent_tag_q <= root_i[parent_slot(level_q, page_q)];
                end
              end
              default: state_q <= WALK_PROBE;
            endcase
          end
        end
        WALK_HELD: begin
          if (abort_i) begin
            state_q <= WALK_DRAIN;
            fail_q  <= 1'b1;
          end else if (held_wait) begin
            state_q <= WALK_PROBE;
          end
        end
        WALK_READ: begin
          if (stale) begin
            state_q <= WALK_DRAIN;
          end else if (read_ready_i) begin
            state_q <= WALK_SLOT;
          end
        end
        WALK_SLOT: begin
          // the slot of the first cached level, or of the root, for the level below
          if (stale) begin
            state_q <= WALK_DRAIN;
          end else if (!top_root_q && !read_answer_i.hit) begin
            state_q <= WALK_PROBE;
            level_q <= '0;
          end else begin
            parent_tag_q <= slot_below_tag;
            level_q <= slot_below;
            if (slot_below_tag == '0) begin
              state_q    <= WALK_FILL;
              pristine_q <= 1'b1;
            end else begin
              state_q       <= WALK_VERIFY;
              fetching_q    <= 1'b1;
              fetch_level_q <= slot_below;
            end
          end
        end
        WALK_VERIFY: begin
          if (stale) begin
            state_q <= WALK_DRAIN;
          end else if (verify_ready) begin
            if (verify_error || verify_no_key || !verify_match) begin
              state_q <= WALK_DRAIN;
              fail_q <= 1'b1;
              fault_valid_q <= 1'b1;
              fault_q <= '{
                  kind:
                  verify_error
                  ?
                  FAULT_META_FETCH
                  :
                  verify_no_key
                  ?
                  FAULT_KEY_WAIT
                  :
                  level_q
                  == '0 ?
                  FAULT_BLOCK_TAG
                  :
                  FAULT_NODE_TAG,
                  line_addr: meta_line_addr(ctr_base_i, tree_base_i, level_key(level_q, page_q)),
                  slot: slot_t'(KEY_IDS),
                  id: '0,
                  write: 1'b0,
                  internal: 1'b1
              };
            end else begin
              state_q <= WALK_FILL;
            end
          end
        end
        WALK_FILL: begin
          if (abort_i && !evb_room_i) begin
            state_q <= WALK_DRAIN;
            fail_q  <= 1'b1;
          end else if (stale) begin
            state_q <= WALK_DRAIN;
          end else if (installed) begin
            state_q <= WALK_FILL_WAIT;
            skip_q  <= 1'b1;
          end else if (fill_valid_o && fill_ready_i) begin
            state_q <= WALK_FILL_WAIT;
            skip_q <= 1'b0;
            unreserved_q <= !evb_room_i;
          end
        end
        WALK_FILL_WAIT: begin
          // A fill without room that would evict a dirty line is refused, and
          // the walk then waits for room. A dirty victim's chain runs before
          // the next fill and makes the walk stale if it takes a line of
          // this path.
          if (unreserved_q && fill_refused_i) begin
            state_q   <= WALK_FILL;
            refused_q <= 1'b1;
          end else if (fill_ready_i || skip_q) begin
            refused_q <= 1'b0;
            if (level_q == '0 || stale) begin
              state_q <= WALK_DRAIN;
            end else begin
              level_q <= level_q - 1'b1;
              if (pristine_q) begin
                state_q <= WALK_FILL;
              end else begin
                parent_tag_q <= child_tag;
                if (child_tag == '0) begin
                  state_q    <= WALK_FILL;
                  pristine_q <= 1'b1;
                end else begin
                  state_q <= WALK_VERIFY;
                end
              end
            end
          end
        end
        WALK_DRAIN: begin
          // wait for every fetch and tag answer of this walk, and its fault
          if (fetching_q) begin
            fetching_q <= 1'b0;
          end else if (settled && !fault_valid_q) begin
            state_q <= restart_q && current && !fail_q ? WALK_RESTART : WALK_END;
          end
        end
        WALK_RESTART: begin
          if (abort_i) begin
            state_q <= WALK_END;
            fail_q  <= 1'b1;
          end else if (!current) begin
            state_q <= WALK_END;
          end else if (restart) begin
            state_q <= WALK_PROBE;
            level_q <= '0;
            pristine_q <= 1'b0;
            refused_q <= 1'b0;
          end
        end
        WALK_END: state_q <= WALK_IDLE;
        default:  state_q <= WALK_IDLE;
      endcase
    end
  end

  assign fault_valid_o = fault_valid_q && current;
  assign fault_o = fault_q;

endmodule
