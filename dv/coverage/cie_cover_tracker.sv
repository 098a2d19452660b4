// Cover points of the tracker entries

module cie_cover_tracker
  import cie_pkg::*;
  import cie_tracker_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                      reserve,
    input trk_idx_t                  trk_fe_alloc_idx_o,
    input trk_vec_t                  entry_free,
    input logic                      lkp_trk_req_valid_i,
    // only the index and ID of a request are used
    /* verilator lint_off UNUSEDSIGNAL */
    input trk_req_t                  lkp_trk_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input entry_ctl_t [TRACKERS-1:0] entry_ctl
);

  // entries in use, and the AXI ID of each inserted request
  trk_vec_t                in_use;
  trk_vec_t                has_id;
  axi_id_t  [TRACKERS-1:0] entry_id;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_use   <= '0;
      has_id   <= '0;
      entry_id <= '0;
    end else begin
      in_use <= in_use & ~entry_free;
      has_id <= has_id & ~entry_free;
      if (reserve) in_use[trk_fe_alloc_idx_o] <= 1'b1;
      if (lkp_trk_req_valid_i) begin
        has_id[lkp_trk_req_i.req.idx]   <= 1'b1;
        entry_id[lkp_trk_req_i.req.idx] <= lkp_trk_req_i.req.id;
      end
    end
  end

  cp_every_entry_in_use :
  cover property (@(posedge clk_i) rst_ni && &in_use);

  // lines already waiting on the ID of a new request
  int unsigned same_id_lines;

  always_comb begin
    same_id_lines = 0;
    for (int entry = 0; entry < TRACKERS; entry++) begin
      if (has_id[entry] && !entry_free[entry] && entry_id[entry] == lkp_trk_req_i.req.id) begin
        same_id_lines++;
      end
    end
  end

  cp_id_chain_over_four_lines :
  cover property (@(posedge clk_i) rst_ni && lkp_trk_req_valid_i && same_id_lines >= 4);

  // same-line hazards
  logic read_behind_write;
  logic write_behind_read;
  logic read_behind_read;

  always_comb begin
    read_behind_write = 1'b0;
    write_behind_read = 1'b0;
    read_behind_read  = 1'b0;
    for (int entry = 0; entry < TRACKERS; entry++) begin
      if (entry_ctl[entry].inserted && entry_ctl[entry].line_pred_valid) begin
        if (!entry_ctl[entry].write && !entry_ctl[entry].line_pred_read) read_behind_write = 1'b1;
        if (entry_ctl[entry].write && entry_ctl[entry].line_pred_read) write_behind_read = 1'b1;
        if (!entry_ctl[entry].write && entry_ctl[entry].line_pred_read) read_behind_read = 1'b1;
      end
    end
  end

  cp_read_waits_behind_write :
  cover property (@(posedge clk_i) rst_ni && read_behind_write);
  cp_write_waits_behind_read :
  cover property (@(posedge clk_i) rst_ni && write_behind_read);
  cp_reads_overlap_on_line :
  cover property (@(posedge clk_i) rst_ni && read_behind_read);

  // Keep each control flag of the cycle before a reset. The entry flags are
  // reset asynchronously, so they read zero at the first edge in reset.
  entry_ctl_t flags_any;
  entry_ctl_t flags_prev;
  logic       rst_prev;
  logic       reset_edge;

  always_comb begin
    flags_any = '0;
    for (int entry = 0; entry < TRACKERS; entry++) flags_any |= entry_ctl[entry];
  end

  always_ff @(posedge clk_i) begin
    flags_prev <= flags_any;
    rst_prev   <= rst_ni;
  end

  assign reset_edge = !rst_ni && rst_prev;

  // reset with an entry holding each control flag
  cp_reset_with_inserted :
  cover property (@(posedge clk_i) reset_edge && flags_prev.inserted);
  cp_reset_with_write :
  cover property (@(posedge clk_i) reset_edge && flags_prev.write);
  cp_reset_with_xts :
  cover property (@(posedge clk_i) reset_edge && flags_prev.xts);
  cp_reset_with_no_mem :
  cover property (@(posedge clk_i) reset_edge && flags_prev.no_mem);
  cp_reset_with_error :
  cover property (@(posedge clk_i) reset_edge && flags_prev.error);
  cp_reset_with_wdata_done :
  cover property (@(posedge clk_i) reset_edge && flags_prev.wdata_done);
  cp_reset_with_partial :
  cover property (@(posedge clk_i) reset_edge && flags_prev.partial);
  cp_reset_with_started :
  cover property (@(posedge clk_i) reset_edge && flags_prev.started);
  cp_reset_with_mem_done :
  cover property (@(posedge clk_i) reset_edge && flags_prev.mem_done);
  cp_reset_with_released :
  cover property (@(posedge clk_i) reset_edge && flags_prev.released);
  cp_reset_with_head :
  cover property (@(posedge clk_i) reset_edge && flags_prev.head);
  cp_reset_with_picked :
  cover property (@(posedge clk_i) reset_edge && flags_prev.picked);
  cp_reset_with_responded :
  cover property (@(posedge clk_i) reset_edge && flags_prev.responded);
  cp_reset_with_id_tail :
  cover property (@(posedge clk_i) reset_edge && flags_prev.id_tail);
  cp_reset_with_id_succ_valid :
  cover property (@(posedge clk_i) reset_edge && flags_prev.id_succ_valid);
  cp_reset_with_line_tail :
  cover property (@(posedge clk_i) reset_edge && flags_prev.line_tail);
  cp_reset_with_line_pred_valid :
  cover property (@(posedge clk_i) reset_edge && flags_prev.line_pred_valid);
  cp_reset_with_line_pred_read :
  cover property (@(posedge clk_i) reset_edge && flags_prev.line_pred_read);
  cp_reset_with_lookup_sent :
  cover property (@(posedge clk_i) reset_edge && flags_prev.lookup_sent);
  cp_reset_with_key_answered :
  cover property (@(posedge clk_i) reset_edge && flags_prev.key_answered);
  cp_reset_with_key_ready :
  cover property (@(posedge clk_i) reset_edge && flags_prev.key_ready);
  cp_reset_with_pinned :
  cover property (@(posedge clk_i) reset_edge && flags_prev.pinned);
  cp_reset_with_tweak_issued :
  cover property (@(posedge clk_i) reset_edge && flags_prev.tweak_issued);
  cp_reset_with_tweak_done :
  cover property (@(posedge clk_i) reset_edge && flags_prev.tweak_done);
  cp_reset_with_raw :
  cover property (@(posedge clk_i) reset_edge && flags_prev.raw);
  cp_reset_with_raw_held :
  cover property (@(posedge clk_i) reset_edge && flags_prev.raw_held);
  cp_reset_with_late_started :
  cover property (@(posedge clk_i) reset_edge && flags_prev.late_started);
  cp_reset_with_rmw_started :
  cover property (@(posedge clk_i) reset_edge && flags_prev.rmw_started);
  cp_reset_with_rmw_done :
  cover property (@(posedge clk_i) reset_edge && flags_prev.rmw_done);
  cp_reset_with_enc_started :
  cover property (@(posedge clk_i) reset_edge && flags_prev.enc_started);
  cp_reset_with_cipher_done :
  cover property (@(posedge clk_i) reset_edge && flags_prev.cipher_done);
  cp_reset_with_ops_done :
  cover property (@(posedge clk_i) reset_edge && flags_prev.ops_done);
  cp_reset_with_fetched :
  cover property (@(posedge clk_i) reset_edge && flags_prev.fetched);
  cp_reset_with_first_near :
  cover property (@(posedge clk_i) reset_edge && flags_prev.first_near);
  cp_reset_with_ctr :
  cover property (@(posedge clk_i) reset_edge && flags_prev.ctr);
  cp_reset_with_ctr_sent :
  cover property (@(posedge clk_i) reset_edge && flags_prev.ctr_sent);
  cp_reset_with_ctr_answered :
  cover property (@(posedge clk_i) reset_edge && flags_prev.ctr_answered);
  cp_reset_with_ctr_zero :
  cover property (@(posedge clk_i) reset_edge && flags_prev.ctr_zero);
  cp_reset_with_incr_sent :
  cover property (@(posedge clk_i) reset_edge && flags_prev.incr_sent);
  cp_reset_with_incr_done :
  cover property (@(posedge clk_i) reset_edge && flags_prev.incr_done);
  cp_reset_with_retry :
  cover property (@(posedge clk_i) reset_edge && flags_prev.retry);
  cp_reset_with_ks_issued :
  cover property (@(posedge clk_i) reset_edge && flags_prev.ks_issued);
  cp_reset_with_ks_done :
  cover property (@(posedge clk_i) reset_edge && flags_prev.ks_done);
  cp_reset_with_hash_started :
  cover property (@(posedge clk_i) reset_edge && flags_prev.hash_started);
  cp_reset_with_tag_checked :
  cover property (@(posedge clk_i) reset_edge && flags_prev.tag_checked);
  cp_reset_with_tag_sent :
  cover property (@(posedge clk_i) reset_edge && flags_prev.tag_sent);
  cp_reset_with_fault_pending :
  cover property (@(posedge clk_i) reset_edge && flags_prev.fault_pending);
  cp_reset_with_gated :
  cover property (@(posedge clk_i) reset_edge && flags_prev.gated);
  cp_reset_with_overflow :
  cover property (@(posedge clk_i) reset_edge && flags_prev.overflow);

endmodule

bind cie_tracker cie_cover_tracker u_cover_tracker (.*);
