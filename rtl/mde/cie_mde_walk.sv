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
    output logic                        clear_o,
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

    // key-wait limit, and the pulse of a walk that gave up at it
    input  logic        stalled_i,
    input  wait_count_t wait_limit_i,
    input  logic        wait_log_i,
    output logic        wait_fail_o,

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
    output logic               blocked_o,
    input  logic               fill_blocked_i,
    input  logic               release_i,
    input  mdc_set_t           release_set_i,
    output logic               fill_valid_o,
    output mdc_fill_t          fill_o,
    input  logic               fill_ready_i,
    output logic               line_need_o,
    input  logic               line_ready_i,
    input  line_data_t         line_i,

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
    input  mem_rbeat_t rbeat_i,

    // tags of fetched lines
    output logic             mde_tag_req_valid_o,
    input  logic             tag_mde_req_ready_i,
    output meta_tag_req_t    mde_tag_req_o,
    output level_t           tag_level_o,
    input  logic             child_valid_i,
    input  level_t           child_level_i,
    input  node_tag_t        child_tag_i,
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

  typedef logic [LEVELS-1:0] level_vec_t;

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
  logic                           blocked_q;
  logic                           set_release;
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

  // key wait
  logic                           key_wait;
  logic                           hold_wait;
  wait_count_t                    wait_count_q;
  logic                           wait_over_q;
  logic                           wait_expired;
  logic                           wait_fail_q;
  logic                           gave_up_q;
  logic                           drain_give_up;

  level_vec_t                     installed_q;

  // verification of the current level
  logic                           verify_ready;
  logic                           verify_error;
  logic                           verify_no_key;
  logic                           verify_match;
  node_tag_t                      level_tag;
  node_tag_t                      child_tag;
  logic                           levels_settled;
  logic                           settled;
  level_t                         slot_below;
  node_tag_t                      slot_below_tag;

  // fault
  logic                           fault_valid_q;
  fault_event_t                   fault_q;

  // key-wait fault of a level
  function automatic fault_event_t wait_fault(level_t level);
    fault_event_t fault;
    fault = '0;
    fault.kind = FAULT_KEY_WAIT;
    fault.line_addr = meta_line_addr(ctr_base_i, tree_base_i, level_key(level, page_q));
    fault.slot = slot_t'(KEY_IDS);
    fault.internal = 1'b1;
    return fault;
  endfunction

  assign idle_o = state_q == WALK_IDLE;
  assign clear_o = state_q inside {WALK_IDLE, WALK_RESTART};
  assign end_o = state_q == WALK_END;
  assign fail_o = fail_q && !gave_up_q;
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
  // A verified line is read out of the line store first.
  assign fill_want_o = state_q == WALK_FILL && !stale && !installed;
  assign line_need_o = !pristine_q;
  assign fill_valid_o = fill_want_o && !blocked_q && (pristine_q || line_ready_i)
      && (evb_room_i || (fill_try_i && !refused_q));
  assign evb_reserve_o = fill_valid_o && fill_ready_i && evb_room_i;
  assign fill_wait_o = state_q == WALK_FILL_WAIT && !skip_q;
  assign refused_o = refused_q;
  assign blocked_o = blocked_q;
  assign fill_done_o = fill_wait_o && (fill_ready_i || fill_blocked_i) && !unreserved_q;
  assign fill_installed_o = fill_wait_o && fill_ready_i;
  assign fill_o = '{
          key: level_key(level_q, page_q),
          dirty: 1'b0,
          keep_dirty: !evb_room_i,
          data: pristine_q ? '0 : line_i
      };

  // fetch every missing level, the highest first
  assign fetch_valid_o = fetching_q && !fail_q && !stale;
  assign fetch_level_o = fetch_level_q;

  // fetched levels, their keys and tags
  cie_mde_walk_levels #(
      .SLOT(SLOT)
  ) u_levels (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .page_i            (page_q),
      .generation_i      (generation_q),
      .level_i           (level_q),
      .clear_i           (clear_o),
      .quiet_i           (state_q inside {WALK_DRAIN, WALK_END, WALK_IDLE, WALK_RESTART}),
      .fail_i            (fail_q),
      .fetch_take_i      (fetch_valid_o && fetch_ready_i),
      .fetch_level_i     (fetch_level_q),
      .rbeat_valid_i     (rbeat_valid_i),
      .rbeat_level_i     (rbeat_level_i),
      .rbeat_i           (rbeat_i),
      .key_req_valid_o   (key_req_valid_o),
      .key_req_ready_i   (key_req_ready_i),
      .key_req_o         (key_req_o),
      .tag_req_valid_o   (mde_tag_req_valid_o),
      .tag_req_ready_i   (tag_mde_req_ready_i),
      .tag_req_o         (mde_tag_req_o),
      .tag_level_o       (tag_level_o),
      .tag_answer_valid_i(tag_mde_answer_valid_i),
      .tag_answer_i      (tag_mde_answer_i),
      .child_valid_i     (child_valid_i),
      .child_level_i     (child_level_i),
      .child_tag_i       (child_tag_i),
      .ready_o           (verify_ready),
      .error_o           (verify_error),
      .no_key_o          (verify_no_key),
      .tag_o             (level_tag),
      .child_tag_o       (child_tag),
      .settled_o         (levels_settled),
      .key_wait_o        (key_wait)
  );

  // verify the current level against its parent's slot
  assign verify_match = level_tag == parent_tag_q;
  assign slot_below = top_root_q ? level_q : level_q - 1'b1;
  assign slot_below_tag = top_root_q ? parent_tag_q : slot_tag(
      read_answer_i.data, parent_slot(slot_below, page_q)
  );
  assign settled = levels_settled && !fetching_q;

  // A line that another walk installs, or that a write-back chain takes, at
  // or below the highest level this walk has reached makes its lines stale.
  // It then installs nothing more and ends without a fault, and its waiters
  // look up again.
  assign current = generation_q == generation_i;
  assign stale = stale_q || stale_i || !current;

  // The walk also waits for keys when it is held by a buffer entry, by the
  // chains on its path, by a full buffer or by a set whose every way is held,
  // because those chains can be waiting for their own tree keys.
  assign hold_wait = (state_q == WALK_HELD && !held_wait)
      || (state_q == WALK_RESTART && current && !restart)
      || (fill_want_o && refused_q && !evb_room_i)
      || (fill_want_o && blocked_q);

  // Wait after a fill into a held set until a line of that set is released.
  // A release in the cycle of the refusal may already have freed a way.
  assign set_release = release_i && release_set_i == lookup_key_o.index[MDC_SET_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blocked_q <= 1'b0;
    end else if (set_release) begin
      blocked_q <= 1'b0;
    end else if (fill_wait_o && fill_blocked_i) begin
      blocked_q <= 1'b1;
    end else if (state_q != WALK_FILL) begin
      blocked_q <= 1'b0;
    end
  end

  // Count the stopped cycles of the walk's key waits from its start, through
  // restarts, for the requests that wait on it. The compare is registered.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_count_q <= '0;
      wait_over_q  <= 1'b0;
    end else begin
      if (state_q == WALK_IDLE) begin
        wait_count_q <= '0;
      end else if ((key_wait || hold_wait) && stalled_i && wait_count_q != '1) begin
        wait_count_q <= wait_count_q + 1'b1;
      end
      wait_over_q <= state_q != WALK_IDLE && wait_count_q > wait_limit_i;
    end
  end

  // A level answered no_key after the count passed the limit had its cache
  // waiter time out, so it gives up as well.
  assign wait_expired = wait_over_q && (key_wait || verify_no_key || hold_wait);

  // a stale walk gives up while it drains, rather than after its restart
  assign drain_give_up = state_q == WALK_DRAIN && restart_q && wait_over_q && key_wait && current
      && !fail_q;
  assign wait_fail_o = wait_fail_q;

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
      wait_fail_q   <= 1'b0;
      gave_up_q     <= 1'b0;
    end else begin
      wait_fail_q <= 1'b0;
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
            gave_up_q  <= 1'b0;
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
          end else if (wait_expired) begin
            state_q <= WALK_DRAIN;
            fail_q <= 1'b1;
            gave_up_q <= 1'b1;
            wait_fail_q <= 1'b1;
            fault_valid_q <= wait_log_i;
            fault_q <= wait_fault(level_q);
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
          end else if (wait_expired) begin
            state_q <= WALK_DRAIN;
            fail_q <= 1'b1;
            gave_up_q <= 1'b1;
            wait_fail_q <= 1'b1;
            fault_valid_q <= wait_log_i;
            fault_q <= wait_fault(level_q);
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
          end else if (wait_expired) begin
            // the line in hand is verified, so the fault names the next one down
            state_q <= WALK_DRAIN;
            fail_q <= 1'b1;
            gave_up_q <= 1'b1;
            wait_fail_q <= 1'b1;
            fault_valid_q <= wait_log_i;
            fault_q <= wait_fault(level_q == '0 ? level_q : level_q - 1'b1);
          end
        end
        WALK_FILL_WAIT: begin
          // A fill without room that would evict a dirty line is refused, and
          // the walk then waits for room. While derivation is stopped, a fill
          // into a held set is refused with or without room, and the walk
          // waits for a release in that set. A dirty victim's chain runs
          // before the next fill and makes the walk stale if it takes a line
          // of this path.
          if (fill_wait_o && fill_blocked_i) begin
            state_q <= WALK_FILL;
          end else if (unreserved_q && fill_refused_i) begin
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
          if (drain_give_up) begin
            fail_q <= 1'b1;
            gave_up_q <= 1'b1;
            wait_fail_q <= 1'b1;
            fault_valid_q <= wait_log_i;
            fault_q <= wait_fault(level_q);
          end
          if (fetching_q) begin
            fetching_q <= 1'b0;
          end else if (settled && !fault_valid_q && !drain_give_up) begin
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
          end else if (wait_expired) begin
            // nothing is in flight after the drain, so the walk ends at once
            state_q <= WALK_DRAIN;
            fail_q <= 1'b1;
            gave_up_q <= 1'b1;
            wait_fail_q <= 1'b1;
            fault_valid_q <= wait_log_i;
            fault_q <= wait_fault('0);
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
