// Page-key cache checker

// verilator lint_off SYNCASYNCNET
// The checker samples the reset synchronously to disable its properties.

module cie_pkc_checker
  import cie_pkg::*;
#(
    parameter  int unsigned ENTRIES = PKC_ENTRIES,
    localparam int unsigned COUNT_W = $clog2(ENTRIES) + 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic trk_pkc_lookup_valid_i,
    input logic pkc_trk_lookup_ready_o,
    input trk_idx_t trk_pkc_lookup_idx_i,
    input logic pkc_trk_answer_valid_o,
    input pkc_answer_t pkc_trk_answer_o,
    input logic trk_pkc_release_valid_i,
    input pkc_idx_t trk_pkc_release_entry_i,
    input logic pkc_ks_derive_valid_o,
    input logic ks_pkc_derive_ready_i,
    input ks_derive_req_t pkc_ks_derive_o,
    input logic pkc_aes_side_valid_o,
    input logic aes_pkc_side_ready_i,
    input logic [ENTRIES-1:0] entry_valid_q,
    input logic [ENTRIES-1:0] entry_ready_q,
    input logic [ENTRIES-1:0] entry_pinned,
    input logic [ENTRIES-1:0] free_vec,
    input logic [ENTRIES-1:0] evict_vec,
    input logic [ENTRIES-1:0] entry_need_q,
    input logic [ENTRIES-1:0] entry_again_q,
    input logic derive_load,
    input logic [ENTRIES-1:0] candidate_onehot,
    input cie_pkc_pkg::pkc_tag_t [ENTRIES-1:0] entry_tag_q,
    input logic attach_valid,
    input cie_pkc_pkg::waiter_idx_t attach_waiter,
    input cie_pkc_pkg::pkc_tag_t attach_tag,
    input logic waiter_answer_valid,
    input cie_pkc_pkg::wait_answer_t waiter_answer,
    input logic alloc_s2,
    input logic lookup_valid_s2_q,
    input logic [ENTRIES-1:0] match_s2,
    input pkc_idx_t victim_entry,
    input logic victim_found,
    input logic [ENTRIES-1:0] entry_kill,
    input logic [ENTRIES-1:0] entry_ctr_q,
    input logic mde_tree_init_i,
    input logic ks_zeroize_valid_i,
    input logic pkc_cnt_key_miss_o,
    input logic mde_tag_req_valid_i,
    input logic tag_mde_req_ready_o,
    input logic tag_mde_answer_valid_o,
    input logic aes_pkc_side_valid_i,
    input logic [AES_SIDE_TAG_W-cie_pkc_pkg::TAG_SLOT_W-2:0] side_tag_upper,
    input logic ghash_pkc_valid_i,
    input logic ghash_side,
    input logic [GHASH_TAG_W-cie_pkc_pkg::TAG_SLOT_W-2:0] ghash_tag_upper,
    input logic [ENTRIES-1:0] reserved_vec,
    input logic upper_s2,
    input logic prefetch_take,
    input logic key_mde_req_ready_o,
    input logic [COUNT_W-1:0] order_count,
    input logic [COUNT_W-1:0] chain_count
);

  // Simulation starts flops at random values and an asynchronous reset held from
  // time zero takes effect only at the first edge, so reset checks start one edge in.
  bit reset_held_q = 1'b0;

  logic lookup_accept;
  logic [TRACKERS-1:0] asked_q;
  logic answer_ready;
  logic tag_accept;
  logic [7:0] tags_open_q;
  cie_pkc_pkg::pkc_tag_t asked_tag_q[cie_pkc_pkg::WAITERS];
  logic [ENTRIES-1:0] waiting_ok;

  always @(posedge clk_i) begin
    reset_held_q <= !rst_ni;
  end

  assign lookup_accept = trk_pkc_lookup_valid_i && pkc_trk_lookup_ready_o;
  assign answer_ready  = pkc_trk_answer_valid_o && pkc_trk_answer_o.status == PKC_READY;

  // lookups waiting for their answer, per tracker index
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      asked_q <= '0;
    end else begin
      for (int unsigned i = 0; i < TRACKERS; i++) begin
        if (lookup_accept && trk_pkc_lookup_idx_i == trk_idx_t'(i)) begin
          asked_q[i] <= 1'b1;
        end else if (pkc_trk_answer_valid_o && pkc_trk_answer_o.idx == trk_idx_t'(i)) begin
          asked_q[i] <= 1'b0;
        end
      end
    end
  end

  // waiting keys that may give up their entry, without the search's pick mask
  assign waiting_ok = entry_valid_q & ~entry_ready_q & entry_need_q & ~entry_again_q
      & ~entry_pinned;

  // key each waiter asked for
  always_ff @(posedge clk_i) begin
    if (attach_valid) begin
      asked_tag_q[attach_waiter] <= attach_tag;
    end
  end

  // tag requests without their answer
  assign tag_accept = mde_tag_req_valid_i && tag_mde_req_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tags_open_q <= '0;
    end else begin
      tags_open_q <= tags_open_q + 8'(tag_accept) - 8'(tag_mde_answer_valid_o);
    end
  end

  // quiet in reset
  assert property (@(posedge clk_i) reset_held_q && !rst_ni |-> !pkc_trk_lookup_ready_o
      && !pkc_trk_answer_valid_o && !pkc_ks_derive_valid_o && !pkc_aes_side_valid_o
      && !tag_mde_answer_valid_o)
  else $error("ready or valid high in reset");

  // one answer per lookup
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lookup_accept |-> !asked_q[trk_pkc_lookup_idx_i])
  else $error("second lookup of a tracker index before its answer");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pkc_trk_answer_valid_o |-> asked_q[pkc_trk_answer_o.idx])
  else $error("answer without a lookup");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pkc_trk_answer_valid_o |-> pkc_trk_answer_o.status != PKC_RESERVED)
  else $error("answer with the reserved status");

  // a READY answer pins a live, installed entry
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      answer_ready |-> int'(pkc_trk_answer_o.entry) < ENTRIES
      && entry_pinned[pkc_trk_answer_o.entry])
  else $error("READY answer for an entry without a pin");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      answer_ready |-> entry_valid_q[pkc_trk_answer_o.entry]
      && entry_ready_q[pkc_trk_answer_o.entry])
  else $error("READY answer for an invalidated or uninstalled entry");

  // release only what is pinned
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      trk_pkc_release_valid_i |-> int'(trk_pkc_release_entry_i) < ENTRIES
      && entry_pinned[trk_pkc_release_entry_i])
  else $error("release of an entry without a pin");

  // The hit check reads entry state through the match as a one-hot vector.
  assert property (@(posedge clk_i) disable iff (!rst_ni) lookup_valid_s2_q |-> $onehot0(match_s2))
  else $error("lookup matched more than one entry");

  // A READY answer names an entry that holds the key its waiter asked for.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      waiter_answer_valid && waiter_answer.status == PKC_READY
      |-> entry_tag_q[waiter_answer.entry] == asked_tag_q[waiter_answer.waiter])
  else $error("READY answer for an entry that holds another key");

  // replacement takes a free or installed entry, or a waiting key that nothing pins
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_s2 |-> free_vec[victim_entry] || evict_vec[victim_entry] || waiting_ok[victim_entry])
  else $error("allocation without an unpinned victim");

  // a waiting key gives up its entry only before its derivation starts
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_s2 && entry_valid_q[victim_entry] && !entry_ready_q[victim_entry]
      |-> entry_need_q[victim_entry] && !entry_again_q[victim_entry]
      && !(derive_load && candidate_onehot[victim_entry]))
  else $error("allocation of an entry whose key is being derived");

  // Every waiter holds at most one pin, and the waiters fit in the shared
  // entries, so an allocation always finds a victim.
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
      entry_pinned
  ) <= cie_pkc_pkg::WAITERS)
  else $error("more entries pinned than there are waiters");

  // the victim found a cycle ahead is still free or evictable when it is used
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_s2 |-> victim_found)
  else $error("allocation before the victim search found an entry");

  // the victim search's own pins never miss a pin the entry holds
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_s2 |-> !entry_pinned[victim_entry])
  else $error("allocation of a pinned entry");

  // requests hold until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pkc_ks_derive_valid_o && !ks_pkc_derive_ready_i |=> pkc_ks_derive_valid_o
      && $stable(
      pkc_ks_derive_o
  ))
  else $error("derivation request changed before it was taken");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pkc_ks_derive_valid_o |-> pkc_ks_derive_o.job.op == MDU_OP_DERIVE
      && pkc_ks_derive_o.job.blocks_m1 == (pkc_ks_derive_o.xts ? 2'd3 : 2'd1))
  else $error("derivation request that is neither a four-block XTS pair nor a two-block key");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pkc_ks_derive_valid_o && !pkc_ks_derive_o.xts |-> pkc_ks_derive_o.job.block[0][127:120]
      inside {8'h10, 8'h20, 8'h21})
  else $error("counter-mode derivation with a domain other than 0x10, 0x20 or 0x21");

  // a miss is counted in the first cycle of its derivation request
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pkc_cnt_key_miss_o |-> pkc_ks_derive_valid_o && !$past(
      pkc_ks_derive_valid_o
  ))
  else $error("key miss counted without a new derivation request");

  // page keys and lower tree keys stay out of the reserved share
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_s2 && !upper_s2 |-> !reserved_vec[victim_entry])
  else $error("allocation outside the upper tree levels took a reserved entry");

  // each entry is listed at most once in either derivation queue
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      int'(order_count) <= ENTRIES && int'(chain_count) <= ENTRIES)
  else $error("derivation queue holds more numbers than entries");

  // a prefetch is taken only when offered
  assert property (@(posedge clk_i) disable iff (!rst_ni) prefetch_take |-> key_mde_req_ready_o)
  else $error("prefetch taken while the port was not ready");

  // XTS pairs stay across a tree initialization
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mde_tree_init_i && !ks_zeroize_valid_i |-> (entry_kill & ~entry_ctr_q) == '0)
  else $error("tree initialization withdrew an XTS pair");

  // results come back with the tags the cache gave them
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aes_pkc_side_valid_i |-> side_tag_upper == '0)
  else $error("side-lane result with a tag the cache never issued");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ghash_pkc_valid_i |-> ghash_side && ghash_tag_upper == '0)
  else $error("GHASH result for the cache from the data port or with a foreign tag");

  // tag answers leave one per request, in order
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tag_mde_answer_valid_o |-> tags_open_q != '0 || tag_accept)
  else $error("tag answer without a request");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pkc_aes_side_valid_o && !aes_pkc_side_ready_i |=> pkc_aes_side_valid_o)
  else $error("side-lane install dropped before it was granted");

