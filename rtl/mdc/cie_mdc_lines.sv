// Metadata cache counter-and-node array

module cie_mdc_lines
  import cie_pkg::*;
  import cie_mdc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // lookups and holds
    input  logic               eng_mdc_lookup_valid_i,
    input  mdc_lookup_t        eng_mdc_lookup_i,
    output logic               mdc_eng_lookup_valid_o,
    output mdc_lookup_answer_t mdc_eng_lookup_o,
    input  logic               eng_mdc_release_valid_i,
    input  mdc_line_t          eng_mdc_release_line_i,

    // field updates, answer two cycles after the request
    input  logic               eng_mdc_update_valid_i,
    output logic               mdc_eng_update_ready_o,
    input  mdc_update_t        eng_mdc_update_i,
    output logic               mdc_eng_update_answer_valid_o,
    output mdc_update_answer_t mdc_eng_update_answer_o,

    // slice reads, data one cycle after the read
    input  logic             eng_mdc_read_valid_i,
    output logic             mdc_eng_read_ready_o,
    input  mdc_read_t        eng_mdc_read_i,
    output logic             mdc_eng_read_answer_valid_o,
    output mdc_read_answer_t mdc_eng_read_answer_o,

    // fills and dirty victims
    input  logic       eng_mdc_fill_valid_i,
    output logic       mdc_eng_fill_ready_o,
    input  mdc_fill_t  eng_mdc_fill_i,
    input  logic       eng_mdc_fill_clean_only_i,
    input  logic       eng_mdc_refuse_held_i,
    output logic       mdc_eng_evict_valid_o,
    input  logic       eng_mdc_evict_ready_i,
    output mdc_evict_t mdc_eng_evict_o,
    output logic       mdc_eng_fill_refused_o,
    output logic       mdc_eng_fill_blocked_o,

    // tree initialization
    input logic eng_mdc_invalidate_i
);

  typedef logic [MDC_WAYS-1:0] way_vec_t;
  typedef logic [2*SLICE_W-1:0] window_t;

  function automatic meta_tag_t key_tag(meta_key_t key);
    return {key.kind, key.index[META_INDEX_W-1:MDC_SET_W]};
  endfunction

  function automatic meta_key_t tag_key(meta_tag_t tag, mdc_set_t set);
    meta_key_t key;
    key.kind  = mdc_kind_e'(tag[META_TAG_W-1]);
    key.index = {tag[META_TAG_W-2:0], set};
    return key;
  endfunction

  function automatic mdc_way_t way_encode(way_vec_t vector);
    mdc_way_t way = '0;
    for (int unsigned w = 0; w < MDC_WAYS; w++) begin
      way |= vector[w] ? mdc_way_t'(w) : '0;
    end
    return way;
  endfunction

  // first set bit at or after the rotation start
  function automatic mdc_way_t way_pick(way_vec_t vector, mdc_way_t start);
    mdc_way_t way = start;
    for (int w = MDC_WAYS - 1; w >= 0; w--) begin
      if (vector[start+mdc_way_t'(w)]) begin
        way = start + mdc_way_t'(w);
      end
    end
    return way;
  endfunction

  // line state
  logic               [MDC_LINES-1:0] line_valid_q;
  logic               [MDC_LINES-1:0] line_dirty_q;
  logic               [MDC_LINES-1:0] line_held_q;
  logic               [MDC_LINES-1:0] line_keep_q;
  meta_tag_t          [MDC_LINES-1:0] line_tag_q;
  logic                               ready_q;

  // fill and victim
  fill_state_e                        fill_state_q;
  fill_state_e                        fill_state_d;
  mdc_fill_t                          fill_q;
  logic                               fill_clean_only_q;
  mdc_way_t                           victim_way_q;
  mdc_way_t                           victim_rr_q;
  mdc_set_t                           fill_set;
  mdc_line_t                          victim_line;
  logic                               fill_accept;
  logic                               fill_waiting;
  logic                               leaving;
  logic                               install;
  // only the bound checker reads the fill's key match
  /* verilator lint_off UNUSEDSIGNAL */
  way_vec_t                           fill_key_match;
  /* verilator lint_on UNUSEDSIGNAL */
  way_vec_t                           way_held;
  way_vec_t                           way_busy;
  way_vec_t                           way_free;
  way_vec_t                           way_clean;
  way_vec_t                           way_dirty;
  way_vec_t                           way_kept;
  way_vec_t                           way_candidates;
  mdc_way_t                           victim_way;
  logic                               victim_found;
  logic                               victim_dirty;
  logic                               fill_refuse;
  logic                               fill_blocked;
  logic                               refuse_held_q;
  mdc_evict_t                         evict_q;
  logic                               evict_valid_q;
  logic                               evict_take;

  // lookup
  mdc_set_t                           lookup_set;
  way_vec_t                           lookup_match;
  mdc_line_t                          lookup_line;
  logic                               lookup_bypass;
  logic                               lookup_busy;
  mdc_lookup_answer_t                 lookup_answer;
  logic                               lookup_hold;
  logic                               lookup_keep;
  logic                               lookup_valid_q;
  mdc_lookup_answer_t                 lookup_answer_q;

  // update, read stage
  logic                               update_accept;
  logic                               update_match;
  logic               [SLICE_IDX_W:0] update_lo;
  logic               [SLICE_IDX_W:0] update_hi;
  logic                               update_straddle;
  slice_vec_t                         update_slices;
  field_t                             update_mask;

  // slot reads and the read port
  logic                               internal_slot;
  slice_vec_t                         slot_slices;
  mdc_line_t                          slot_line;
  logic                               read_accept;
  logic                               read_hit;
  logic                               read_valid_q;
  logic                               read_hit_q;

  // update, write stage
  logic                               write_update_q;
  logic                               write_ok_q;
  logic                               write_fill_q;
  mdc_line_t                          write_line_q;
  field_op_e                          write_op_q;
  logic               [          5:0] write_shift_q;
  field_t                             write_value_q;
  logic               [SLICE_IDX_W:0] write_lo_q;
  logic               [SLICE_IDX_W:0] write_hi_q;
  logic                               write_straddle_q;
  logic                               write_check_q;
  logic                               major_ok;
  field_t                             write_mask_q;
  mdc_line_t                          write_fill_line_q;
  window_t                            window;
  window_t                            window_mask;
  window_t                            window_value;
  window_t                            window_ones;
  window_t                            window_new;
  field_t                             field_old;
  logic                               field_overflow;
  logic                               update_write;
  logic                               answer_valid_q;
  mdc_update_answer_t                 answer_q;

  // RAM ports and forwarding
  slice_vec_t                         ram_rd_en;
  mdc_line_t                          ram_rd_addr       [SLICES];
  slice_t                             ram_rd_data       [SLICES];
  slice_vec_t                         ram_wr_en;
  mdc_line_t                          ram_wr_addr       [SLICES];
  slice_t                             ram_wr_data       [SLICES];
  slice_vec_t                         forward_q;
  slice_t                             wr_data_q         [SLICES];
  line_data_t                         slice_data;

  // accept requests from the cycle after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
      refuse_held_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
      refuse_held_q <= eng_mdc_refuse_held_i;
    end
  end

  // fill state
  assign fill_set = fill_q.key.index[MDC_SET_W-1:0];
  assign victim_line = {fill_set, victim_way_q};
  assign fill_waiting = fill_state_q inside {FILL_CHOOSE, FILL_EVICT_READ, FILL_EVICT_CAPTURE,
                                             FILL_HANDOFF};
  assign leaving = fill_state_q inside {FILL_EVICT_READ, FILL_EVICT_CAPTURE, FILL_HANDOFF,
                                        FILL_WRITE};
  assign install = fill_state_q == FILL_WRITE && !eng_mdc_invalidate_i;
  assign internal_slot = fill_state_q inside {FILL_EVICT_READ, FILL_WRITE};
  assign fill_accept = eng_mdc_fill_valid_i && mdc_eng_fill_ready_o;
  // A clean-only fill is refused at once when no free or clean way can be
  // taken, and never waits for one. While the engine asks for it, any fill is
  // refused when every way of its set is held, because write-back chains keep
  // their holds while derivation is stopped, and a fill waiting for them would
  // stop every fill behind it.
  assign fill_blocked = fill_state_q == FILL_CHOOSE && !fill_clean_only_q && &way_held
      && refuse_held_q;
  assign fill_refuse = fill_state_q == FILL_CHOOSE && (fill_clean_only_q ? !victim_found
      : fill_blocked || (victim_found && victim_dirty && fill_q.keep_dirty));
  assign mdc_eng_fill_refused_o = fill_refuse;
  assign mdc_eng_fill_blocked_o = fill_blocked;
  assign mdc_eng_fill_ready_o = ready_q && fill_state_q == FILL_IDLE;
  assign evict_take = evict_valid_q && eng_mdc_evict_ready_i;

  // lookup: compare the ways of the set
  assign lookup_set = eng_mdc_lookup_i.key.index[MDC_SET_W-1:0];

  always_comb begin
    for (int unsigned w = 0; w < MDC_WAYS; w++) begin
      lookup_match[w] = line_valid_q[{lookup_set, mdc_way_t'(w)}]
          && line_tag_q[{lookup_set, mdc_way_t'(w)}] == key_tag(eng_mdc_lookup_i.key);
    end
  end

  // A lookup in the cycle of the install hits the fill, and one before it
  // waits, so it never joins a fetch that the fill has already ended.
  assign lookup_bypass = fill_state_q == FILL_WRITE && eng_mdc_lookup_i.key == fill_q.key;
  assign lookup_line = lookup_bypass ? victim_line : {lookup_set, way_encode(lookup_match)};
  assign lookup_busy = (fill_waiting && eng_mdc_lookup_i.key == fill_q.key)
      || (|lookup_match && leaving && lookup_line == victim_line);

  always_comb begin
    lookup_answer.line = lookup_line;
    if (eng_mdc_invalidate_i) begin
      lookup_answer.status = LOOKUP_MISS;
    end else if (lookup_bypass) begin
      lookup_answer.status = LOOKUP_HIT;
    end else if (lookup_busy) begin
      lookup_answer.status = LOOKUP_BUSY;
    end else if (|lookup_match) begin
      lookup_answer.status = LOOKUP_HIT;
    end else begin
      lookup_answer.status = LOOKUP_MISS;
    end
    lookup_answer.dirty = lookup_bypass ? fill_q.dirty : line_dirty_q[lookup_line]
        || (update_write && write_line_q == lookup_line);
    lookup_answer.held = lookup_answer.status == LOOKUP_HIT
        && (eng_mdc_lookup_i.hold || (line_held_q[lookup_line] && !lookup_bypass));
  end

  assign lookup_hold = eng_mdc_lookup_valid_i && eng_mdc_lookup_i.hold
      && lookup_answer.status == LOOKUP_HIT;
  assign lookup_keep = eng_mdc_lookup_valid_i && eng_mdc_lookup_i.keep
      && lookup_answer.status == LOOKUP_HIT;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_valid_q <= 1'b0;
    end else begin
      lookup_valid_q <= eng_mdc_lookup_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (eng_mdc_lookup_valid_i) begin
      lookup_answer_q <= lookup_answer;
    end
  end

  assign mdc_eng_lookup_valid_o = lookup_valid_q;
  assign mdc_eng_lookup_o = lookup_answer_q;

  // update read stage: check the target again and read its slices
  assign mdc_eng_update_ready_o = ready_q && !internal_slot;
  assign update_accept = eng_mdc_update_valid_i && mdc_eng_update_ready_o;
  assign update_lo = {1'b0, eng_mdc_update_i.offset[LINE_BIT_W-1:6]};
  assign update_straddle = ({1'b0, eng_mdc_update_i.offset[5:0]}
      + {1'b0, eng_mdc_update_i.width_m1}) > 7'd63;
  assign update_hi = update_lo + 1'b1;
  assign update_mask = {FIELD_W{1'b1}} >> (6'd63 - eng_mdc_update_i.width_m1);
  assign update_match = line_valid_q[eng_mdc_update_i.line]
      && line_tag_q[eng_mdc_update_i.line] == key_tag(
      eng_mdc_update_i.key
  ) && eng_mdc_update_i.line[MDC_LINE_W-1:MDC_WAY_W] == eng_mdc_update_i.key.index[MDC_SET_W-1:0] &&
      !(leaving && eng_mdc_update_i.line == victim_line) && !eng_mdc_invalidate_i;

  // A checked increment also reads the major in slice 0.
  always_comb begin
    update_slices = '0;
    update_slices[0] = eng_mdc_update_i.check_major;
    update_slices[update_lo[SLICE_IDX_W-1:0]] = 1'b1;
    if (update_straddle) begin
      update_slices[update_hi[SLICE_IDX_W-1:0]] = 1'b1;
    end
  end

  // One op owns the slot: an eviction read, an install or an update. A slice
  // read shares a slot slice only at the same line.
  always_comb begin
    if (fill_state_q == FILL_EVICT_READ) begin
      slot_slices = '1;
      slot_line   = victim_line;
    end else if (update_accept) begin
      slot_slices = update_slices;
      slot_line   = eng_mdc_update_i.line;
    end else begin
      slot_slices = '0;
      slot_line   = eng_mdc_update_i.line;
    end
  end

  assign mdc_eng_read_ready_o = ready_q
      && !(|(slot_slices & eng_mdc_read_i.slices) && slot_line != eng_mdc_read_i.line);
  assign read_accept = eng_mdc_read_valid_i && mdc_eng_read_ready_o;
  assign read_hit = line_valid_q[eng_mdc_read_i.line] && line_tag_q[eng_mdc_read_i.line] == key_tag(
      eng_mdc_read_i.key
  ) && eng_mdc_read_i.line[MDC_LINE_W-1:MDC_WAY_W] == eng_mdc_read_i.key.index[MDC_SET_W-1:0] &&
      !eng_mdc_invalidate_i;

  always_comb begin
    for (int unsigned s = 0; s < SLICES; s++) begin
      ram_rd_en[s]   = slot_slices[s] || (read_accept && eng_mdc_read_i.slices[s]);
      ram_rd_addr[s] = slot_slices[s] ? slot_line : eng_mdc_read_i.line;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      read_hit_q   <= 1'b0;
    end else begin
      read_valid_q <= read_accept;
      read_hit_q   <= read_accept && read_hit;
    end
  end

  assign mdc_eng_read_answer_valid_o = read_valid_q;
  assign mdc_eng_read_answer_o = '{hit: read_hit_q, data: slice_data};

  // write stage registers, killed by an invalidate in the read stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_update_q <= 1'b0;
      write_ok_q <= 1'b0;
      write_fill_q <= 1'b0;
    end else begin
      write_update_q <= update_accept;
      write_ok_q <= update_accept && update_match;
      write_fill_q <= install;
    end
  end

  always_ff @(posedge clk_i) begin
    if (update_accept) begin
      write_line_q <= eng_mdc_update_i.line;
      write_op_q <= eng_mdc_update_i.op;
      write_shift_q <= eng_mdc_update_i.offset[5:0];
      write_value_q <= eng_mdc_update_i.value;
      write_lo_q <= update_lo;
      write_hi_q <= update_hi;
      write_straddle_q <= update_straddle;
      write_check_q <= eng_mdc_update_i.check_major;
      write_mask_q <= update_mask;
    end
    if (install) begin
      write_fill_line_q <= victim_line;
    end
  end

  // Increment the field in place in its two-slice window, so the RAM data
  // passes no shifter on its way back to the RAM. A field bit toggles when
  // every window bit below it is one, with the bits outside the field counted
  // as ones, which is a prefix AND in seven doubling steps. The shifted mask
  // and value come from the write stage registers and settle during the read.
  always_comb begin
    window_mask  = {{SLICE_W{1'b0}}, write_mask_q} << write_shift_q;
    window_value = {{SLICE_W{1'b0}}, write_value_q & write_mask_q} << write_shift_q;
  end

  // merge the field into its slices
  always_comb begin
    window = {slice_data[write_hi_q[SLICE_IDX_W-1:0]], slice_data[write_lo_q[SLICE_IDX_W-1:0]]};
    window_ones = window | ~window_mask;
    for (int unsigned step = 1; step < 2 * SLICE_W; step = step * 2) begin
      window_ones = window_ones & ((window_ones << step) | ((window_t'(1) << step) - 1'b1));
    end
    field_old = FIELD_W'(window >> write_shift_q) & write_mask_q;
    field_overflow = write_op_q == FIELD_INCREMENT && (window & window_mask) == window_mask;
    if (write_op_q == FIELD_INCREMENT) begin
      window_new = window ^ ({window_ones[2*SLICE_W-2:0], 1'b1} & window_mask);
    end else begin
      window_new = (window & ~window_mask) | window_value;
    end
  end

  assign major_ok = !write_check_q || slice_data[0] == write_value_q;
  assign update_write = write_ok_q && major_ok && !field_overflow;

  always_comb begin
    for (int unsigned s = 0; s < SLICES; s++) begin
      if (write_fill_q) begin
        ram_wr_en[s]   = 1'b1;
        ram_wr_addr[s] = write_fill_line_q;
        ram_wr_data[s] = fill_q.data[s];
      end else begin
        ram_wr_en[s] = update_write && (s == 32'(write_lo_q)
            || (write_straddle_q && s == 32'(write_hi_q)));
        ram_wr_addr[s] = write_line_q;
        ram_wr_data[s] = s == 32'(write_lo_q) ? window_new[SLICE_W-1:0] : window_new[2*SLICE_W-1:SLICE_W];
      end
    end
  end

  // update answer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      answer_valid_q <= 1'b0;
    end else begin
      answer_valid_q <= write_update_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_update_q) begin
      // A checked increment at another major answers the block's major.
      answer_q.old_value <= (write_ok_q && !major_ok) ? slice_data[0] : field_old;
      if (!write_ok_q) begin
        answer_q.status <= UPDATE_GONE;
      end else if (!major_ok) begin
        answer_q.status <= UPDATE_MAJOR;
      end else if (field_overflow) begin
        answer_q.status <= UPDATE_OVERFLOW;
      end else begin
        answer_q.status <= UPDATE_DONE;
      end
    end
  end

  assign mdc_eng_update_answer_valid_o = answer_valid_q;
  assign mdc_eng_update_answer_o = answer_q;

  // slice RAMs
  for (genvar s = 0; s < SLICES; s++) begin : gen_slice
    cie_ram_1r1w #(
        .WIDTH(SLICE_W),
        .DEPTH(MDC_LINES)
    ) u_ram (
        .clk_i    (clk_i),
        .wr_en_i  (ram_wr_en[s]),
        .wr_addr_i(ram_wr_addr[s]),
        .wr_data_i(ram_wr_data[s]),
        .rd_en_i  (ram_rd_en[s]),
        .rd_addr_i(ram_rd_addr[s]),
        .rd_data_o(ram_rd_data[s])
    );
  end

  // The RAM returns old data on a read in the cycle of a write to the same
  // line, so that write is forwarded into the read data of the next cycle.
  // The address match is taken with the read to keep it off the merge path.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forward_q <= '0;
    end else begin
      for (int unsigned s = 0; s < SLICES; s++) begin
        if (ram_rd_en[s]) begin
          forward_q[s] <= ram_wr_en[s] && ram_wr_addr[s] == ram_rd_addr[s];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < SLICES; s++) begin
      if (ram_wr_en[s]) begin
        wr_data_q[s] <= ram_wr_data[s];
      end
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < SLICES; s++) begin
      slice_data[s] = forward_q[s] ? wr_data_q[s] : ram_rd_data[s];
    end
  end

  // Victim choice: a free way, then a clean one, then a dirty one. A way is
  // skipped while held, while a slice write to it is in either stage, and
  // while a lookup holds it. An update in its first stage blocks its way even
  // if it will find the line gone, to keep the key check off this path.
  always_comb begin
    for (int unsigned w = 0; w < MDC_WAYS; w++) begin
      fill_key_match[w] = line_valid_q[{fill_set, mdc_way_t'(w)}]
          && line_tag_q[{fill_set, mdc_way_t'(w)}] == key_tag(fill_q.key);
      way_held[w] = line_held_q[{fill_set, mdc_way_t'(w)}];
      way_busy[w] = way_held[w]
          || (update_accept && eng_mdc_update_i.line == {fill_set, mdc_way_t'(w)})
          || (write_ok_q && write_line_q == {fill_set, mdc_way_t'(w)})
          || (lookup_hold && lookup_line == {fill_set, mdc_way_t'(w)});
      way_free[w] = !line_valid_q[{fill_set, mdc_way_t'(w)}] && !way_busy[w];
      way_clean[w] = line_valid_q[{fill_set, mdc_way_t'(w)}]
          && !line_dirty_q[{fill_set, mdc_way_t'(w)}] && !way_busy[w];
      way_dirty[w] = line_valid_q[{fill_set, mdc_way_t'(w)}]
          && line_dirty_q[{fill_set, mdc_way_t'(w)}] && !way_busy[w];
      way_kept[w] = line_keep_q[{fill_set, mdc_way_t'(w)}];
    end

    // free, clean, dirty, then the kept blocks of write lookups
    if (|way_free) begin
      way_candidates = way_free;
    end else if (|(way_clean & ~way_kept)) begin
      way_candidates = way_clean & ~way_kept;
    end else if (|(way_dirty & ~way_kept) && !fill_clean_only_q) begin
      way_candidates = way_dirty & ~way_kept;
    end else if (|way_clean) begin
      way_candidates = way_clean;
    end else if (!fill_clean_only_q) begin
      way_candidates = way_dirty;
    end else begin
      way_candidates = '0;
    end
    victim_found = |way_candidates;
    victim_way   = way_pick(way_candidates, victim_rr_q);
    victim_dirty = way_dirty[victim_way] && !(|way_free);
  end

  always_comb begin
    fill_state_d = fill_state_q;
    unique case (fill_state_q)
      FILL_IDLE: begin
        if (fill_accept) begin
          fill_state_d = FILL_CHOOSE;
        end
      end
      FILL_CHOOSE: begin
        if (fill_refuse) begin
          fill_state_d = FILL_IDLE;
        end else if (victim_found) begin
          fill_state_d = victim_dirty ? FILL_EVICT_READ : FILL_WRITE;
        end
      end
      FILL_EVICT_READ: fill_state_d = FILL_EVICT_CAPTURE;
      FILL_EVICT_CAPTURE: fill_state_d = FILL_HANDOFF;
      FILL_HANDOFF: begin
        if (evict_take) begin
          fill_state_d = FILL_WRITE;
        end
      end
      FILL_WRITE: fill_state_d = FILL_IDLE;
      default: fill_state_d = FILL_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_state_q  <= FILL_IDLE;
      victim_way_q  <= '0;
      victim_rr_q   <= '0;
      evict_valid_q <= 1'b0;
    end else if (eng_mdc_invalidate_i) begin
      fill_state_q  <= FILL_IDLE;
      evict_valid_q <= 1'b0;
    end else begin
      fill_state_q <= fill_state_d;
      if (fill_state_q == FILL_CHOOSE && victim_found && !fill_refuse) begin
        victim_way_q <= victim_way;
        victim_rr_q  <= victim_rr_q + 1'b1;
      end
      if (fill_state_q == FILL_EVICT_CAPTURE) begin
        evict_valid_q <= 1'b1;
      end else if (evict_take) begin
        evict_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fill_accept) begin
      fill_q <= eng_mdc_fill_i;
      fill_clean_only_q <= eng_mdc_fill_clean_only_i;
    end
    if (fill_state_q == FILL_EVICT_CAPTURE) begin
      evict_q.key  <= tag_key(line_tag_q[victim_line], fill_set);
      evict_q.data <= slice_data;
    end
  end

  assign mdc_eng_evict_valid_o = evict_valid_q;
  assign mdc_eng_evict_o = evict_q;

  // line flags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_valid_q <= '0;
      line_dirty_q <= '0;
      line_held_q  <= '0;
      line_keep_q  <= '0;
    end else if (eng_mdc_invalidate_i) begin
      line_valid_q <= '0;
      line_dirty_q <= '0;
      line_held_q  <= '0;
      line_keep_q  <= '0;
    end else begin
      if (eng_mdc_release_valid_i) begin
        line_held_q[eng_mdc_release_line_i] <= 1'b0;
      end
      if (lookup_hold) begin
        line_held_q[lookup_line] <= 1'b1;
      end
      if (lookup_keep) begin
        line_keep_q[lookup_line] <= 1'b1;
      end
      if (update_write) begin
        line_dirty_q[write_line_q] <= 1'b1;
        line_keep_q[write_line_q]  <= 1'b0;
      end
      if (evict_take) begin
        line_valid_q[victim_line] <= 1'b0;
      end
      if (install) begin
        line_valid_q[victim_line] <= 1'b1;
        line_dirty_q[victim_line] <= fill_q.dirty;
        line_held_q[victim_line]  <= lookup_hold && lookup_bypass;
        line_keep_q[victim_line]  <= lookup_keep && lookup_bypass;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (install) begin
      line_tag_q[victim_line] <= key_tag(fill_q.key);
    end
  end

endmodule
