// Page-key cache derivation job

module cie_pkc_derive
  import cie_pkg::*;
  import cie_pkc_pkg::*;
#(
    parameter int unsigned ENTRIES   = PKC_ENTRIES,
    parameter int unsigned SLOT_SPAN = 2 ** SLOT_W
) (
    input logic clk_i,
    input logic rst_ni,

    // candidate from the queues
    input logic                   candidate_valid_i,
    input pkc_idx_t               candidate_entry_i,
    input logic     [ENTRIES-1:0] candidate_onehot_i,
    input logic                   load_i,

    // entry state
    input pkc_tag_t [  ENTRIES-1:0] entry_tag_i,
    input logic     [  ENTRIES-1:0] entry_ctr_i,
    input logic     [  ENTRIES-1:0] entry_again_i,
    input logic     [  ENTRIES-1:0] entry_kill_i,
    input gen_t     [SLOT_SPAN-1:0] gen_span_i,
    input logic     [SLOT_SPAN-1:0] gen_moved_i,

    // request to the key store and its result from the masked unit
    output logic                           pkc_ks_derive_valid_o,
    input  logic                           ks_pkc_derive_ready_i,
    output ks_derive_req_t                 pkc_ks_derive_o,
    input  logic                           mdu_pkc_key_valid_i,
    input  logic           [MDU_TAG_W-1:0] mdu_pkc_key_tag_i,
    input  logic                           rng_pkc_stalled_i,
    input  logic                           install_free_i,

    // job state for the cache
    output logic     free_o,
    output logic     result_take_o,
    output logic     retry_o,
    output pkc_idx_t outstanding_entry_o,
    output logic     key_miss_o
);

  typedef logic [SEQ_W-1:0] seq_t;

  logic                           derive_valid_q;
  ks_derive_req_t                 derive_q;
  pkc_idx_t                       derive_entry_q;
  logic                           derive_live_q;
  logic                           derive_ctr;
  pkc_tag_t                       pick_tag;
  gen_t                           pick_gen;
  logic                           key_miss_q;
  seq_t                           seq_q;
  logic                           outstanding_q;
  pkc_idx_t                       outstanding_entry_q;
  logic           [MDU_TAG_W-1:0] outstanding_tag_q;
  logic                           stall_seen_q;
  logic                           moved_seen_q;
  logic                           retry;
  logic                           result_match;
  logic                           result_take;

  // read the candidate's entry through its one-hot vector
  always_comb begin
    pick_tag = '0;
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      pick_tag =
          pkc_tag_t'(pick_tag | (entry_tag_i[e] & {$bits(pkc_tag_t) {candidate_onehot_i[e]}}));
    end
    pick_gen = gen_span_i[pick_tag.slot];
  end

  assign derive_ctr = |(entry_ctr_i & candidate_onehot_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      derive_valid_q <= 1'b0;
      derive_live_q <= 1'b0;
      derive_entry_q <= '0;
      seq_q <= '0;
      key_miss_q <= 1'b0;
    end else begin
      key_miss_q <= load_i && !(|(entry_again_i & candidate_onehot_i));
      if (load_i) begin
        derive_valid_q <= 1'b1;
        derive_live_q <= !(|(entry_kill_i & candidate_onehot_i));
        derive_entry_q <= candidate_entry_i;
        seq_q <= seq_q + 1'b1;
      end else begin
        if (pkc_ks_derive_valid_o && ks_pkc_derive_ready_i) begin
          derive_valid_q <= 1'b0;
        end
        if (entry_kill_i[derive_entry_q]) begin
          derive_live_q <= 1'b0;
        end
      end
    end
  end

  // A counter-mode key takes two blocks of W_C, an XTS pair four of W_X. The
  // request is loaded from every candidate, because the unit is idle then and
  // only a loaded candidate raises the valid.
  always_ff @(posedge clk_i) begin
    if (candidate_valid_i) begin
      derive_q.slot <= pick_tag.slot;
      derive_q.xts <= !derive_ctr;
      derive_q.gen <= pick_gen;
      derive_q.job.op <= MDU_OP_DERIVE;
      derive_q.job.blocks_m1 <= derive_ctr ? 2'd1 : 2'd3;
      derive_q.job.tag <= {seq_q, candidate_entry_i};
      for (int unsigned j = 0; j < 4; j++) begin
        derive_q.job.block[j] <= {pick_tag.domain, 8'(j), pick_tag.object, pick_tag.epoch};
      end
    end
  end

  // the miss count takes its event from a register, a cycle after the load
  assign pkc_ks_derive_valid_o = derive_valid_q;
  assign pkc_ks_derive_o = derive_q;

  // Follow the job in the key store. A job that saw a stall may have been
  // dropped by a health alarm, and one whose slot changed generation was
  // dropped or aborted by the key store, so either is asked for again. The
  // tag change discards a late result of the first attempt.
  assign result_match = mdu_pkc_key_valid_i && outstanding_q
      && mdu_pkc_key_tag_i == outstanding_tag_q && !entry_kill_i[outstanding_entry_q];
  assign result_take = result_match && install_free_i;

  // The next job starts while the previous key is installed. A result that
  // still finds the install register busy is derived again rather than held,
  // which only happens when an install outlasts a whole derivation.
  assign retry = outstanding_q && !result_take && !entry_kill_i[outstanding_entry_q]
      && (result_match || moved_seen_q || (stall_seen_q && !rng_pkc_stalled_i));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= 1'b0;
      outstanding_entry_q <= '0;
      outstanding_tag_q <= '0;
      stall_seen_q <= 1'b0;
    end else begin
      if (pkc_ks_derive_valid_o && ks_pkc_derive_ready_i) begin
        outstanding_q <= derive_live_q && !entry_kill_i[derive_entry_q];
        outstanding_entry_q <= derive_entry_q;
        outstanding_tag_q <= derive_q.job.tag;
        stall_seen_q <= rng_pkc_stalled_i;
      end else if (result_take || retry || entry_kill_i[outstanding_entry_q]) begin
        outstanding_q <= 1'b0;
        stall_seen_q  <= 1'b0;
      end else if (outstanding_q && rng_pkc_stalled_i) begin
        stall_seen_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      moved_seen_q <= 1'b0;
    end else if (load_i) begin
      moved_seen_q <= 1'b0;
    end else if ((derive_valid_q || outstanding_q) && gen_moved_i[derive_q.slot]) begin
      moved_seen_q <= 1'b1;
    end
  end

  // free for a load once the running job has handed over its result
  assign free_o = !derive_valid_q && !outstanding_q;
  assign result_take_o = result_take;
  assign retry_o = retry;
  assign outstanding_entry_o = outstanding_entry_q;
  assign key_miss_o = key_miss_q;

endmodule
