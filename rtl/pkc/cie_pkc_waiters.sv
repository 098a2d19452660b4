// Page-key cache lookup waiters

module cie_pkc_waiters
  import cie_pkg::*;
  import cie_pkc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // lookup resolved by the cache
    input logic        attach_valid_i,
    input trk_idx_t    attach_idx_i,
    input key_id_t     attach_key_id_i,
    input wait_state_e attach_state_i,
    input pkc_idx_t    attach_entry_i,
    input logic        attach_pinned_i,

    // entry installed, or keys withdrawn
    input logic                   install_valid_i,
    input pkc_idx_t               install_entry_i,
    input logic     [KEY_IDS-1:0] kill_key_i,
    input logic                   zeroize_valid_i,
    input slot_t                  zeroize_slot_i,

    // key-wait limit
    input logic                    stalled_i,
    input logic [WAIT_COUNT_W-1:0] wait_limit_i,

    // answers, and pins that an error answer gives back
    output logic        answer_valid_o,
    output pkc_answer_t answer_o,
    output logic        pick_unpin_valid_o,
    output pkc_idx_t    pick_unpin_entry_o,
    output logic        late_unpin_valid_o,
    output pkc_idx_t    late_unpin_entry_o
);

  logic        [    TRACKERS-1:0] busy_q;
  wait_state_e                    state_q         [TRACKERS];
  wait_state_e                    state_now       [TRACKERS];
  key_id_t                        key_id_q        [TRACKERS];
  pkc_idx_t                       entry_q         [TRACKERS];
  logic        [    TRACKERS-1:0] pinned_q;
  logic        [WAIT_COUNT_W-1:0] count_q         [TRACKERS];

  logic        [    TRACKERS-1:0] resolved;
  logic        [    TRACKERS-1:0] resolved_upper;
  logic                           pick_valid;
  trk_idx_t                       pick_idx;
  trk_idx_t                       last_idx_q;
  wait_state_e                    pick_state;
  pkc_status_e                    pick_status;

  logic                           answer_valid_q;
  pkc_answer_t                    answer_q;
  key_id_t                        answer_key_id_q;
  logic                           answer_zeroized;

  // Apply a kill in the cycle it arrives so that a waiter picked in the same
  // cycle never leaves as READY for a withdrawn key.
  always_comb begin
    for (int unsigned i = 0; i < TRACKERS; i++) begin
      state_now[i] = state_q[i];
      if (kill_key_i[key_id_q[i]] && (state_q[i] == WAIT_PENDING || state_q[i] == WAIT_READY)) begin
        state_now[i] = WAIT_NO_KEY;
      end
      resolved[i] = busy_q[i] && state_q[i] != WAIT_PENDING;
      resolved_upper[i] = resolved[i] && trk_idx_t'(i) > last_idx_q;
    end
  end

  // pick round robin after the last answer
  always_comb begin
    pick_valid = 1'b0;
    pick_idx   = '0;
    for (int i = TRACKERS - 1; i >= 0; i--) begin
      if (resolved[i]) begin
        pick_valid = 1'b1;
        pick_idx   = trk_idx_t'(i);
      end
    end
    for (int i = TRACKERS - 1; i >= 0; i--) begin
      if (resolved_upper[i]) begin
        pick_idx = trk_idx_t'(i);
      end
    end
  end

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
      for (int unsigned i = 0; i < TRACKERS; i++) begin
        state_q[i]  <= WAIT_PENDING;
        key_id_q[i] <= '0;
        entry_q[i]  <= '0;
        count_q[i]  <= '0;
      end
    end else begin
      for (int unsigned i = 0; i < TRACKERS; i++) begin
        if (attach_valid_i && attach_idx_i == trk_idx_t'(i)) begin
          busy_q[i]   <= 1'b1;
          state_q[i]  <= attach_state_i;
          key_id_q[i] <= attach_key_id_i;
          entry_q[i]  <= attach_entry_i;
          pinned_q[i] <= attach_pinned_i;
          count_q[i]  <= '0;
        end else if (busy_q[i]) begin
          if (pick_valid && pick_idx == trk_idx_t'(i)) begin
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
      answer_key_id_q <= '0;
      last_idx_q <= '0;
    end else begin
      answer_valid_q <= pick_valid;
      if (pick_valid) begin
        answer_q <= '{idx: pick_idx, status: pick_status, entry: entry_q[pick_idx]};
        answer_key_id_q <= key_id_q[pick_idx];
        last_idx_q <= pick_idx;
      end
    end
  end

  // give back the pin of an error answer
  assign pick_unpin_valid_o = pick_valid && pinned_q[pick_idx] && pick_state != WAIT_READY;
  assign pick_unpin_entry_o = entry_q[pick_idx];

  // A READY answer that leaves in the cycle of its key's zeroize turns into
  // NO_KEY, because the tracker may not see the zeroize against this entry.
  assign answer_zeroized = answer_valid_q && answer_q.status == PKC_READY && zeroize_valid_i
      && zeroize_slot_i == slot_t'(answer_key_id_q);

  always_comb begin
    answer_o = answer_q;
    if (answer_zeroized) begin
      answer_o.status = PKC_NO_KEY;
    end
  end

  assign answer_valid_o = answer_valid_q;
  assign late_unpin_valid_o = answer_zeroized;
  assign late_unpin_entry_o = answer_q.entry;

endmodule
