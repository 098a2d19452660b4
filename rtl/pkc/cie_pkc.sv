// Page-key cache

module cie_pkc
  import cie_pkg::*;
  import cie_pkc_pkg::*;
#(
    parameter int unsigned ENTRIES = PKC_ENTRIES
) (
    input logic clk_i,
    input logic rst_ni,

    // lookups and pins from the tracker
    input  logic        trk_pkc_lookup_valid_i,
    output logic        pkc_trk_lookup_ready_o,
    input  pkc_lookup_t trk_pkc_lookup_i,
    output logic        pkc_trk_answer_valid_o,
    output pkc_answer_t pkc_trk_answer_o,
    input  logic        trk_pkc_release_valid_i,
    input  pkc_idx_t    trk_pkc_release_entry_i,

    // key reads, data one cycle after the read
    input  logic          trk_pkc_issue_rd_valid_i,
    input  pkc_idx_t      trk_pkc_issue_rd_entry_i,
    output key256_t       pkc_trk_issue_key_o,
    input  logic          trk_pkc_data_rd_valid_i,
    input  pkc_idx_t      trk_pkc_data_rd_entry_i,
    output xts_data_key_t pkc_trk_data_key_o,

    // derivations through the key store
    output logic                         pkc_ks_derive_valid_o,
    input  logic                         ks_pkc_derive_ready_i,
    output ks_derive_req_t               pkc_ks_derive_o,
    input  gen_t           [  SLOTS-1:0] ks_pkc_gen_i,
    input  logic           [KEY_IDS-1:0] ks_pkc_xts_valid_i,
    output logic           [  SLOTS-1:0] pkc_ks_slot_pinned_o,
    input  logic                         ks_zeroize_valid_i,
    input  slot_t                        ks_zeroize_slot_i,
    input  logic                         mdu_pkc_key_valid_i,
    input  mdu_session_t                 mdu_pkc_key_i,

    // install through the AES side lane: final round key pair of K1
    output logic    pkc_aes_side_valid_o,
    input  logic    aes_pkc_side_ready_i,
    output key256_t pkc_aes_side_key_o,
    input  logic    aes_pkc_side_done_i,
    input  key256_t aes_pkc_side_final_pair_i,

    // key-wait limit
    input logic [31:0] regs_pkc_key_wait_limit_i,
    input logic        rng_pkc_stalled_i
);

  localparam int unsigned ENTRY_W = $clog2(ENTRIES);
  localparam int unsigned SLOT_SPAN = 2 ** SLOT_W;

  typedef logic [ENTRIES-1:0] entry_vec_t;
  typedef logic [SEQ_W-1:0] seq_t;

  // check the size against the pins that can be held at once
  if (ENTRIES > PKC_ENTRIES || ENTRIES < 2) begin : gen_entries_check
    $error("ENTRIES must lie between 2 and PKC_ENTRIES");
  end

  // lowest set bit of an entry vector
  function automatic pkc_idx_t first_entry(entry_vec_t vector);
    pkc_idx_t index = '0;
    for (int i = ENTRIES - 1; i >= 0; i--) begin
      if (vector[i]) begin
        index = pkc_idx_t'(i);
      end
    end
    return index;
  endfunction

  function automatic entry_vec_t entry_onehot(logic valid, pkc_idx_t index);
    entry_vec_t vector = '0;
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      vector[i] = valid && index == pkc_idx_t'(i);
    end
    return vector;
  endfunction

  // entry state, key material lives in the banks
  entry_vec_t                     entry_valid_q;
  entry_vec_t                     entry_ready_q;
  entry_vec_t                     entry_need_q;
  pkc_tag_t                       entry_tag_q         [ENTRIES];
  pin_count_t                     entry_pins_q        [ENTRIES];
  entry_vec_t                     entry_pinned;
  entry_vec_t                     entry_kill;

  // key withdrawal per slot
  gen_t           [    SLOTS-1:0] gen_q;
  logic           [SLOT_SPAN-1:0] kill_slot;

  // lookup pipeline
  logic                           lookup_ready_q;
  logic                           lookup_valid_s1_q;
  pkc_lookup_t                    lookup_s1_q;
  pkc_tag_t                       tag_s1;
  entry_vec_t                     match_s1;
  logic                           lookup_valid_s2_q;
  pkc_lookup_t                    lookup_s2_q;
  pkc_tag_t                       tag_s2_q;
  entry_vec_t                     match_s2_q;
  entry_vec_t                     match_s2;
  logic                           prev_alloc_q;
  pkc_idx_t                       prev_entry_q;
  pkc_tag_t                       prev_tag_q;
  logic                           hit_s2;
  logic                           hit_ready_s2;
  pkc_idx_t                       hit_entry_s2;
  logic                           join_s2;
  logic                           no_key_s2;
  logic                           alloc_s2;
  entry_vec_t                     free_vec;
  entry_vec_t                     evict_vec;
  pkc_idx_t                       victim_entry;

  // resolved lookup into the waiter table
  logic                           attach_valid;
  wait_state_e                    attach_state;
  pkc_idx_t                       attach_entry;
  logic                           attach_pin;

  // pins given back
  logic                           pick_unpin_valid;
  pkc_idx_t                       pick_unpin_entry;
  logic                           late_unpin_valid;
  pkc_idx_t                       late_unpin_entry;

  // derivation request and the one job in flight
  logic                           derive_valid_q;
  ks_derive_req_t                 derive_q;
  pkc_idx_t                       derive_entry_q;
  logic                           derive_live_q;
  logic                           derive_load;
  pkc_idx_t                       derive_pick;
  seq_t                           seq_q;
  logic                           outstanding_q;
  pkc_idx_t                       outstanding_entry_q;
  logic           [MDU_TAG_W-1:0] outstanding_tag_q;
  logic                           stall_seen_q;
  logic                           retry;
  logic                           result_take;

  // install through the side lane
  logic                           install_busy_q;
  logic                           install_side_q;
  logic                           install_live_q;
  pkc_idx_t                       install_entry_q;
  key256_t                        install_k1_q;
  key256_t                        install_k2_q;
  logic                           install_done;
  logic                           install_write;
  entry_vec_t                     install_onehot;

  // withdraw slots on a zeroize or on any generation change
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_q <= '0;
    end else begin
      gen_q <= ks_pkc_gen_i;
    end
  end

  always_comb begin
    kill_slot = '0;
    for (int unsigned s = 0; s < SLOTS; s++) begin
      kill_slot[s] = (ks_zeroize_valid_i && ks_zeroize_slot_i == slot_t'(s))
          || gen_q[s] != ks_pkc_gen_i[s];
    end
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      entry_kill[e]   = kill_slot[entry_tag_q[e].slot];
      entry_pinned[e] = entry_pins_q[e] != '0;
    end
  end

  // accept lookups from the cycle after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_ready_q <= 1'b0;
    end else begin
      lookup_ready_q <= 1'b1;
    end
  end

  assign pkc_trk_lookup_ready_o = lookup_ready_q;

  // stage 1: match the XTS pair of the key ID against every entry
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_valid_s1_q <= 1'b0;
    end else begin
      lookup_valid_s1_q <= trk_pkc_lookup_valid_i && lookup_ready_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (trk_pkc_lookup_valid_i && lookup_ready_q) begin
      lookup_s1_q <= trk_pkc_lookup_i;
    end
  end

  assign tag_s1 = '{
          slot: slot_t'(lookup_s1_q.key_id),
          domain: DOMAIN_XTS,
          object: '0,
          epoch: '0,
          gen: ks_pkc_gen_i[lookup_s1_q.key_id]
      };

  always_comb begin
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      match_s1[e] = entry_valid_q[e] && entry_tag_q[e] == tag_s1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_valid_s2_q <= 1'b0;
    end else begin
      lookup_valid_s2_q <= lookup_valid_s1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lookup_valid_s1_q) begin
      lookup_s2_q <= lookup_s1_q;
      tag_s2_q <= tag_s1;
      match_s2_q <= match_s1;
    end
  end

  // Stage 2: resolve. The match was taken before the previous lookup's
  // allocation, so that entry is masked out and a lookup of the same key
  // joins it instead.
  assign install_onehot = entry_onehot(install_write, install_entry_q);
  assign match_s2 = match_s2_q & entry_valid_q & ~entry_onehot(prev_alloc_q, prev_entry_q);
  assign hit_s2 = |match_s2;
  assign hit_entry_s2 = first_entry(match_s2);
  assign hit_ready_s2 = |(match_s2 & (entry_ready_q | install_onehot));
  assign join_s2 = prev_alloc_q && prev_tag_q == tag_s2_q;
  assign no_key_s2 = !ks_pkc_xts_valid_i[lookup_s2_q.key_id] || kill_slot[slot_t'(lookup_s2_q.key_id)];
  assign alloc_s2 = lookup_valid_s2_q && !no_key_s2 && !hit_s2 && !join_s2;

  // replace a free entry first, then an installed one nobody pins
  always_comb begin
    free_vec = ~entry_valid_q & ~entry_pinned;
    evict_vec = entry_valid_q & entry_ready_q & ~entry_pinned;
    victim_entry = |free_vec ? first_entry(free_vec) : first_entry(evict_vec);
  end

  always_comb begin
    attach_valid = lookup_valid_s2_q;
    attach_pin   = !no_key_s2;
    attach_entry = hit_s2 ? hit_entry_s2 : join_s2 ? prev_entry_q : victim_entry;
    if (no_key_s2) begin
      attach_state = WAIT_NO_KEY;
    end else if (hit_s2 && hit_ready_s2) begin
      attach_state = WAIT_READY;
    end else begin
      attach_state = WAIT_PENDING;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_alloc_q <= 1'b0;
      prev_entry_q <= '0;
    end else begin
      prev_alloc_q <= alloc_s2;
      if (alloc_s2) begin
        prev_entry_q <= victim_entry;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_s2) begin
      prev_tag_q <= tag_s2_q;
    end
  end

  // waiters and answers
  cie_pkc_waiters u_waiters (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .attach_valid_i    (attach_valid),
      .attach_idx_i      (lookup_s2_q.idx),
      .attach_key_id_i   (lookup_s2_q.key_id),
      .attach_state_i    (attach_state),
      .attach_entry_i    (attach_entry),
      .attach_pinned_i   (attach_pin),
      .install_valid_i   (install_write),
      .install_entry_i   (install_entry_q),
      .kill_key_i        (kill_slot[KEY_IDS-1:0]),
      .zeroize_valid_i   (ks_zeroize_valid_i),
      .zeroize_slot_i    (ks_zeroize_slot_i),
      .stalled_i         (rng_pkc_stalled_i),
      .wait_limit_i      (regs_pkc_key_wait_limit_i),
      .answer_valid_o    (pkc_trk_answer_valid_o),
      .answer_o          (pkc_trk_answer_o),
      .pick_unpin_valid_o(pick_unpin_valid),
      .pick_unpin_entry_o(pick_unpin_entry),
      .late_unpin_valid_o(late_unpin_valid),
      .late_unpin_entry_o(late_unpin_entry)
  );

  // entry flags, pins and tags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q <= '0;
      entry_ready_q <= '0;
      entry_need_q  <= '0;
      for (int unsigned e = 0; e < ENTRIES; e++) begin
        entry_pins_q[e] <= '0;
      end
    end else begin
      for (int unsigned e = 0; e < ENTRIES; e++) begin
        entry_pins_q[e] <= entry_pins_q[e]
            + pin_count_t'(attach_valid && attach_pin && attach_entry == pkc_idx_t'(e))
            - pin_count_t'(trk_pkc_release_valid_i && trk_pkc_release_entry_i == pkc_idx_t'(e))
            - pin_count_t'(pick_unpin_valid && pick_unpin_entry == pkc_idx_t'(e))
            - pin_count_t'(late_unpin_valid && late_unpin_entry == pkc_idx_t'(e));

        if (alloc_s2 && victim_entry == pkc_idx_t'(e)) begin
          entry_valid_q[e] <= 1'b1;
          entry_ready_q[e] <= 1'b0;
          entry_need_q[e]  <= 1'b1;
        end else if (entry_kill[e]) begin
          entry_valid_q[e] <= 1'b0;
          entry_ready_q[e] <= 1'b0;
          entry_need_q[e]  <= 1'b0;
        end else begin
          if (install_onehot[e]) begin
            entry_ready_q[e] <= 1'b1;
          end
          if (derive_load && derive_pick == pkc_idx_t'(e)) begin
            entry_need_q[e] <= 1'b0;
          end else if (retry && outstanding_entry_q == pkc_idx_t'(e)) begin
            entry_need_q[e] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_s2) begin
      entry_tag_q[victim_entry] <= tag_s2_q;
    end
  end

  // Issue one derivation at a time and only while the install register is
  // free, so a result always finds it empty.
  assign derive_pick = first_entry(entry_need_q);
  assign derive_load = !derive_valid_q && !outstanding_q && !install_busy_q && |entry_need_q
      && !entry_kill[derive_pick];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      derive_valid_q <= 1'b0;
      derive_live_q <= 1'b0;
      derive_entry_q <= '0;
      seq_q <= '0;
    end else begin
      if (derive_load) begin
        derive_valid_q <= 1'b1;
        derive_live_q <= 1'b1;
        derive_entry_q <= derive_pick;
        seq_q <= seq_q + 1'b1;
      end else begin
        if (pkc_ks_derive_valid_o && ks_pkc_derive_ready_i) begin
          derive_valid_q <= 1'b0;
        end
        if (entry_kill[derive_entry_q]) begin
          derive_live_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (derive_load) begin
      derive_q.slot <= entry_tag_q[derive_pick].slot;
      derive_q.xts <= 1'b1;
      derive_q.gen <= entry_tag_q[derive_pick].gen;
      derive_q.job.op <= MDU_OP_DERIVE;
      derive_q.job.blocks_m1 <= 2'd3;
      derive_q.job.tag <= {seq_q, derive_pick};
      for (int unsigned j = 0; j < 4; j++) begin
        derive_q.job.block[j] <= {
          entry_tag_q[derive_pick].domain,
          8'(j),
          entry_tag_q[derive_pick].object,
          entry_tag_q[derive_pick].epoch
        };
      end
    end
  end

  assign pkc_ks_derive_valid_o = derive_valid_q;
  assign pkc_ks_derive_o = derive_q;

  // Follow the job in the key store. A job that saw a stall may have been
  // dropped by a health alarm, so it is asked for again once the stall ends,
  // and the tag change discards a late result of the first attempt.
  assign result_take = mdu_pkc_key_valid_i && outstanding_q
      && mdu_pkc_key_i.tag == outstanding_tag_q && !entry_kill[outstanding_entry_q];
  assign retry = outstanding_q && stall_seen_q && !rng_pkc_stalled_i && !result_take
      && !entry_kill[outstanding_entry_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= 1'b0;
      outstanding_entry_q <= '0;
      outstanding_tag_q <= '0;
      stall_seen_q <= 1'b0;
    end else begin
      if (pkc_ks_derive_valid_o && ks_pkc_derive_ready_i) begin
        outstanding_q <= derive_live_q && !entry_kill[derive_entry_q];
        outstanding_entry_q <= derive_entry_q;
        outstanding_tag_q <= derive_q.job.tag;
        stall_seen_q <= rng_pkc_stalled_i;
      end else if (result_take || retry || entry_kill[outstanding_entry_q]) begin
        outstanding_q <= 1'b0;
        stall_seen_q  <= 1'b0;
      end else if (outstanding_q && rng_pkc_stalled_i) begin
        stall_seen_q <= 1'b1;
      end
    end
  end

  // install: side-lane expansion of K1, then both banks
  assign install_done  = install_busy_q && !install_side_q && aes_pkc_side_done_i;
  assign install_write = install_done && install_live_q && !entry_kill[install_entry_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      install_busy_q  <= 1'b0;
      install_side_q  <= 1'b0;
      install_live_q  <= 1'b0;
      install_entry_q <= '0;
    end else begin
      if (result_take) begin
        install_busy_q  <= 1'b1;
        install_side_q  <= 1'b1;
        install_live_q  <= 1'b1;
        install_entry_q <= outstanding_entry_q;
      end else begin
        if (pkc_aes_side_valid_o && aes_pkc_side_ready_i) begin
          install_side_q <= 1'b0;
        end
        if (install_done) begin
          install_busy_q <= 1'b0;
        end
        if (entry_kill[install_entry_q]) begin
          install_live_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (result_take) begin
      install_k1_q <= {mdu_pkc_key_i.key[0], mdu_pkc_key_i.key[1]};
      install_k2_q <= {mdu_pkc_key_i.key[2], mdu_pkc_key_i.key[3]};
    end
  end

  assign pkc_aes_side_valid_o = install_side_q;
  assign pkc_aes_side_key_o   = install_k1_q;

  // issue bank: K2
  cie_ram_1r1w #(
      .WIDTH($bits(key256_t)),
      .DEPTH(ENTRIES)
  ) u_issue_bank (
      .clk_i    (clk_i),
      .wr_en_i  (install_write),
      .wr_addr_i(install_entry_q[ENTRY_W-1:0]),
      .wr_data_i(install_k2_q),
      .rd_en_i  (trk_pkc_issue_rd_valid_i),
      .rd_addr_i(trk_pkc_issue_rd_entry_i[ENTRY_W-1:0]),
      .rd_data_o(pkc_trk_issue_key_o)
  );

  // data bank: K1 and its final round key pair
  cie_ram_1r1w #(
      .WIDTH($bits(xts_data_key_t)),
      .DEPTH(ENTRIES)
  ) u_data_bank (
      .clk_i    (clk_i),
      .wr_en_i  (install_write),
      .wr_addr_i(install_entry_q[ENTRY_W-1:0]),
      .wr_data_i({install_k1_q, aes_pkc_side_final_pair_i}),
      .rd_en_i  (trk_pkc_data_rd_valid_i),
      .rd_addr_i(trk_pkc_data_rd_entry_i[ENTRY_W-1:0]),
      .rd_data_o(pkc_trk_data_key_o)
  );

  // slots with a withdrawn entry still pinned
  always_comb begin
    pkc_ks_slot_pinned_o = '0;
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      if (!entry_valid_q[e] && entry_pinned[e]) begin
        pkc_ks_slot_pinned_o[entry_tag_q[e].slot] = 1'b1;
      end
    end
  end

endmodule