endmodule

bind cie_pkc cie_pkc_checker #(
    .ENTRIES(ENTRIES)
) u_pkc_checker (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .trk_pkc_lookup_valid_i (trk_pkc_lookup_valid_i),
    .pkc_trk_lookup_ready_o (pkc_trk_lookup_ready_o),
    .trk_pkc_lookup_idx_i   (trk_pkc_lookup_i.idx),
    .pkc_trk_answer_valid_o (pkc_trk_answer_valid_o),
    .pkc_trk_answer_o       (pkc_trk_answer_o),
    .trk_pkc_release_valid_i(trk_pkc_release_valid_i),
    .trk_pkc_release_entry_i(trk_pkc_release_entry_i),
    .pkc_ks_derive_valid_o  (pkc_ks_derive_valid_o),
    .ks_pkc_derive_ready_i  (ks_pkc_derive_ready_i),
    .pkc_ks_derive_o        (pkc_ks_derive_o),
    .pkc_aes_side_valid_o   (pkc_aes_side_valid_o),
    .aes_pkc_side_ready_i   (aes_pkc_side_ready_i),
    .entry_valid_q          (entry_valid_q),
    .entry_ready_q          (entry_ready_q),
    .entry_pinned           (entry_pinned),
    .free_vec               (free_vec),
    .evict_vec              (evict_vec),
    .entry_need_q           (entry_need_q),
    .entry_again_q          (entry_again_q),
    .derive_load            (derive_load),
    .candidate_onehot       (candidate_onehot),
    .entry_tag_q            (entry_tag_q),
    .attach_valid           (attach_valid),
    .attach_waiter          (waiter_s2_q),
    .attach_tag             (tag_s2_q),
    .waiter_answer_valid    (waiter_answer_valid),
    .waiter_answer          (waiter_answer),
    .alloc_s2               (alloc_s2),
    .lookup_valid_s2_q      (lookup_valid_s2_q),
    .match_s2               (match_s2),
    .victim_entry           (victim_entry),
    .victim_found           (upper_room ? upper_victim_q.found : shared_victim_q.found),
    .entry_kill             (entry_kill),
    .entry_ctr_q            (entry_ctr_q),
    .mde_tree_init_i        (tree_init_q),
    .ks_zeroize_valid_i     (ks_zeroize_valid_i),
    .pkc_cnt_key_miss_o     (pkc_cnt_key_miss_o),
    .mde_tag_req_valid_i    (mde_tag_req_valid_i),
    .tag_mde_req_ready_o    (tag_mde_req_ready_o),
    .tag_mde_answer_valid_o (tag_mde_answer_valid_o),
    .aes_pkc_side_valid_i   (aes_pkc_side_valid_i),
    .side_tag_upper         (aes_pkc_side_tag_i[AES_SIDE_TAG_W-1:cie_pkc_pkg::TAG_SLOT_W+1]),
    .ghash_pkc_valid_i      (ghash_pkc_valid_i),
    .ghash_side             (ghash_pkc_result_i.side),
    .ghash_tag_upper        (ghash_pkc_result_i.tag[GHASH_TAG_W-1:cie_pkc_pkg::TAG_SLOT_W+1]),
    .reserved_vec           (reserved_vec),
    .upper_s2               (upper_s2),
    .prefetch_take          (prefetch_take),
    .key_mde_req_ready_o    (key_mde_req_ready_o),
    .order_count            (order_count),
    .chain_count            (chain_count)
);
