// Metadata engine walk levels

module cie_mde_walk_levels
  import cie_pkg::*;
  import cie_mdc_pkg::*;
  import cie_mde_pkg::*;
#(
    parameter walk_idx_t SLOT = '0
) (
    input logic clk_i,
    input logic rst_ni,

    input page_idx_t page_i,
    input tree_gen_t generation_i,
    input level_t    level_i,
    input logic      clear_i,
    input logic      quiet_i,
    input logic      fail_i,

    // fetches taken, and the beats of this slot's fetches
    input logic       fetch_take_i,
    input level_t     fetch_level_i,
    input logic       rbeat_valid_i,
    input level_t     rbeat_level_i,
    // the ID of a beat is read where it is routed
    /* verilator lint_off UNUSEDSIGNAL */
    input mem_rbeat_t rbeat_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // tree-derived keys asked for as each fetched line's version arrives
    output logic          key_req_valid_o,
    input  logic          key_req_ready_i,
    output meta_key_req_t key_req_o,

    // tags of fetched lines, and the child slot of each node
    output logic             tag_req_valid_o,
    input  logic             tag_req_ready_i,
    output meta_tag_req_t    tag_req_o,
    output level_t           tag_level_o,
    input  logic             tag_answer_valid_i,
    input  meta_tag_answer_t tag_answer_i,
    input  logic             child_valid_i,
    input  level_t           child_level_i,
    input  node_tag_t        child_tag_i,

    // state of the current level
    output logic      ready_o,
    output logic      error_o,
    output logic      no_key_o,
    output node_tag_t tag_o,
    output node_tag_t child_tag_o,
    output logic      settled_o,
    output logic      key_wait_o
);

  localparam int unsigned LEVELS = TOP_LEVEL + 1;
  localparam int unsigned BEAT_COUNT_W = $clog2(BEATS + 1);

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

  level_vec_t  out_q;
  level_vec_t  done_q;
  level_vec_t  error_q;
  level_vec_t  tag_sent_q;
  level_vec_t  tag_done_q;
  level_vec_t  no_key_q;
  level_vec_t  key_want_q;
  level_vec_t  key_asked_q;
  beat_count_t beats_q        [LEVELS];
  slice_t      head_q         [LEVELS];
  node_tag_t   child_q        [LEVELS];
  node_tag_t   tag_q          [LEVELS];
  level_t      key_level;
  logic        key_take;
  mde_tag_op_t answer_op;
  mde_tag_op_t tag_op;
  level_vec_t  tag_candidates;
  level_t      tag_level;
  logic        tag_take;
  level_t      answer_level;
  logic        walk_answer;

  // count the beats of each level's fetch
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q   <= '0;
      done_q  <= '0;
      error_q <= '0;
      for (int unsigned l = 0; l < LEVELS; l++) begin
        beats_q[l] <= '0;
      end
    end else begin
      if (clear_i) begin
        done_q  <= '0;
        error_q <= '0;
      end
      if (fetch_take_i) begin
        out_q[fetch_level_i]   <= 1'b1;
        beats_q[fetch_level_i] <= '0;
      end
      if (rbeat_valid_i) begin
        beats_q[rbeat_level_i] <= beats_q[rbeat_level_i] + 1'b1;
        if (rbeat_i.error) begin
          error_q[rbeat_level_i] <= 1'b1;
        end
        if (beats_q[rbeat_level_i] == beat_count_t'(BEATS - 1)) begin
          out_q[rbeat_level_i]  <= 1'b0;
          done_q[rbeat_level_i] <= 1'b1;
        end
      end
    end
  end

  // The lines themselves go to the line store. Only the first slice of each,
  // with the major or version, is kept here for its key request, and the
  // child slot of each node as its tag request reads it.
  always_ff @(posedge clk_i) begin
    if (rbeat_valid_i && rbeat_i.beat == '0) begin
      head_q[rbeat_level_i] <= rbeat_i.data[SLICE_W-1:0];
    end
    if (child_valid_i) begin
      child_q[child_level_i] <= child_tag_i;
    end
  end

  // Ask for the key of a level once its first beat, holding the major or
  // version, has landed, so that the derivations of every missing level queue
  // together while the rest of the lines arrive.
  assign key_level = level_first(key_want_q);
  assign key_req_valid_o = |key_want_q;
  assign key_take = key_req_valid_o && key_req_ready_i;

  always_comb begin
    slice_t first_slice;
    first_slice = head_q[key_level];
    key_req_o = '{
        chain: 1'b0,
        kind: key_level == '0 ? META_BLOCK : META_NODE,
        object: (48'(key_level) << 40) | 48'(page_i >> (3 * 32'(key_level))),
        epoch: 64'(first_slice[63:7])
    };
    if (key_level == '0) begin
      key_req_o.object = 48'(page_i);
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
      if (rbeat_valid_i && rbeat_i.beat == '0 && !rbeat_i.error && !fail_i) begin
        key_want_q[rbeat_level_i] <= 1'b1;
      end
      if (tag_take) begin
        key_want_q[tag_level] <= 1'b0;
      end
      if (fail_i || quiet_i) begin
        key_want_q <= '0;
      end
    end
  end

  // A level waits for its key from its first beat until its tag answer, also
  // while its key request or tag op is held back, because no waiter of the
  // cache counts for it then.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_asked_q <= '0;
    end else if (clear_i) begin
      key_asked_q <= '0;
    end else begin
      if (rbeat_valid_i && rbeat_i.beat == '0 && !rbeat_i.error) begin
        key_asked_q[rbeat_level_i] <= 1'b1;
      end
      if (walk_answer) begin
        key_asked_q[answer_level] <= 1'b0;
      end
    end
  end

  assign key_wait_o = |(key_asked_q & ~error_q) && !fail_i;

  // Tag requests as lines arrive, the highest level first. None is sent once
  // the walk drains, because its answer would reach the next walk. The line
  // store adds the content, epoch and nonce as it reads the line.
  always_comb begin
    for (int unsigned l = 0; l < LEVELS; l++) begin
      tag_candidates[l] = done_q[l] && !error_q[l] && !tag_sent_q[l] && !fail_i && !quiet_i;
    end
  end

  assign tag_level = level_first(tag_candidates);
  assign tag_req_valid_o = |tag_candidates;
  assign tag_take = tag_req_valid_o && tag_req_ready_i;
  assign tag_op = '{chain: 1'b0, generation: generation_i, slot: SLOT, level: tag_level};
  assign tag_level_o = tag_level;

  always_comb begin
    tag_req_o = '{
        chain: 1'b0,
        op: tag_op,
        kind: tag_level == '0 ? META_BLOCK : META_NODE,
        object: (48'(tag_level) << 40) | 48'(page_i >> (3 * 32'(tag_level))),
        epoch: '0,
        nonce: '0,
        content: '0
    };
    if (tag_level == '0) begin
      tag_req_o.object = 48'(page_i);
    end
  end

  // answers of this slot and generation only
  assign answer_op = mde_tag_op_t'(tag_answer_i.op);
  assign answer_level = answer_op.level;
  assign walk_answer = tag_answer_valid_i && !answer_op.chain && answer_op.slot == SLOT
      && answer_op.generation == generation_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_sent_q <= '0;
      tag_done_q <= '0;
      no_key_q   <= '0;
    end else begin
      if (clear_i) begin
        tag_sent_q <= '0;
        tag_done_q <= '0;
        no_key_q   <= '0;
      end
      if (tag_take) begin
        tag_sent_q[tag_level] <= 1'b1;
      end
      if (walk_answer) begin
        tag_done_q[answer_level] <= 1'b1;
        no_key_q[answer_level]   <= tag_answer_i.no_key;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (walk_answer) begin
      tag_q[answer_level] <= tag_answer_i.value;
    end
  end

  // current level
  assign ready_o = done_q[level_i] && (error_q[level_i] || tag_done_q[level_i]);
  assign error_o = error_q[level_i];
  assign no_key_o = no_key_q[level_i];
  assign tag_o = tag_q[level_i];
  assign child_tag_o = child_q[level_i];
  assign settled_o = out_q == '0 && tag_sent_q == (tag_done_q & tag_sent_q);

endmodule
