// Metadata cache tag-line array

module cie_mdc_tags
  import cie_pkg::*;
  import cie_mdc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // data tags after counter-mode writes
    input  logic           eng_mdc_tag_write_valid_i,
    output logic           mdc_eng_tag_write_ready_o,
    input  ctr_tag_write_t eng_mdc_tag_write_i,

    // fetched tag lines
    input  logic      eng_mdc_tag_fill_valid_i,
    output logic      mdc_eng_tag_fill_ready_o,
    input  tag_fill_t eng_mdc_tag_fill_i,

    // lookups, answer one cycle after the lookup
    input  logic        eng_mdc_tag_lookup_valid_i,
    output logic        mdc_eng_tag_lookup_ready_o,
    input  tag_lookup_t eng_mdc_tag_lookup_i,
    output logic        mdc_eng_tag_answer_valid_o,
    output tag_answer_t mdc_eng_tag_answer_o,

    // write-backs from the hold, released by memory's acknowledge
    output logic           mdc_eng_tag_writeback_valid_o,
    input  logic           eng_mdc_tag_writeback_ready_i,
    output tag_writeback_t mdc_eng_tag_writeback_o,
    input  logic           eng_mdc_tag_ack_valid_i,
    input  tag_hold_idx_t  eng_mdc_tag_ack_entry_i,

    // tree initialization, with no fetch or write-back outstanding
    input logic eng_mdc_tag_invalidate_i
);

  typedef logic [TAG_WAYS-1:0] way_vec_t;
  typedef logic [TAG_HOLD_ENTRIES-1:0] hold_vec_t;
  typedef logic [TAG_FETCH_SLOTS-1:0] fetch_vec_t;

  function automatic tag_way_t way_encode(way_vec_t vector);
    tag_way_t way = '0;
    for (int unsigned w = 0; w < TAG_WAYS; w++) begin
      way |= vector[w] ? tag_way_t'(w) : '0;
    end
    return way;
  endfunction

  function automatic tag_way_t way_pick(way_vec_t vector, tag_way_t start);
    tag_way_t way = start;
    for (int w = TAG_WAYS - 1; w >= 0; w--) begin
      if (vector[start+tag_way_t'(w)]) begin
        way = start + tag_way_t'(w);
      end
    end
    return way;
  endfunction

  function automatic tag_hold_idx_t hold_first(hold_vec_t vector);
    tag_hold_idx_t index = '0;
    for (int h = TAG_HOLD_ENTRIES - 1; h >= 0; h--) begin
      if (vector[h]) begin
        index = tag_hold_idx_t'(h);
      end
    end
    return index;
  endfunction

  function automatic tag_fetch_idx_t fetch_first(fetch_vec_t vector);
    tag_fetch_idx_t index = '0;
    for (int f = TAG_FETCH_SLOTS - 1; f >= 0; f--) begin
      if (vector[f]) begin
        index = tag_fetch_idx_t'(f);
      end
    end
    return index;
  endfunction

  // line state, tags in the slice RAMs
  logic           [  TAG_LINES-1:0] line_valid_q;
  tag_key_tag_t   [  TAG_LINES-1:0] line_tag_q;
  slice_vec_t                       line_tag_valid_q    [       TAG_LINES];
  slice_vec_t                       line_tag_dirty_q    [       TAG_LINES];
  logic                             ready_q;

  // hold of evicted lines
  hold_vec_t                        hold_valid_q;
  hold_vec_t                        hold_ready_q;
  hold_vec_t                        hold_issued_q;
  tag_key_t                         hold_key_q          [TAG_HOLD_ENTRIES];
  slice_vec_t                       hold_tag_valid_q    [TAG_HOLD_ENTRIES];
  slice_vec_t                       hold_strobe_q       [TAG_HOLD_ENTRIES];
  line_data_t                       hold_data_q         [TAG_HOLD_ENTRIES];
  hold_vec_t                        hold_send;
  logic                             send_valid_q;
  tag_hold_idx_t                    hold_send_entry;
  tag_hold_idx_t                    hold_alloc_entry;
  tag_hold_idx_t                    hold_capture_q;

  // outstanding tag line fetches
  fetch_vec_t                       fetch_valid_q;
  tag_key_t                         fetch_key_q         [ TAG_FETCH_SLOTS];

  // one write or fill at a time
  tag_op_state_e                    op_state_q;
  logic                             fill_valid_q;
  tag_key_t                         fill_key_q;
  tag_fetch_idx_t                   fill_slot_q;
  logic                             fill_error_q;
  line_data_t                       fill_data_q;
  logic                             write_valid_q;
  tag_key_t                         write_key_q;
  logic           [SLICE_IDX_W-1:0] write_index_q;
  data_tag_t                        write_tag_q;
  logic                             op_valid;
  logic                             op_fill;
  logic                             evict_fill_q;
  logic                             op_error;
  logic                             op_drop;
  logic                             op_replace;
  tag_key_t                         op_key;
  tag_set_t                         op_set;
  way_vec_t                         op_match;
  logic                             op_hit;
  tag_way_t                         op_way;
  way_vec_t                         way_excluded;
  way_vec_t                         way_free;
  way_vec_t                         way_clean;
  way_vec_t                         way_dirty;
  way_vec_t                         way_candidates;
  tag_way_t                         victim_way;
  tag_way_t                         victim_way_q;
  tag_way_t                         victim_rr_q;
  logic                             victim_found;
  logic                             victim_dirty;
  logic                             op_evict;
  logic                             op_install;
  logic                             op_done;
  logic                             op_accept_fill;
  logic                             op_accept_write;
  tag_line_t                        op_line;
  slice_vec_t                       op_write_slices;
  slice_vec_t                       op_tag_valid;
  slice_vec_t                       op_tag_dirty;

  // lookups
  logic                             lookup_accept;
  tag_key_t                         lookup_key;
  logic           [SLICE_IDX_W-1:0] lookup_index;
  tag_set_t                         lookup_set;
  way_vec_t                         lookup_match;
  tag_line_t                        lookup_line;
  hold_vec_t                        lookup_hold_match;
  tag_hold_idx_t                    lookup_hold_entry;
  fetch_vec_t                       lookup_fetch_match;
  logic                             lookup_collide;
  logic                             lookup_op_forward;
  logic                             lookup_array_hit;
  logic                             lookup_hold_hit;
  logic                             fetch_alloc;
  tag_fetch_idx_t                   fetch_alloc_slot;
  tag_answer_t                      answer;
  logic                             answer_valid_q;
  tag_answer_t                      answer_q;
  logic                             answer_from_hold_q;
  logic                             answer_from_op_q;
  tag_hold_idx_t                    answer_hold_entry_q;
  logic           [SLICE_IDX_W-1:0] answer_index_q;

  // RAM ports and forwarding
  slice_vec_t                       ram_rd_en;
  tag_line_t                        ram_rd_addr;
  slice_t                           ram_rd_data         [          SLICES];
  slice_vec_t                       ram_wr_en;
  slice_t                           ram_wr_data         [          SLICES];
  slice_vec_t                       forward_q;
  slice_t                           wr_data_q           [          SLICES];
  line_data_t                       slice_data;

  // accept requests from the cycle after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  // one fill and one write wait at a time, and the fill goes first
  assign mdc_eng_tag_fill_ready_o = ready_q && !eng_mdc_tag_invalidate_i
      && (!fill_valid_q || (op_done && op_fill));
  assign mdc_eng_tag_write_ready_o = ready_q && !eng_mdc_tag_invalidate_i
      && (!write_valid_q || (op_done && !op_fill));
  assign op_accept_fill = eng_mdc_tag_fill_valid_i && mdc_eng_tag_fill_ready_o;
  assign op_accept_write = eng_mdc_tag_write_valid_i && mdc_eng_tag_write_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_valid_q  <= 1'b0;
      write_valid_q <= 1'b0;
    end else if (eng_mdc_tag_invalidate_i) begin
      fill_valid_q  <= 1'b0;
      write_valid_q <= 1'b0;
    end else begin
      if (op_accept_fill) begin
        fill_valid_q <= 1'b1;
      end else if (op_done && op_fill) begin
        fill_valid_q <= 1'b0;
      end
      if (op_accept_write) begin
        write_valid_q <= 1'b1;
      end else if (op_done && !op_fill) begin
        write_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (op_accept_fill) begin
      fill_key_q   <= fetch_key_q[eng_mdc_tag_fill_i.slot];
      fill_slot_q  <= eng_mdc_tag_fill_i.slot;
      fill_error_q <= eng_mdc_tag_fill_i.error;
      fill_data_q  <= eng_mdc_tag_fill_i.data;
    end
    if (op_accept_write) begin
      write_key_q <= {
        eng_mdc_tag_write_i.page, eng_mdc_tag_write_i.line[LINE_INDEX_W-1:SLICE_IDX_W]
      };
      write_index_q <= eng_mdc_tag_write_i.line[SLICE_IDX_W-1:0];
      write_tag_q <= eng_mdc_tag_write_i.tag;
    end
  end

  // The op that started an eviction keeps the array until it is done, even
  // if a fill arrives meanwhile.
  assign op_valid = fill_valid_q || write_valid_q;
  assign op_fill  = op_state_q == TAG_OP_RUN ? fill_valid_q : evict_fill_q;
  assign op_error = op_fill && fill_error_q;
  assign op_key   = op_fill ? fill_key_q : write_key_q;

  // op: find the line, or a way for it
  assign op_set   = op_key[TAG_SET_W-1:0];

  always_comb begin
    for (int unsigned w = 0; w < TAG_WAYS; w++) begin
      op_match[w] = line_valid_q[{op_set, tag_way_t'(w)}]
          && line_tag_q[{op_set, tag_way_t'(w)}] == op_key[TAG_KEY_W-1:TAG_SET_W];
    end
  end

  assign op_hit = |op_match;
  assign op_way = way_encode(op_match);

  // A dirty way is not evicted while a fetch of its line is outstanding or
  // while an older copy of it waits in the hold, so that memory sees one write
  // at a time and a fill never lands beside a newer write-back.
  always_comb begin
    for (int unsigned w = 0; w < TAG_WAYS; w++) begin
      way_excluded[w] = 1'b0;
      for (int unsigned f = 0; f < TAG_FETCH_SLOTS; f++) begin
        way_excluded[w] |= fetch_valid_q[f]
            && fetch_key_q[f] == {line_tag_q[{op_set, tag_way_t'(w)}], op_set};
      end
      for (int unsigned h = 0; h < TAG_HOLD_ENTRIES; h++) begin
        way_excluded[w] |= hold_valid_q[h]
            && hold_key_q[h] == {line_tag_q[{op_set, tag_way_t'(w)}], op_set};
      end
      way_free[w] = !line_valid_q[{op_set, tag_way_t'(w)}];
      way_clean[w] = line_valid_q[{op_set, tag_way_t'(w)}]
          && line_tag_dirty_q[{op_set, tag_way_t'(w)}] == '0;
      way_dirty[w] = line_valid_q[{op_set, tag_way_t'(w)}]
          && line_tag_dirty_q[{op_set, tag_way_t'(w)}] != '0 && !way_excluded[w]
          && !(&hold_valid_q);
    end
    if (|way_free) begin
      way_candidates = way_free;
    end else if (|way_clean) begin
      way_candidates = way_clean;
    end else begin
      way_candidates = way_dirty;
    end
    victim_found = |way_candidates;
    victim_way   = way_pick(way_candidates, victim_rr_q);
    victim_dirty = !(|way_free) && !(|way_clean);
  end

  assign op_evict = op_valid && op_state_q == TAG_OP_RUN && !op_error && !op_hit
      && victim_found && victim_dirty;
  assign op_install = op_valid && op_state_q == TAG_OP_RUN && !op_error
      && (op_hit || (victim_found && !victim_dirty));
  // A fill that finds no way is dropped and frees its slot, so that a write
  // waiting for the fills of its set cannot hold them up. Its waiters look up again.
  assign op_drop = op_valid && op_fill && op_state_q == TAG_OP_RUN && !op_error && !op_hit
      && !victim_found;
  assign op_replace = op_valid && op_state_q == TAG_OP_RUN && !op_error && !op_hit && victim_found;
  assign op_done = op_install || op_drop || (op_valid && op_state_q == TAG_OP_RUN && op_error);
  assign op_line = {op_set, op_hit ? op_way : victim_way};

  // A write sets its tag; a fill keeps the tags that are valid on chip.
  always_comb begin
    if (op_fill) begin
      op_write_slices = op_hit ? ~line_tag_valid_q[op_line] : '1;
      op_tag_valid = '1;
      op_tag_dirty = op_hit ? line_tag_dirty_q[op_line] : '0;
    end else begin
      op_write_slices = slice_vec_t'(1) << write_index_q;
      op_tag_valid = (op_hit ? line_tag_valid_q[op_line] : '0) | op_write_slices;
      op_tag_dirty = (op_hit ? line_tag_dirty_q[op_line] : '0) | op_write_slices;
    end
  end

  // eviction into the hold
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_state_q <= TAG_OP_RUN;
      evict_fill_q <= 1'b0;
      victim_way_q <= '0;
      victim_rr_q <= '0;
      hold_capture_q <= '0;
    end else if (eng_mdc_tag_invalidate_i) begin
      op_state_q <= TAG_OP_RUN;
    end else begin
      unique case (op_state_q)
        TAG_OP_RUN: begin
          if (op_evict) begin
            op_state_q   <= TAG_OP_EVICT_READ;
            victim_way_q <= victim_way;
            evict_fill_q <= op_fill;
          end
          if (op_evict || (op_install && !op_hit)) begin
            victim_rr_q <= victim_rr_q + 1'b1;
          end
        end
        TAG_OP_EVICT_READ: begin
          op_state_q <= TAG_OP_EVICT_CAPTURE;
          hold_capture_q <= hold_alloc_entry;
        end
        default: op_state_q <= TAG_OP_RUN;
      endcase
    end
  end

  assign hold_alloc_entry = hold_first(~hold_valid_q);

  // line flags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_valid_q <= '0;
    end else if (eng_mdc_tag_invalidate_i) begin
      line_valid_q <= '0;
    end else begin
      if (op_state_q == TAG_OP_EVICT_READ) begin
        line_valid_q[{op_set, victim_way_q}] <= 1'b0;
      end
      if (op_install) begin
        line_valid_q[op_line] <= 1'b1;
      end
    end
  end

  // Tag valid and dirty bits are read only under line_valid_q, which is reset.
  always_ff @(posedge clk_i) begin
    if (op_install) begin
      line_tag_q[op_line] <= op_key[TAG_KEY_W-1:TAG_SET_W];
      line_tag_valid_q[op_line] <= op_tag_valid;
      line_tag_dirty_q[op_line] <= op_tag_dirty;
    end
  end

  // hold entries
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q  <= '0;
      hold_ready_q  <= '0;
      hold_issued_q <= '0;
    end else if (eng_mdc_tag_invalidate_i) begin
      hold_valid_q  <= '0;
      hold_ready_q  <= '0;
      hold_issued_q <= '0;
    end else begin
      if (eng_mdc_tag_ack_valid_i) begin
        hold_valid_q[eng_mdc_tag_ack_entry_i] <= 1'b0;
      end
      if (mdc_eng_tag_writeback_valid_o && eng_mdc_tag_writeback_ready_i) begin
        hold_issued_q[hold_send_entry] <= 1'b1;
      end
      if (op_state_q == TAG_OP_EVICT_READ) begin
        hold_valid_q[hold_alloc_entry]  <= 1'b1;
        hold_ready_q[hold_alloc_entry]  <= 1'b0;
        hold_issued_q[hold_alloc_entry] <= 1'b0;
      end
      if (op_state_q == TAG_OP_EVICT_CAPTURE) begin
        hold_ready_q[hold_capture_q] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (op_state_q == TAG_OP_EVICT_READ) begin
      hold_key_q[hold_alloc_entry] <= {line_tag_q[{op_set, victim_way_q}], op_set};
      hold_tag_valid_q[hold_alloc_entry] <= line_tag_valid_q[{op_set, victim_way_q}];
      hold_strobe_q[hold_alloc_entry] <= line_tag_dirty_q[{op_set, victim_way_q}];
    end
    if (op_state_q == TAG_OP_EVICT_CAPTURE) begin
      hold_data_q[hold_capture_q] <= slice_data;
    end
  end

  // write-back of a captured entry not yet sent, held until taken
  assign hold_send = hold_valid_q & hold_ready_q & ~hold_issued_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      send_valid_q <= 1'b0;
      hold_send_entry <= '0;
    end else if (eng_mdc_tag_invalidate_i) begin
      send_valid_q <= 1'b0;
    end else if (send_valid_q) begin
      if (eng_mdc_tag_writeback_ready_i) begin
        send_valid_q <= 1'b0;
      end
    end else if (|hold_send) begin
      send_valid_q <= 1'b1;
      hold_send_entry <= hold_first(hold_send);
    end
  end

  assign mdc_eng_tag_writeback_valid_o = send_valid_q;
  assign mdc_eng_tag_writeback_o = '{
          entry: hold_send_entry,
          key: hold_key_q[hold_send_entry],
          strobe: hold_strobe_q[hold_send_entry],
          data: hold_data_q[hold_send_entry]
      };

  // lookups stop for the eviction read
  assign mdc_eng_tag_lookup_ready_o = ready_q && !eng_mdc_tag_invalidate_i
      && op_state_q != TAG_OP_EVICT_READ;
  assign lookup_accept = eng_mdc_tag_lookup_valid_i && mdc_eng_tag_lookup_ready_o;
  assign lookup_key = {
    eng_mdc_tag_lookup_i.page, eng_mdc_tag_lookup_i.line[LINE_INDEX_W-1:SLICE_IDX_W]
  };
  assign lookup_index = eng_mdc_tag_lookup_i.line[SLICE_IDX_W-1:0];
  assign lookup_set = lookup_key[TAG_SET_W-1:0];

  always_comb begin
    for (int unsigned w = 0; w < TAG_WAYS; w++) begin
      lookup_match[w] = line_valid_q[{lookup_set, tag_way_t'(w)}]
          && line_tag_q[{lookup_set, tag_way_t'(w)}] == lookup_key[TAG_KEY_W-1:TAG_SET_W];
    end
    for (int unsigned h = 0; h < TAG_HOLD_ENTRIES; h++) begin
      lookup_hold_match[h] = hold_valid_q[h] && hold_key_q[h] == lookup_key;
    end
    for (int unsigned f = 0; f < TAG_FETCH_SLOTS; f++) begin
      lookup_fetch_match[f] = fetch_valid_q[f] && fetch_key_q[f] == lookup_key;
    end
  end

  assign lookup_line = {lookup_set, way_encode(lookup_match)};
  assign lookup_hold_entry = hold_first(lookup_hold_match);
  assign lookup_array_hit = |lookup_match && line_tag_valid_q[lookup_line][lookup_index];
  assign lookup_hold_hit = |lookup_hold_match && hold_tag_valid_q[lookup_hold_entry][lookup_index];

  // A lookup of the tag that the op writes takes the written value. Any other
  // lookup of a line that the op is changing waits, except for another tag
  // of a line that a write hits. A line chosen for eviction this cycle must
  // not start a fetch or read the newcomer's data, and a fetch whose fill
  // arrives now must not be joined.
  assign lookup_op_forward = write_valid_q && write_key_q == lookup_key
      && write_index_q == lookup_index;
  assign lookup_collide = (fill_valid_q && fill_key_q == lookup_key)
      || (write_valid_q && write_key_q == lookup_key
      && !(!op_fill && op_hit && write_index_q != lookup_index))
      || (op_replace && op_set == lookup_set && lookup_match[victim_way])
      || (op_accept_fill && lookup_fetch_match[eng_mdc_tag_fill_i.slot]);

  always_comb begin
    answer = '{status: TAG_BUSY, slot: '0, tag: '0};
    fetch_alloc = 1'b0;
    fetch_alloc_slot = fetch_first(~fetch_valid_q);
    if (lookup_op_forward) begin
      answer.status = TAG_HIT;
      answer.tag = write_tag_q;
    end else if (lookup_collide) begin
      answer.status = TAG_BUSY;
    end else if (lookup_array_hit || lookup_hold_hit) begin
      answer.status = TAG_HIT;
    end else if (|lookup_hold_match) begin
      answer.status = TAG_BUSY;
    end else if (|lookup_fetch_match) begin
      answer.status = TAG_PENDING;
      answer.slot   = fetch_first(lookup_fetch_match);
    end else if (!(&fetch_valid_q)) begin
      answer.status = TAG_MISS;
      answer.slot   = fetch_alloc_slot;
      fetch_alloc   = lookup_accept;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      answer_valid_q <= 1'b0;
    end else begin
      answer_valid_q <= lookup_accept;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lookup_accept) begin
      answer_q <= answer;
      answer_from_hold_q <= !lookup_array_hit;
      answer_from_op_q <= lookup_op_forward;
      answer_hold_entry_q <= lookup_hold_entry;
      answer_index_q <= lookup_index;
    end
  end

  assign mdc_eng_tag_answer_valid_o = answer_valid_q;

  always_comb begin
    mdc_eng_tag_answer_o = answer_q;
    if (answer_q.status == TAG_HIT && !answer_from_op_q) begin
      mdc_eng_tag_answer_o.tag = answer_from_hold_q ? hold_data_q[answer_hold_entry_q][answer_index_q]
          : slice_data[answer_index_q];
    end
  end

  // fetch slots
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_valid_q <= '0;
    end else if (eng_mdc_tag_invalidate_i) begin
      fetch_valid_q <= '0;
    end else begin
      if (op_done && op_fill) begin
        fetch_valid_q[fill_slot_q] <= 1'b0;
      end
      if (fetch_alloc) begin
        fetch_valid_q[fetch_alloc_slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fetch_alloc) begin
      fetch_key_q[fetch_alloc_slot] <= lookup_key;
    end
  end

  // slice RAMs: a lookup reads one tag, an eviction the whole line
  always_comb begin
    if (op_state_q == TAG_OP_EVICT_READ) begin
      ram_rd_en   = '1;
      ram_rd_addr = {op_set, victim_way_q};
    end else begin
      ram_rd_en   = lookup_accept && |lookup_match ? slice_vec_t'(1) << lookup_index : '0;
      ram_rd_addr = lookup_line;
    end
    for (int unsigned s = 0; s < SLICES; s++) begin
      ram_wr_en[s]   = op_install && !op_error && op_write_slices[s];
      ram_wr_data[s] = op_fill ? fill_data_q[s] : write_tag_q;
    end
  end

  for (genvar s = 0; s < SLICES; s++) begin : gen_slice
    cie_ram_1r1w #(
        .WIDTH(SLICE_W),
        .DEPTH(TAG_LINES)
    ) u_ram (
        .clk_i    (clk_i),
        .wr_en_i  (ram_wr_en[s]),
        .wr_addr_i(op_line),
        .wr_data_i(ram_wr_data[s]),
        .rd_en_i  (ram_rd_en[s]),
        .rd_addr_i(ram_rd_addr),
        .rd_data_o(ram_rd_data[s])
    );
  end

  // forward a write into a read of the same cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forward_q <= '0;
    end else if (|ram_rd_en) begin
      forward_q <= op_line == ram_rd_addr ? ram_wr_en : '0;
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

endmodule
