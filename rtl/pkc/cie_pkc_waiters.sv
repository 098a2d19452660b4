// Page-key cache lookup waiters

module cie_pkc_waiters
  import cie_pkg::*;
  import cie_pkc_pkg::*;
#(
    parameter int unsigned SLOT_SPAN = 2 ** SLOT_W
) (
    input logic clk_i,
    input logic rst_ni,

    // lookup resolved by the cache
    input logic        attach_valid_i,
    input waiter_idx_t attach_waiter_i,
    input slot_t       attach_slot_i,
    input logic        attach_ctr_i,
    input wait_state_e attach_state_i,
    input pkc_idx_t    attach_entry_i,
    input logic        attach_pinned_i,

    // entry installed, or keys withdrawn
    input logic                     install_valid_i,
    input pkc_idx_t                 install_entry_i,
    input logic     [SLOT_SPAN-1:0] kill_xts_i,
    input logic     [SLOT_SPAN-1:0] kill_ctr_i,
    input logic     [SLOT_SPAN-1:0] kill_gen_i,
    input logic                     tree_init_i,

    // key-wait limit
    input logic                    stalled_i,
    input logic [WAIT_COUNT_W-1:0] wait_limit_i,

    // answers, and pins that an error answer gives back
    output logic         answer_valid_o,
    output wait_answer_t answer_o,
    output logic         pick_unpin_valid_o,
    output pkc_idx_t     pick_unpin_entry_o,
    output logic         late_unpin_valid_o,
    output pkc_idx_t     late_unpin_entry_o
);

  localparam int unsigned LEAF_COUNT = 2 ** WAITER_W;

  logic         [     WAITERS-1:0] busy_q;
  wait_state_e                     state_q        [WAITERS];
  wait_state_e                     state_now      [WAITERS];
  slot_t                           slot_q         [WAITERS];
  logic         [     WAITERS-1:0] ctr_q;
  pkc_idx_t                        entry_q        [WAITERS];
  logic         [     WAITERS-1:0] pinned_q;
  logic         [WAIT_COUNT_W-1:0] count_q        [WAITERS];
  logic         [     WAITERS-1:0] killed;

  logic         [     WAITERS-1:0] resolved;
  logic         [     WAITERS-1:0] resolved_upper;
  logic                            pick_valid;
  waiter_idx_t                     pick_idx;
  waiter_idx_t                     last_idx_q;
  wait_state_e                     pick_state;
  pkc_status_e                     pick_status;

  logic                            answer_valid_q;
  wait_answer_t                    answer_q;
  slot_t                           answer_slot_q;
  logic                            answer_ctr_q;
  logic                            answer_killed;
  logic                            answer_init_q;

  // Apply a kill in the cycle it arrives so that a waiter picked in the same
  // cycle never leaves as READY for a withdrawn key.
  always_comb begin
    for (int unsigned i = 0; i < WAITERS; i++) begin
      killed[i] = ctr_q[i] ? kill_ctr_i[slot_q[i]] : kill_xts_i[slot_q[i]];
      state_now[i] = state_q[i];
      if (killed[i] && (state_q[i] == WAIT_PENDING || state_q[i] == WAIT_READY)) begin
        state_now[i] = WAIT_NO_KEY;
      end
      resolved[i] = busy_q[i] && state_q[i] != WAIT_PENDING;
      resolved_upper[i] = resolved[i] && waiter_idx_t'(i) > last_idx_q;
    end
  end

  // Find the lowest set bit with a tree of two-way picks, zero if none,
  // because a loop that overwrites the index maps to a chain.
  function automatic waiter_idx_t first_waiter(logic [WAITERS-1:0] vector);
    logic        [  LEAF_COUNT-1:0] leaf;
    logic        [2*LEAF_COUNT-1:0] found;
    waiter_idx_t                    index [2*LEAF_COUNT];
    leaf = LEAF_COUNT'(vector);
    found[0] = 1'b0;
    index[0] = '0;
    for (int unsigned i = 0; i < LEAF_COUNT; i++) begin
      found[LEAF_COUNT+i] = leaf[i];
      index[LEAF_COUNT+i] = leaf[i] ? waiter_idx_t'(i) : '0;
    end
    for (int unsigned n = LEAF_COUNT - 1; n >= 1; n--) begin
      found[n] = found[2*n] || found[2*n+1];
      index[n] = found[2*n] ? index[2*n] : index[2*n+1];
    end
    return index[1];
  endfunction

  // pick round robin after the last answer
  assign pick_valid = |resolved;
  assign pick_idx   = |resolved_upper ? first_waiter(resolved_upper) : first_waiter(resolved);

  assign pick_state = state_now[pick_idx];

  always_comb begin
    unique case (pick_state)
      WAIT_READY: pick_status = PKC_READY;
      WAIT_TIMEOUT: pick_status = PKC_TIMEOUT;
      default: pick_status = PKC_NO_KEY;
    endcase
  end

  // update each waiter
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q   <= '0;
      pinned_q <= '0;
      ctr_q    <= '0;
      for (int unsigned i = 0; i < WAITERS; i++) begin
        state_q[i] <= WAIT_PENDING;
        slot_q[i]  <= '0;
        entry_q[i] <= '0;
        count_q[i] <= '0;
      end
    end else begin
      for (int unsigned i = 0; i < WAITERS; i++) begin
        if (attach_valid_i && attach_waiter_i == waiter_idx_t'(i)) begin
          busy_q[i]   <= 1'b1;
          state_q[i]  <= attach_state_i;
          slot_q[i]   <= attach_slot_i;
          ctr_q[i]    <= attach_ctr_i;
          entry_q[i]  <= attach_entry_i;
          pinned_q[i] <= attach_pinned_i;
          count_q[i]  <= '0;
        end else if (busy_q[i]) begin
          if (pick_valid && pick_idx == waiter_idx_t'(i)) begin
            busy_q[i] <= 1'b0;
          end
          if (state_now[i] != state_q[i]) begin
            state_q[i] <= state_now[i];
          end else if (state_q[i] == WAIT_PENDING) begin
            if (install_valid_i && install_entry_i == entry_q[i]) begin
              state_q[i] <= WAIT_READY;
            end else if (count_q[i] > wait_limit_i) begin
              state_q[i] <= WAIT_TIMEOUT;
            end else if (stalled_i && count_q[i] != '1) begin
              count_q[i] <= count_q[i] + 1'b1;
            end
          end
        end
      end
    end
  end

  // register the answer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      answer_valid_q <= 1'b0;
      answer_q <= '0;
      answer_slot_q <= '0;
      answer_ctr_q <= 1'b0;
      answer_init_q <= 1'b0;
      last_idx_q <= '0;
    end else begin
      answer_valid_q <= pick_valid;
      answer_init_q  <= tree_init_i && pick_valid;
      if (pick_valid) begin
        answer_q <= '{waiter: pick_idx, status: pick_status, entry: entry_q[pick_idx]};
        answer_slot_q <= slot_q[pick_idx];
        answer_ctr_q <= ctr_q[pick_idx];
        last_idx_q <= pick_idx;
      end
    end
  end

  // give back the pin of an error answer
  assign pick_unpin_valid_o = pick_valid && pinned_q[pick_idx] && pick_state != WAIT_READY;
  assign pick_unpin_entry_o = entry_q[pick_idx];

  // A READY answer that leaves in the cycle its key is withdrawn turns into
  // NO_KEY, because the client may not see the withdrawal against this entry.
  // The cache takes a tree initialization a cycle late, and the answer keeps
  // its own copy of it, because the cache's copy fans out to every entry.
  assign answer_killed = answer_valid_q && answer_q.status == PKC_READY && (answer_ctr_q
      ? kill_gen_i[answer_slot_q] || answer_init_q : kill_xts_i[answer_slot_q]);

  always_comb begin
    answer_o = answer_q;
    if (answer_killed) begin
      answer_o.status = PKC_NO_KEY;
    end
  end

  assign answer_valid_o = answer_valid_q;
  assign late_unpin_valid_o = answer_killed;
  assign late_unpin_entry_o = answer_q.entry;

endmodule
