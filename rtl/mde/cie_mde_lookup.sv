// Counter lookup and increment path

module cie_mde_lookup
  import cie_pkg::*;
  import cie_mdc_pkg::*;
  import cie_mde_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic open_i,
    input logic busy_i,

    // tracker counter interface
    input  logic             trk_mde_lookup_valid_i,
    output logic             mde_trk_lookup_ready_o,
    input  ctr_lookup_t      trk_mde_lookup_i,
    output logic             mde_trk_answer_valid_o,
    output ctr_answer_t      mde_trk_answer_o,
    input  logic             trk_mde_incr_valid_i,
    output logic             mde_trk_incr_ready_o,
    input  ctr_incr_t        trk_mde_incr_i,
    output logic             mde_trk_incr_answer_valid_o,
    output ctr_incr_answer_t mde_trk_incr_answer_o,

    // metadata cache lookup, read and update, shared with the engine
    input  logic               port_lookup_i,
    output logic               lookup_valid_o,
    output mdc_lookup_t        lookup_o,
    // the held flag of an answer is not used, because no line is held
    /* verilator lint_off UNUSEDSIGNAL */
    input  mdc_lookup_answer_t lookup_answer_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic               port_read_i,
    output logic               read_valid_o,
    output mdc_read_t          read_o,
    input  logic               read_ready_i,
    input  mdc_read_answer_t   read_answer_i,
    input  logic               update_free_i,
    output logic               update_valid_o,
    output mdc_update_t        update_o,
    input  mdc_update_answer_t update_answer_i,

    // walk slots
    output logic                            walk_start_o,
    output page_idx_t                       miss_page_o,
    input  logic                            walk_free_i,
    input  walk_idx_t                       walk_free_slot_i,
    input  logic                            walk_match_i,
    input  walk_idx_t                       walk_match_slot_i,
    input  logic      [(1<<WALK_IDX_W)-1:0] walk_end_i,
    input  logic      [(1<<WALK_IDX_W)-1:0] walk_fail_i,
    input  logic      [(1<<WALK_IDX_W)-1:0] walk_wait_fail_i,
    input  logic                            chain_done_i,
    output logic                            replay_waiting_o,

    // eviction buffer probe of the counter block
    output logic      probe_o,
    output meta_key_t probe_key_o,
    output line_idx_t probe_line_o,
    input  logic      evb_hit_i,
    input  major_t    evb_major_i,
    input  minor_t    evb_minor_i,
    input  logic      evb_open_i,

    // increment answered by an eviction buffer entry
    input logic               entry_incr_hit_i,
    input mdc_update_answer_t entry_incr_answer_i,

    // tag line lookup and fetch
    output logic           tag_lookup_valid_o,
    output tag_lookup_t    tag_lookup_o,
    input  logic           tag_lookup_ready_i,
    input  tag_answer_t    tag_answer_i,
    input  logic           tag_fill_take_i,
    input  tag_fetch_idx_t tag_fill_slot_i,
    input  logic           tag_fill_error_i,
    output logic           tag_fetch_o,
    output tag_key_t       tag_fetch_key_o,

    output logic waits_empty_o,
    output logic quiet_o,
    output logic count_hit_o,
    output logic count_miss_o
);

  typedef logic [TRACKERS-1:0] trk_vec_t;

  localparam int unsigned RECENT_PAGES = 32;
  typedef logic [$clog2(RECENT_PAGES)-1:0] recent_slot_t;

  function automatic trk_idx_t trk_first(trk_vec_t vector);
    trk_idx_t index = '0;
    for (int t = TRACKERS - 1; t >= 0; t--) begin
      if (vector[t]) begin
        index = trk_idx_t'(t);
      end
    end
    return index;
  endfunction

  // first set bit at or after start, wrapping
  function automatic trk_idx_t trk_next(trk_vec_t vector, trk_idx_t start);
    trk_vec_t upper;
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      upper[t] = vector[t] && trk_idx_t'(t) >= start;
    end
    return |upper ? trk_first(upper) : trk_first(vector);
  endfunction

  function automatic logic [LINE_BIT_W-1:0] minor_offset(line_idx_t line);
    return LINE_BIT_W'(MINOR_BASE) + LINE_BIT_W'(line) * LINE_BIT_W'(MINOR_W);
  endfunction

  // slices that hold a field of the given width at a bit offset
  function automatic slice_vec_t field_slices(logic [LINE_BIT_W-1:0] offset, int unsigned width);
    slice_vec_t slices = '0;
    slices[offset[LINE_BIT_W-1:6]] = 1'b1;
    if (32'(offset[5:0]) + width > SLICE_W) begin
      slices[offset[LINE_BIT_W-1:6]+1'b1] = 1'b1;
    end
    return slices;
  endfunction

  function automatic field_t field_extract(line_data_t data, logic [LINE_BIT_W-1:0] offset);
    logic [2*SLICE_W-1:0] window;
    window = {data[offset[LINE_BIT_W-1:6]+1'b1], data[offset[LINE_BIT_W-1:6]]};
    return field_t'(window >> offset[5:0]);
  endfunction

  // lookups waiting off the pipeline
  wait_state_e                               wait_state_q      [            TRACKERS];
  wait_entry_t                               wait_entry_q      [            TRACKERS];
  logic                                      wait_joined_q     [            TRACKERS];
  walk_idx_t                                 wait_slot_q       [            TRACKERS];
  trk_vec_t                                  replay_ready;
  trk_idx_t                                  replay_idx;
  trk_vec_t                                  first_q;
  trk_idx_t                                  replay_turn_q;
  trk_vec_t                                  walk_waiting;
  logic                                      replay_take;
  logic                                      new_turn_q;
  logic                                      waits_empty;

  // pipeline
  logic                                      lookup_take;
  logic                                      p0_valid;
  pipe_req_t                                 p0_req;
  logic                                      p1_valid_q;
  pipe_req_t                                 p1_req_q;
  logic                                      p1_skip;
  logic                                      p1_read;
  logic                                      p1_miss;
  logic                                      p1_buffer;
  logic                                      p1_walk_start;
  logic                                      p1_wait;
  wait_state_e                               p1_wait_state;
  logic                                      walk_any_end;
  logic               [ (1<<WALK_IDX_W)-1:0] walk_wake;
  logic                                      walk_match_end;
  logic                                      p2_valid_q;
  pipe_req_t                                 p2_req_q;
  logic                                      p2_skip_q;
  mdc_line_t                                 p2_line_q;
  major_t                                    p2_buffer_major_q;
  minor_t                                    p2_buffer_minor_q;
  major_t                                    p2_major;
  minor_t                                    p2_minor;
  logic                                      p2_retry;
  logic                                      p3_valid_q;
  pipe_req_t                                 p3_req_q;
  logic                                      p3_skip_q;
  mdc_line_t                                 p3_line_q;
  major_t                                    p3_major_q;
  minor_t                                    p3_minor_q;
  logic                                      p3_need_tag;
  logic                                      p3_retry;
  logic                                      p4_valid_q;
  pipe_req_t                                 p4_req_q;
  logic                                      p4_skip_q;
  logic                                      p4_tag_q;
  mdc_line_t                                 p4_line_q;
  major_t                                    p4_major_q;
  minor_t                                    p4_minor_q;
  logic                                      p4_answer;
  logic                                      p4_wait;
  wait_state_e                               p4_wait_state;
  logic                                      p4_fetch;
  ctr_answer_t                               answer;
  ctr_answer_t                               answer_q;
  logic                                      answer_valid_q;
  mdc_line_t                                 handle_q          [            TRACKERS];

  // increments
  logic                                      incr_take;
  logic                                      incr_update;
  logic               [CTR_INCR_LATENCY-1:0] incr_valid_q;
  logic               [CTR_INCR_LATENCY-1:0] incr_issued_q;
  trk_idx_t                                  incr_idx_q        [    CTR_INCR_LATENCY];
  logic               [    RECENT_PAGES-1:0] recent_valid_q;
  page_idx_t                                 recent_page_q     [        RECENT_PAGES];
  mdc_line_t                                 recent_line_q     [        RECENT_PAGES];
  recent_slot_t                              incr_slot;
  recent_slot_t                              answer_slot;
  mdc_line_t                                 incr_line;
  logic               [CTR_INCR_LATENCY-1:1] entry_hit_q;
  mdc_update_answer_t                        entry_answer_q    [CTR_INCR_LATENCY-1:1];
  mdc_update_answer_t                        incr_answer;

  // replay waiting lookups ahead of new ones
  always_comb begin
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      replay_ready[t] = wait_state_q[t] inside {WAIT_RETRY, WAIT_FAULT, WAIT_KEY}
          || (!open_i && wait_state_q[t] != WAIT_NONE);
      walk_waiting[t] = wait_entry_q[t].missed && (wait_state_q[t] == WAIT_RETRY
          || (wait_state_q[t] == WAIT_WALK && !wait_joined_q[t]));
    end
  end

  // The waiters of the page a walk has just installed replay first, and no
  // walk starts before they have, so that a walk of another page in the same
  // set cannot evict the block before it is used. The others replay from the
  // entry after the last one that started a walk, so walks go round the
  // waiting entries in turn.
  assign replay_idx = |(replay_ready & first_q) ? trk_first(
      replay_ready & first_q
  ) : trk_next(
      replay_ready, replay_turn_q
  );

  // After a replay the next cycle goes to a new lookup if one is offered, so
  // that lookups spinning on a busy_i tag line do not hold new ones off.
  assign replay_take = |replay_ready && !port_lookup_i && !(new_turn_q && trk_mde_lookup_valid_i);
  assign mde_trk_lookup_ready_o = rst_ni && !port_lookup_i && (!(|replay_ready) || new_turn_q);
  assign replay_waiting_o = |replay_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      new_turn_q <= 1'b0;
      replay_turn_q <= '0;
    end else begin
      new_turn_q <= replay_take;
      if (p1_walk_start) begin
        replay_turn_q <= p1_req_q.idx + 1'b1;
      end
    end
  end
  assign lookup_take = trk_mde_lookup_valid_i && mde_trk_lookup_ready_o;
  assign p0_valid = replay_take || lookup_take;

  always_comb begin
    if (replay_take) begin
      p0_req = '{
          idx: replay_idx,
          page: wait_entry_q[replay_idx].page,
          line: wait_entry_q[replay_idx].line,
          write: wait_entry_q[replay_idx].write,
          missed: wait_entry_q[replay_idx].missed,
          fault: wait_state_q[replay_idx] inside {WAIT_FAULT, WAIT_KEY},
          key_wait: wait_state_q[replay_idx] == WAIT_KEY,
          from_buffer: 1'b0
      };
    end else begin
      p0_req = '{
          idx: trk_mde_lookup_i.idx,
          page: trk_mde_lookup_i.page,
          line: trk_mde_lookup_i.line,
          write: trk_mde_lookup_i.write,
          missed: 1'b0,
          fault: 1'b0,
          key_wait: 1'b0,
          from_buffer: 1'b0
      };
    end
  end

  // P0: look up the counter block, a walk or chain level, or a commit's block
  assign lookup_valid_o = p0_valid;
  assign lookup_o = '{key: level_key('0, p0_req.page), hold: 1'b0, keep: p0_req.write};
  assign probe_o = p0_valid;
  assign probe_key_o = level_key('0, p0_req.page);
  assign probe_line_o = p0_req.line;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_valid_q <= 1'b0;
      p2_valid_q <= 1'b0;
      p3_valid_q <= 1'b0;
      p4_valid_q <= 1'b0;
    end else begin
      p1_valid_q <= p0_valid;
      p2_valid_q <= p1_valid_q && !p1_wait;
      p3_valid_q <= p2_valid_q && !p2_retry;
      p4_valid_q <= p3_valid_q && !p3_retry;
    end
  end

  // P1: read the major and the minor of a hit, or start or join a walk
  assign p1_skip = p1_req_q.fault || !open_i;
  assign p1_read = p1_valid_q && !p1_skip && lookup_answer_i.status == LOOKUP_HIT && !port_read_i;
  assign p1_miss = p1_valid_q && !p1_skip && lookup_answer_i.status == LOOKUP_MISS;

  // A read whose block waits in the eviction buffer is answered from the
  // entry, and so is a write while the entry still takes increments. A write
  // to a loaded or sealed block walks, and its walk waits for the retire.
  assign p1_buffer = p1_miss && evb_hit_i && (!p1_req_q.write || evb_open_i);
  // A miss joins the walk of its page, or starts one in a free slot. A new
  // miss starts no walk while earlier misses wait for a slot, and none starts
  // during a tree initialization.
  assign walk_any_end = |walk_end_i;
  assign walk_match_end = walk_end_i[walk_match_slot_i];
  assign p1_walk_start = p1_miss && !p1_buffer && !walk_match_i && walk_free_i && !busy_i
      && !(|first_q) && (p1_req_q.missed || !(|walk_waiting));

  always_comb begin
    p1_wait = 1'b0;
    p1_wait_state = WAIT_RETRY;
    if (p1_valid_q && !p1_skip) begin
      if (lookup_answer_i.status == LOOKUP_HIT) begin
        p1_wait = !(p1_read && read_ready_i);
      end else if (lookup_answer_i.status == LOOKUP_MISS) begin
        p1_wait = !p1_buffer;
        if (p1_walk_start || (walk_match_i && !walk_match_end)) begin
          p1_wait_state = WAIT_WALK;
        end else if (!walk_match_i && !walk_free_i && !walk_any_end && !chain_done_i) begin
          p1_wait_state = WAIT_WALK;
        end
      end else begin
        p1_wait = 1'b1;
      end
    end
  end

  assign read_valid_o = p1_read;
  assign read_o = '{
          line: lookup_answer_i.line,
          key: level_key('0, p1_req_q.page),
          slices: field_slices(minor_offset(p1_req_q.line), MINOR_W) | slice_vec_t'(1)
      };
  assign walk_start_o = p1_walk_start;
  assign miss_page_o = p1_req_q.page;

  always_ff @(posedge clk_i) begin
    if (p0_valid) begin
      p1_req_q <= p0_req;
    end
    if (p1_valid_q) begin
      p2_req_q <= p1_req_q;
      p2_req_q.from_buffer <= p1_buffer;
      p2_skip_q <= p1_skip;
      p2_line_q <= lookup_answer_i.line;
      p2_buffer_major_q <= evb_major_i;
      p2_buffer_minor_q <= evb_minor_i;
    end
  end

  // P2: take the major and the minor from the read
  assign p2_retry = p2_valid_q && !p2_skip_q && !p2_req_q.from_buffer && !read_answer_i.hit;
  assign p2_major = p2_req_q.from_buffer ? p2_buffer_major_q : read_answer_i.data[0];
  assign p2_minor = p2_req_q.from_buffer ? p2_buffer_minor_q : minor_t'(field_extract(
      read_answer_i.data, minor_offset(p2_req_q.line)
  ));

  always_ff @(posedge clk_i) begin
    if (p2_valid_q) begin
      p3_req_q   <= p2_req_q;
      p3_skip_q  <= p2_skip_q;
      p3_line_q  <= p2_line_q;
      p3_major_q <= p2_major;
      p3_minor_q <= p2_minor;
    end
  end

  // P3: a read of a written line looks up its tag
  assign p3_need_tag = p3_valid_q && !p3_skip_q && open_i && !p3_req_q.write
      && (p3_major_q != '0 || p3_minor_q != '0);
  assign tag_lookup_valid_o = p3_need_tag;
  assign tag_lookup_o = '{page: p3_req_q.page, line: p3_req_q.line};
  assign p3_retry = p3_need_tag && !tag_lookup_ready_i;

  always_ff @(posedge clk_i) begin
    if (p3_valid_q) begin
      p4_req_q   <= p3_req_q;
      p4_skip_q  <= p3_skip_q;
      p4_tag_q   <= p3_need_tag;
      p4_line_q  <= p3_line_q;
      p4_major_q <= p3_major_q;
      p4_minor_q <= p3_minor_q;
    end
  end

  // P4: answer, or wait for the tag line
  always_comb begin
    p4_answer = p4_valid_q;
    p4_wait = 1'b0;
    p4_wait_state = WAIT_RETRY;
    p4_fetch = p4_valid_q && p4_tag_q && tag_answer_i.status == TAG_MISS;
    if (p4_valid_q && p4_tag_q && open_i && tag_answer_i.status != TAG_HIT) begin
      p4_answer = 1'b0;
      p4_wait   = 1'b1;
      // A fill of the slot taken now has already woken its waiters.
      if (tag_answer_i.status inside {TAG_MISS, TAG_PENDING}
          && !(tag_fill_take_i && tag_fill_slot_i == tag_answer_i.slot)) begin
        p4_wait_state = WAIT_TAG;
      end
    end
  end

  always_comb begin
    answer = '{
        idx: p4_req_q.idx,
        status: CTR_OK,
        major: p4_major_q,
        minor: p4_minor_q,
        tag: tag_answer_i.tag
    };
    if (!open_i || (p4_skip_q && !p4_req_q.fault)) begin
      answer.status = CTR_UNAVAILABLE;
    end else if (p4_req_q.fault) begin
      answer.status = p4_req_q.key_wait ? CTR_KEY_WAIT : CTR_FAULT;
    end
    if (!p4_tag_q || answer.status != CTR_OK) begin
      answer.tag = '0;
    end
    if (answer.status != CTR_OK) begin
      answer.major = '0;
      answer.minor = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      answer_valid_q <= 1'b0;
    end else begin
      answer_valid_q <= p4_answer;
    end
  end

  always_ff @(posedge clk_i) begin
    if (p4_answer) begin
      answer_q <= answer;
    end
    if (p4_answer && answer.status == CTR_OK && !p4_req_q.from_buffer) begin
      handle_q[p4_req_q.idx] <= p4_line_q;
      recent_page_q[answer_slot] <= p4_req_q.page;
      recent_line_q[answer_slot] <= p4_line_q;
    end
  end

  // keep the block handle of the last answered page per slot
  assign answer_slot = recent_slot_t'(p4_req_q.page);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recent_valid_q <= '0;
    end else if (p4_answer && answer.status == CTR_OK && !p4_req_q.from_buffer) begin
      recent_valid_q[answer_slot] <= 1'b1;
    end
  end

  assign mde_trk_answer_valid_o = answer_valid_q;
  assign mde_trk_answer_o = answer_q;

  // A walk that gives up at the key-wait limit answers its waiters at once,
  // each with its own key-wait fault, and then drains the tag ops it still has
  // in the tagger. Lookups that join it later look up again at its end.
  assign walk_wake = walk_end_i | walk_wait_fail_i;

  // waiting lookups: wake, replay and park
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= '0;
    end else begin
      for (int unsigned t = 0; t < TRACKERS; t++) begin
        if (wait_state_q[t] == WAIT_WALK && wait_joined_q[t] && walk_wake[wait_slot_q[t]]) begin
          first_q[t] <= 1'b1;
        end
      end
      if (replay_take) begin
        first_q[replay_idx] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned t = 0; t < TRACKERS; t++) begin
        wait_state_q[t] <= WAIT_NONE;
      end
    end else begin
      for (int unsigned t = 0; t < TRACKERS; t++) begin
        // wake the waiters of an ended walk, and those waiting for a slot
        if (wait_state_q[t] == WAIT_WALK && wait_joined_q[t] && walk_wait_fail_i[wait_slot_q[t]]) begin
          wait_state_q[t] <= WAIT_KEY;
        end else if (wait_state_q[t] == WAIT_WALK && wait_joined_q[t] && walk_end_i[wait_slot_q[t]])
            begin
          wait_state_q[t] <= walk_fail_i[wait_slot_q[t]] ? WAIT_FAULT : WAIT_RETRY;
        end
        if (wait_state_q[t] == WAIT_WALK && !wait_joined_q[t] && (walk_any_end || chain_done_i)) begin
          wait_state_q[t] <= WAIT_RETRY;
        end
        if (tag_fill_take_i && wait_state_q[t] == WAIT_TAG
            && wait_entry_q[t].slot == tag_fill_slot_i) begin
          wait_state_q[t] <= tag_fill_error_i ? WAIT_FAULT : WAIT_RETRY;
        end
      end
      if (replay_take) begin
        wait_state_q[replay_idx] <= WAIT_NONE;
      end
      if (p1_valid_q && p1_wait) begin
        wait_state_q[p1_req_q.idx] <= p1_wait_state;
      end
      if (p2_retry) begin
        wait_state_q[p2_req_q.idx] <= WAIT_RETRY;
      end
      if (p3_retry) begin
        wait_state_q[p3_req_q.idx] <= WAIT_RETRY;
      end
      if (p4_wait) begin
        wait_state_q[p4_req_q.idx] <= p4_wait_state;
      end
    end
  end

  // slot joined by a waiting miss
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned t = 0; t < TRACKERS; t++) begin
        wait_joined_q[t] <= 1'b0;
        wait_slot_q[t]   <= '0;
      end
    end else if (p1_valid_q && p1_wait) begin
      wait_joined_q[p1_req_q.idx] <= p1_walk_start || walk_match_i;
      wait_slot_q[p1_req_q.idx]   <= p1_walk_start ? walk_free_slot_i : walk_match_slot_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (p1_valid_q && p1_wait) begin
      wait_entry_q[p1_req_q.idx] <= '{
          page: p1_req_q.page,
          line: p1_req_q.line,
          write: p1_req_q.write,
          missed: p1_req_q.missed || p1_miss,
          slot: '0
      };
    end
    if (p2_retry) begin
      wait_entry_q[p2_req_q.idx] <= '{
          page: p2_req_q.page,
          line: p2_req_q.line,
          write: p2_req_q.write,
          missed: p2_req_q.missed,
          slot: '0
      };
    end
    if (p3_retry) begin
      wait_entry_q[p3_req_q.idx] <= '{
          page: p3_req_q.page,
          line: p3_req_q.line,
          write: p3_req_q.write,
          missed: p3_req_q.missed,
          slot: '0
      };
    end
    if (p4_wait) begin
      wait_entry_q[p4_req_q.idx] <= '{
          page: p4_req_q.page,
          line: p4_req_q.line,
          write: p4_req_q.write,
          missed: p4_req_q.missed,
          slot: tag_answer_i.slot
      };
    end
  end

  // Increment: the handle of the page's last answer names the line, or the
  // handle of the entry's own last answer when another page has taken that
  // slot since. A whole-line write increments without a lookup of its own,
  // and the cache checks the key and the major before it writes.
  assign incr_slot = recent_slot_t'(trk_mde_incr_i.page);
  assign incr_line = (recent_valid_q[incr_slot] && (recent_page_q[incr_slot] == trk_mde_incr_i.page))
      ? recent_line_q[incr_slot] : handle_q[trk_mde_incr_i.idx];
  assign mde_trk_incr_ready_o = rst_ni && (!open_i || update_free_i);
  assign incr_take = trk_mde_incr_valid_i && mde_trk_incr_ready_o;
  assign incr_update = incr_take && open_i;
  assign update_valid_o = incr_update;
  assign update_o = '{
          line: incr_line,
          key: level_key('0, trk_mde_incr_i.page),
          op: FIELD_INCREMENT,
          offset: minor_offset(trk_mde_incr_i.line),
          width_m1: FIELD_WIDTH_W'(MINOR_W - 1),
          value: trk_mde_incr_i.major,
          check_major: 1'b1
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      incr_valid_q  <= '0;
      incr_issued_q <= '0;
    end else begin
      incr_valid_q  <= {incr_valid_q[CTR_INCR_LATENCY-2:0], incr_take};
      incr_issued_q <= {incr_issued_q[CTR_INCR_LATENCY-2:0], incr_update};
    end
  end

  always_ff @(posedge clk_i) begin
    if (incr_take) begin
      incr_idx_q[0] <= trk_mde_incr_i.idx;
    end
    for (int unsigned s = 1; s < CTR_INCR_LATENCY; s++) begin
      if (incr_valid_q[s-1]) begin
        incr_idx_q[s] <= incr_idx_q[s-1];
      end
    end
  end

  // An increment whose block is in the eviction buffer is answered by the
  // entry, one cycle after the take, and held to the cache's latency.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_hit_q <= '0;
    end else begin
      entry_hit_q[1] <= entry_incr_hit_i;
      for (int unsigned s = 2; s < CTR_INCR_LATENCY; s++) begin
        entry_hit_q[s] <= entry_hit_q[s-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    entry_answer_q[1] <= entry_incr_answer_i;
    for (int unsigned s = 2; s < CTR_INCR_LATENCY; s++) begin
      entry_answer_q[s] <= entry_answer_q[s-1];
    end
  end

  assign incr_answer = entry_hit_q[CTR_INCR_LATENCY-1] ? entry_answer_q[CTR_INCR_LATENCY-1]
      : update_answer_i;

  always_comb begin
    mde_trk_incr_answer_valid_o = incr_valid_q[CTR_INCR_LATENCY-1];
    mde_trk_incr_answer_o = '{
        idx: incr_idx_q[CTR_INCR_LATENCY-1],
        status: CTR_INCR_RETRY,
        major: '0,
        minor: minor_t'(incr_answer.old_value)
    };
    if (incr_issued_q[CTR_INCR_LATENCY-1]) begin
      unique case (incr_answer.status)
        UPDATE_DONE: begin
          mde_trk_incr_answer_o.status = CTR_INCR_OK;
          mde_trk_incr_answer_o.minor  = minor_t'(incr_answer.old_value) + 1'b1;
        end
        UPDATE_OVERFLOW: mde_trk_incr_answer_o.status = CTR_INCR_OVERFLOW;
        UPDATE_MAJOR: begin
          mde_trk_incr_answer_o.status = CTR_INCR_MAJOR;
          mde_trk_incr_answer_o.major  = major_t'(incr_answer.old_value);
        end
        default: mde_trk_incr_answer_o.status = CTR_INCR_RETRY;
      endcase
    end
  end

  // tag line fetch of a tag miss
  assign tag_fetch_o = p4_fetch;
  assign tag_fetch_key_o = {p4_req_q.page, p4_req_q.line[LINE_INDEX_W-1:SLICE_IDX_W]};

  // Older lookups must leave the pipeline and the wait table before a tree
  // initialization clears the tag line fetches.
  always_comb begin
    waits_empty = 1'b1;
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      waits_empty &= wait_state_q[t] == WAIT_NONE;
    end
  end

  assign waits_empty_o = waits_empty;
  assign quiet_o = waits_empty && incr_valid_q == '0 && !(p2_valid_q && !p2_skip_q)
      && !(p3_valid_q && !p3_skip_q) && !(p4_valid_q && !p4_skip_q);

  // miss counters, with answers from the eviction buffer counted as misses
  assign count_hit_o = p4_answer && answer.status == CTR_OK && !p4_req_q.missed
      && !p4_req_q.from_buffer;
  assign count_miss_o = p1_miss && !p1_req_q.missed;

endmodule
