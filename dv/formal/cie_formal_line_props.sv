// Line properties at the tracker's front-end ports

module cie_formal_line_props
  import cie_pkg::*;
#(
    parameter int unsigned PROGRESS_BOUND = 64,
    parameter int unsigned QUIET_BOUND = 12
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

  typedef logic [TRACKERS-1:0] entry_vec_t;

  entry_vec_t open_q;
  entry_vec_t write_q;
  entry_vec_t ctr_read_q;
  entry_vec_t ctr_ok_q;
  entry_vec_t zero_q;
  entry_vec_t tag_ok_q;
  axi_id_t [TRACKERS-1:0] id_q;
  run_desc_t [TRACKERS-1:0] desc_q;
  logic [TRACKERS-1:0][AGE_W-1:0] age_q;
  entry_vec_t [TRACKERS-1:0] younger_q;

  logic rbeat_take;
  logic rline_done;
  logic bline_take;
  entry_vec_t rhead;
  entry_vec_t bhead;
  logic rhead_found;
  logic bhead_found;
  run_desc_t rhead_desc;
  logic rhead_ctr_read;
  logic rhead_verified;
  logic bhead_burst_last;

  logic tracker_step;
  logic [QUIET_W-1:0] quiet_q;

  assign rbeat_take = trk_fe_rbeat_valid_o && fe_trk_rbeat_ready_i;
  assign rline_done = rbeat_take && (trk_fe_rbeat_o.beat == beat_idx_t'(BEATS - 1));
  assign bline_take = trk_fe_bline_valid_o && fe_trk_bline_ready_i;

  // find the oldest open read and write line of the answered IDs
  always_comb begin
    rhead = '0;
    bhead = '0;
    for (int unsigned entry = 0; entry < TRACKERS; entry++) begin
      if (open_q[entry] && !write_q[entry] && (id_q[entry] == trk_fe_rbeat_o.id) && !(|(earlier_of(
              entry
          ) & open_q & ~write_q & id_match(
              trk_fe_rbeat_o.id
          )))) begin
        rhead[entry] = 1'b1;
      end
      if (open_q[entry] && write_q[entry] && (id_q[entry] == trk_fe_bline_o.id) && !(|(earlier_of(
              entry
          ) & open_q & write_q & id_match(
              trk_fe_bline_o.id
          )))) begin
        bhead[entry] = 1'b1;
      end
    end
  end

  // entries inserted before an entry, a column of the age matrix
  function automatic entry_vec_t earlier_of(int unsigned entry);
    entry_vec_t earlier;
    for (int unsigned other = 0; other < TRACKERS; other++) begin
      earlier[other] = younger_q[other][entry];
    end
    return earlier;
  endfunction

  function automatic entry_vec_t id_match(axi_id_t id);
    entry_vec_t match;
    for (int unsigned entry = 0; entry < TRACKERS; entry++) begin
      match[entry] = (id_q[entry] == id);
    end
    return match;
  endfunction

  always_comb begin
    rhead_found = |rhead;
    bhead_found = |bhead;
    rhead_desc = '0;
    rhead_ctr_read = 1'b0;
    rhead_verified = 1'b0;
    bhead_burst_last = 1'b0;
    for (int unsigned entry = 0; entry < TRACKERS; entry++) begin
      if (rhead[entry]) begin
        rhead_desc = desc_q[entry];
        rhead_ctr_read = ctr_read_q[entry];
        rhead_verified = ctr_ok_q[entry] && (zero_q[entry] || !tag_check_i || tag_ok_q[entry]);
      end
      if (bhead[entry]) begin
        bhead_burst_last = desc_q[entry].burst_last;
      end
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

  // open lines at insertion, close them at their last beat or write completion
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
      write_q <= '0;
      ctr_read_q <= '0;
      ctr_ok_q <= '0;
      zero_q <= '0;
      tag_ok_q <= '0;
      age_q <= '0;
      younger_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < TRACKERS; entry++) begin
        if (open_q[entry] && (age_q[entry] != AGE_W'(PROGRESS_BOUND + 1))) begin
          age_q[entry] <= age_q[entry] + AGE_W'(1);
        end
      end
      if (mde_trk_answer_valid_i) begin
        ctr_ok_q[mde_trk_answer_i.idx] <= (mde_trk_answer_i.status == CTR_OK);
        zero_q[mde_trk_answer_i.idx] <= (mde_trk_answer_i.major == '0)
            && (mde_trk_answer_i.minor == '0);
        tag_ok_q[mde_trk_answer_i.idx] <= (mde_trk_answer_i.tag == tag_expect_i);
      end
      if (rline_done) begin
        open_q <= open_q & ~rhead;
      end
      if (bline_take) begin
        open_q <= open_q & ~bhead;
      end
      if (rline_done && bline_take) begin
        open_q <= open_q & ~rhead & ~bhead;
      end
      if (lkp_trk_req_valid_i) begin
        open_q[lkp_trk_req_i.req.idx] <= 1'b1;
        write_q[lkp_trk_req_i.req.idx] <= lkp_trk_req_i.req.write;
        ctr_read_q[lkp_trk_req_i.req.idx] <= !lkp_trk_req_i.req.write
            && (lkp_trk_req_i.attr.policy == POLICY_CTR);
        ctr_ok_q[lkp_trk_req_i.req.idx] <= 1'b0;
        zero_q[lkp_trk_req_i.req.idx] <= 1'b0;
        tag_ok_q[lkp_trk_req_i.req.idx] <= 1'b0;
        age_q[lkp_trk_req_i.req.idx] <= '0;
        for (int unsigned entry = 0; entry < TRACKERS; entry++) begin
          younger_q[entry][lkp_trk_req_i.req.idx] <= open_q[entry];
        end
        younger_q[lkp_trk_req_i.req.idx] <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (lkp_trk_req_valid_i) begin
      id_q[lkp_trk_req_i.req.idx]   <= lkp_trk_req_i.req.id;
      desc_q[lkp_trk_req_i.req.idx] <= lkp_trk_req_i.req.desc;
    end
  end

  // property terms
  logic release_ok;
  logic order_ok;
  logic once_ok;
  logic insert_busy;
  logic progress_ok;
  logic step_ok;

  assign release_ok = !rbeat_take || trk_fe_rbeat_o.error || !rhead_ctr_read || rhead_verified;
  assign order_ok = (!rbeat_take || (trk_fe_rbeat_o.desc == rhead_desc))
      && (!bline_take || (trk_fe_bline_o.burst_last == bhead_burst_last));
  assign once_ok = (!rbeat_take || rhead_found) && (!bline_take || bhead_found)
      && (!lkp_trk_req_valid_i || !insert_busy);
  // An entry may take a new line in the cycle its last answer leaves.
  assign insert_busy = open_q[lkp_trk_req_i.req.idx]
      && !(rline_done && rhead[lkp_trk_req_i.req.idx])
      && !(bline_take && bhead[lkp_trk_req_i.req.idx]);

  assign step_ok = (quiet_q <= QUIET_W'(QUIET_BOUND));

  always_comb begin
    progress_ok = 1'b1;
    for (int unsigned entry = 0; entry < TRACKERS; entry++) begin
      if (open_q[entry] && (age_q[entry] > AGE_W'(PROGRESS_BOUND))) begin
        progress_ok = 1'b0;
      end
    end
  end

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
`ifdef FV_RELEASE
      assert (release_ok);
`endif
`ifdef FV_ORDER
      assert (order_ok);
`endif
`ifdef FV_ONCE
      assert (once_ok);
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

  // no answer without an open line, no entry inserted twice
  p_line_once_r :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rbeat_take |-> rhead_found);
  p_line_once_b :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bline_take |-> bhead_found);
  p_line_once_insert :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lkp_trk_req_valid_i |-> !insert_busy);

  // a step at least every QUIET_BOUND cycles while a line is open
  p_line_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) step_ok);

  // every open line answered within the bound
  p_line_progress :
  assert property (@(posedge clk_i) disable iff (!rst_ni) progress_ok);
`endif

endmodule

// In simulation a line may wait for its key as long as the specification's
// longest key wait, with no tracker step in between.
`ifndef FORMAL
bind cie_tracker cie_formal_line_props #(
    .PROGRESS_BOUND(cie_pkc_pkg::KEY_WAIT_BOUND),
    .QUIET_BOUND   (cie_pkc_pkg::KEY_WAIT_BOUND)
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
