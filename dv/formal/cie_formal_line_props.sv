// Line properties at the tracker's front-end ports

module cie_formal_line_props
  import cie_pkg::*;
#(
    parameter int unsigned PROGRESS_BOUND = 64,
    parameter int unsigned QUIET_BOUND = 12,
    parameter int unsigned LINE_SLOTS = 2 * TRACKERS
) (
    input logic clk_i,
    input logic rst_ni,

    // attributed line requests
    input logic     lkp_trk_req_valid_i,
    input trk_req_t lkp_trk_req_i,

    // read lines and write completions
    input logic       trk_fe_rbeat_valid_o,
    input trk_rbeat_t trk_fe_rbeat_o,
    input logic       fe_trk_rbeat_ready_i,
    input logic       trk_fe_bline_valid_o,
    input trk_bline_t trk_fe_bline_o,
    input logic       fe_trk_bline_ready_i,

    // counter answers
    input logic        mde_trk_answer_valid_i,
    input ctr_answer_t mde_trk_answer_i,

    // requests the tracker makes of its neighbours
    input logic trk_mem_req_valid_o,
    input logic mem_trk_req_ready_i,
    input logic trk_mem_wbeat_valid_o,
    input logic mem_trk_wbeat_ready_i,
    input logic trk_pkc_lookup_valid_o,
    input logic pkc_trk_lookup_ready_i,
    input logic trk_mde_lookup_valid_o,
    input logic mde_trk_lookup_ready_i,
    input logic trk_mde_incr_valid_o,
    input logic mde_trk_incr_ready_i,
    input logic trk_mde_tag_valid_o,
    input logic mde_trk_tag_ready_i,
    input logic trk_aes_valid_o,
    input logic trk_side_valid_o,
    input logic trk_ghash_valid_o,

    // tag every verified line must carry, where the harness knows it
    input logic      tag_check_i,
    input data_tag_t tag_expect_i
);

  localparam int unsigned AGE_W = $clog2(PROGRESS_BOUND + 2);
  localparam int unsigned QUIET_W = $clog2(QUIET_BOUND + 2);

  typedef logic [LINE_SLOTS-1:0] slot_vec_t;

  // A line keeps its slot until its last read beat or its write completion
  // is taken, which can be after its tracker entry has been freed and taken
  // by a new line. Counter answers name the entry, so they go to the slot
  // that holds the entry's latest line.
  slot_vec_t open_q;
  slot_vec_t latest_q;
  slot_vec_t write_q;
  slot_vec_t ctr_read_q;
  slot_vec_t ctr_ok_q;
  slot_vec_t zero_q;
  slot_vec_t tag_ok_q;
  trk_idx_t [LINE_SLOTS-1:0] entry_q;
  axi_id_t [LINE_SLOTS-1:0] id_q;
  run_desc_t [LINE_SLOTS-1:0] desc_q;
  logic [LINE_SLOTS-1:0][AGE_W-1:0] age_q;
  slot_vec_t [LINE_SLOTS-1:0] younger_q;

  logic rbeat_take;
  logic rline_done;
  logic bline_take;
  slot_vec_t rhead;
  slot_vec_t bhead;
  logic rhead_found;
  logic bhead_found;
  run_desc_t rhead_desc;
  logic rhead_ctr_read;
  logic rhead_verified;
  logic bhead_burst_last;

  slot_vec_t insert_slot;
  logic slot_free;
  slot_vec_t answer_slot;
  slot_vec_t same_entry;

  logic tracker_step;
  logic [QUIET_W-1:0] quiet_q;

  assign rbeat_take = trk_fe_rbeat_valid_o && fe_trk_rbeat_ready_i;
  assign rline_done = rbeat_take && (trk_fe_rbeat_o.beat == beat_idx_t'(BEATS - 1));
  assign bline_take = trk_fe_bline_valid_o && fe_trk_bline_ready_i;

  // slots inserted before a slot, a column of the age matrix
  function automatic slot_vec_t earlier_of(int unsigned slot);
    slot_vec_t earlier;
    for (int unsigned other = 0; other < LINE_SLOTS; other++) begin
      earlier[other] = younger_q[other][slot];
    end
    return earlier;
  endfunction

  function automatic slot_vec_t id_match(axi_id_t id);
    slot_vec_t match;
    for (int unsigned slot = 0; slot < LINE_SLOTS; slot++) begin
      match[slot] = (id_q[slot] == id);
    end
    return match;
  endfunction

  // find the oldest open read and write line of the answered IDs
  always_comb begin
    rhead = '0;
    bhead = '0;
    for (int unsigned slot = 0; slot < LINE_SLOTS; slot++) begin
      if (open_q[slot] && !write_q[slot] && (id_q[slot] == trk_fe_rbeat_o.id) && !(|(earlier_of(
              slot
          ) & open_q & ~write_q & id_match(
              trk_fe_rbeat_o.id
          )))) begin
        rhead[slot] = 1'b1;
      end
      if (open_q[slot] && write_q[slot] && (id_q[slot] == trk_fe_bline_o.id) && !(|(earlier_of(
              slot
          ) & open_q & write_q & id_match(
              trk_fe_bline_o.id
          )))) begin
        bhead[slot] = 1'b1;
      end
    end
  end

  always_comb begin
    rhead_found = |rhead;
    bhead_found = |bhead;
    rhead_desc = '0;
    rhead_ctr_read = 1'b0;
    rhead_verified = 1'b0;
    bhead_burst_last = 1'b0;
    for (int unsigned slot = 0; slot < LINE_SLOTS; slot++) begin
      if (rhead[slot]) begin
        rhead_desc = desc_q[slot];
        rhead_ctr_read = ctr_read_q[slot];
        rhead_verified = ctr_ok_q[slot] && (zero_q[slot] || !tag_check_i || tag_ok_q[slot]);
      end
      if (bhead[slot]) begin
        bhead_burst_last = desc_q[slot].burst_last;
      end
    end
  end

  // pick the lowest free slot for a new line
  always_comb begin
    insert_slot = '0;
    slot_free   = 1'b0;
    for (int unsigned slot = 0; slot < LINE_SLOTS; slot++) begin
      if (!open_q[slot] && !slot_free) begin
        insert_slot[slot] = 1'b1;
        slot_free = 1'b1;
      end
    end
  end

  // find the latest line of the answered entry and of the inserted entry
  always_comb begin
    answer_slot = '0;
    same_entry  = '0;
    for (int unsigned slot = 0; slot < LINE_SLOTS; slot++) begin
      answer_slot[slot] = latest_q[slot] && (entry_q[slot] == mde_trk_answer_i.idx);
      same_entry[slot]  = latest_q[slot] && (entry_q[slot] == lkp_trk_req_i.req.idx);
    end
  end

  // any step the tracker takes on its own ports
  assign tracker_step = (trk_mem_req_valid_o && mem_trk_req_ready_i)
      || (trk_mem_wbeat_valid_o && mem_trk_wbeat_ready_i)
      || (trk_pkc_lookup_valid_o && pkc_trk_lookup_ready_i)
      || (trk_mde_lookup_valid_o && mde_trk_lookup_ready_i)
      || (trk_mde_incr_valid_o && mde_trk_incr_ready_i)
      || (trk_mde_tag_valid_o && mde_trk_tag_ready_i) || trk_aes_valid_o || trk_side_valid_o
      || trk_ghash_valid_o || rbeat_take || bline_take;

  // count cycles with open lines and no step
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_q <= '0;
    end else if (!(|open_q) || tracker_step) begin
      quiet_q <= '0;
    end else if (quiet_q != QUIET_W'(QUIET_BOUND + 1)) begin
      quiet_q <= quiet_q + QUIET_W'(1);
    end
  end

  // open a slot at insertion, close it at the last beat or write completion
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
      latest_q <= '0;
      write_q <= '0;
      ctr_read_q <= '0;
      ctr_ok_q <= '0;
      zero_q <= '0;
      tag_ok_q <= '0;
      age_q <= '0;
      younger_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < LINE_SLOTS; slot++) begin
        if (open_q[slot] && (age_q[slot] != AGE_W'(PROGRESS_BOUND + 1))) begin
          age_q[slot] <= age_q[slot] + AGE_W'(1);
        end
        if (mde_trk_answer_valid_i && answer_slot[slot]) begin
          ctr_ok_q[slot] <= (mde_trk_answer_i.status == CTR_OK);
          zero_q[slot]   <= (mde_trk_answer_i.major == '0) && (mde_trk_answer_i.minor == '0);
          tag_ok_q[slot] <= (mde_trk_answer_i.tag == tag_expect_i);
        end
      end
      open_q <= open_q & ~({LINE_SLOTS{rline_done}} & rhead) & ~({LINE_SLOTS{bline_take}} & bhead);
      latest_q <= latest_q & ~({LINE_SLOTS{rline_done}} & rhead)
          & ~({LINE_SLOTS{bline_take}} & bhead);
      if (lkp_trk_req_valid_i && slot_free) begin
        latest_q <= (latest_q & ~same_entry & ~({LINE_SLOTS{rline_done}} & rhead)
            & ~({LINE_SLOTS{bline_take}} & bhead)) | insert_slot;
        open_q <= (open_q & ~({LINE_SLOTS{rline_done}} & rhead)
            & ~({LINE_SLOTS{bline_take}} & bhead)) | insert_slot;
        for (int unsigned slot = 0; slot < LINE_SLOTS; slot++) begin
          if (insert_slot[slot]) begin
            write_q[slot] <= lkp_trk_req_i.req.write;
            ctr_read_q[slot] <= !lkp_trk_req_i.req.write
                && (lkp_trk_req_i.attr.policy == POLICY_CTR);
            ctr_ok_q[slot] <= 1'b0;
            zero_q[slot] <= 1'b0;
            tag_ok_q[slot] <= 1'b0;
            age_q[slot] <= '0;
            younger_q[slot] <= '0;
          end
          for (int unsigned other = 0; other < LINE_SLOTS; other++) begin
            if (insert_slot[other]) begin
              younger_q[slot][other] <= open_q[slot];
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned slot = 0; slot < LINE_SLOTS; slot++) begin
      if (lkp_trk_req_valid_i && insert_slot[slot]) begin
        entry_q[slot] <= lkp_trk_req_i.req.idx;
        id_q[slot]    <= lkp_trk_req_i.req.id;
        desc_q[slot]  <= lkp_trk_req_i.req.desc;
      end
    end
  end

  // property terms
  logic release_ok;
  logic order_ok;
  logic once_ok;
  logic slots_ok;
  logic progress_ok;
  logic step_ok;

  assign release_ok = !rbeat_take || trk_fe_rbeat_o.error || !rhead_ctr_read || rhead_verified;
  assign order_ok = (!rbeat_take || (trk_fe_rbeat_o.desc == rhead_desc))
      && (!bline_take || (trk_fe_bline_o.burst_last == bhead_burst_last));
  assign once_ok = (!rbeat_take || rhead_found) && (!bline_take || bhead_found);
  // A checker that runs out of slots can no longer follow every line.
  assign slots_ok = !lkp_trk_req_valid_i || slot_free;
  assign step_ok = (quiet_q <= QUIET_W'(QUIET_BOUND));

  always_comb begin
    progress_ok = 1'b1;
    for (int unsigned slot = 0; slot < LINE_SLOTS; slot++) begin
      if (open_q[slot] && (age_q[slot] > AGE_W'(PROGRESS_BOUND))) begin
        progress_ok = 1'b0;
      end
    end
  end

  // Helper invariants of the slot table for the induction proofs: open lines
  // form one total order, and each entry has at most one latest line.
  logic slot_table_ok;

  always_comb begin
    slot_table_ok = ((latest_q & ~open_q) == '0);
    for (int unsigned slot = 0; slot < LINE_SLOTS; slot++) begin
      if (younger_q[slot][slot]) begin
        slot_table_ok = 1'b0;
      end
      for (int unsigned other = 0; other < LINE_SLOTS; other++) begin
        if ((other != slot) && open_q[slot] && open_q[other]
            && (younger_q[slot][other] == younger_q[other][slot])) begin
          slot_table_ok = 1'b0;
        end
        if ((other != slot) && latest_q[slot] && latest_q[other]
            && (entry_q[slot] == entry_q[other])) begin
          slot_table_ok = 1'b0;
        end
      end
    end
  end

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
`ifdef FV_INVARIANTS
      assert (slot_table_ok);
`endif
`ifdef FV_RELEASE
      assert (release_ok);
`endif
`ifdef FV_ORDER
      assert (order_ok);
`endif
`ifdef FV_ONCE
      assert (once_ok);
      assert (slots_ok);
`endif
`ifdef FV_PROGRESS
      assert (step_ok);
`endif
    end
  end
`else
  // an OKAY beat of a counter-mode read line only after its counter verified
  p_line_release :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rbeat_take && !trk_fe_rbeat_o.error && rhead_ctr_read |-> rhead_verified);

  // each ID's lines answered in insertion order
  p_line_order_r :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rbeat_take |-> trk_fe_rbeat_o.desc == rhead_desc);
  p_line_order_b :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    bline_take |-> trk_fe_bline_o.burst_last == bhead_burst_last);

  // no answer without an open line of its ID
  p_line_once_r :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rbeat_take |-> rhead_found);
  p_line_once_b :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bline_take |-> bhead_found);

  // the slot table stays consistent
  p_line_slot_table :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_table_ok);

  // every inserted line has a slot to be followed in
  p_line_slots :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lkp_trk_req_valid_i |-> slot_free);

  // a step at least every QUIET_BOUND cycles while a line is open
  p_line_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) step_ok);

  // every open line answered within the bound
  p_line_progress :
  assert property (@(posedge clk_i) disable iff (!rst_ni) progress_ok);
`endif

endmodule

// In simulation a counter-mode line may wait as long as the specification's
// longest counter-mode request wait, with no tracker step in between. The
// slots beyond the entry count hold lines whose entries were freed before
// their answers left.
`ifndef FORMAL
bind cie_tracker cie_formal_line_props #(
    .PROGRESS_BOUND(cie_pkc_pkg::CTR_REQUEST_BOUND),
    .QUIET_BOUND   (cie_pkc_pkg::CTR_REQUEST_BOUND),
    .LINE_SLOTS    (cie_pkg::TRACKERS + 16)
) u_formal_line_props (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .lkp_trk_req_valid_i   (lkp_trk_req_valid_i),
    .lkp_trk_req_i         (lkp_trk_req_i),
    .trk_fe_rbeat_valid_o  (trk_fe_rbeat_valid_o),
    .trk_fe_rbeat_o        (trk_fe_rbeat_o),
    .fe_trk_rbeat_ready_i  (fe_trk_rbeat_ready_i),
    .trk_fe_bline_valid_o  (trk_fe_bline_valid_o),
    .trk_fe_bline_o        (trk_fe_bline_o),
    .fe_trk_bline_ready_i  (fe_trk_bline_ready_i),
    .mde_trk_answer_valid_i(mde_trk_answer_valid_i),
    .mde_trk_answer_i      (mde_trk_answer_i),
    .trk_mem_req_valid_o   (trk_mem_req_valid_o),
    .mem_trk_req_ready_i   (mem_trk_req_ready_i),
    .trk_mem_wbeat_valid_o (trk_mem_wbeat_valid_o),
    .mem_trk_wbeat_ready_i (mem_trk_wbeat_ready_i),
    .trk_pkc_lookup_valid_o(trk_pkc_lookup_valid_o),
    .pkc_trk_lookup_ready_i(pkc_trk_lookup_ready_i),
    .trk_mde_lookup_valid_o(trk_mde_lookup_valid_o),
    .mde_trk_lookup_ready_i(mde_trk_lookup_ready_i),
    .trk_mde_incr_valid_o  (trk_mde_incr_valid_o),
    .mde_trk_incr_ready_i  (mde_trk_incr_ready_i),
    .trk_mde_tag_valid_o   (trk_mde_tag_valid_o),
    .mde_trk_tag_ready_i   (mde_trk_tag_ready_i),
    .trk_aes_valid_o       (trk_aes_valid_o),
    .trk_side_valid_o      (trk_side_valid_o),
    .trk_ghash_valid_o     (trk_ghash_valid_o),
    .tag_check_i           (1'b0),
    .tag_expect_i          ('0)
);
`endif
