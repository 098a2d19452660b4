// Tracker checker

module cie_tracker_checker
  import cie_pkg::*;
  import cie_tracker_pkg::*;
#(
    // the specification's longest wait for a key
    parameter int unsigned PROGRESS_BOUND = cie_pkc_pkg::CTR_REQUEST_BOUND
) (
    input logic clk_i,
    input logic rst_ni,

    // ports
    input logic                       trk_fe_alloc_ready_o,
    input trk_idx_t                   trk_fe_alloc_idx_o,
    input logic                       lkp_trk_req_valid_i,
    input trk_req_t                   lkp_trk_req_i,
    input logic                       trk_fe_rbeat_valid_o,
    input trk_rbeat_t                 trk_fe_rbeat_o,
    input logic                       fe_trk_rbeat_ready_i,
    input logic                       trk_fe_bline_valid_o,
    input trk_bline_t                 trk_fe_bline_o,
    input logic                       fe_trk_bline_ready_i,
    input logic                       trk_mem_req_valid_o,
    input mem_req_t                   trk_mem_req_o,
    input logic                       mem_trk_req_ready_i,
    input logic                       trk_mem_wbeat_valid_o,
    input mem_wbeat_t                 trk_mem_wbeat_o,
    input logic                       mem_trk_wbeat_ready_i,
    // Only the ID and beat of memory returns are checked here.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                       mem_trk_rbeat_valid_i,
    input mem_rbeat_t                 mem_trk_rbeat_i,
    input logic                       mem_trk_bresp_valid_i,
    input mem_bresp_t                 mem_trk_bresp_i,
    input pkc_answer_t                pkc_trk_answer_i,
    input entry_ctl_t  [TRACKERS-1:0] entry_ctl,
    input trk_vec_t                   check_pass,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                       pkc_trk_answer_valid_i,
    input logic                       trk_pkc_lookup_valid_o,
    input logic                       pkc_trk_lookup_ready_i,
    // only the entry, kind and major of a key lookup are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input pkc_lookup_t                trk_pkc_lookup_o,
    /* verilator lint_on UNUSEDSIGNAL */

    // scheduling events
    input logic     reserve,
    input trk_vec_t entry_free,
    input trk_vec_t mem_grant,
    input trk_vec_t rresp_grant,
    input logic     rresp_done,
    input trk_idx_t rresp_done_idx,
    input trk_vec_t bresp_grant,
    input logic     mem_grant_write,
    input trk_vec_t lookup_grant,
    input trk_vec_t unpin_grant,

    // crypto and memory steps, profiled only
    /* verilator lint_off UNUSEDSIGNAL */
    input logic       wdata_done,
    input trk_wbeat_t fe_trk_wbeat_i,
    input logic       tweak_done,
    input trk_idx_t   tweak_done_idx,
    input trk_vec_t   enc_grant,
    input land_t      land,
    input logic       mem_bresp,
    input trk_idx_t   mem_bresp_idx,
    /* verilator lint_on UNUSEDSIGNAL */

    // output buffer landings
    input land_t                                  aes_land,
    input land_t                                  direct_land,
    input logic                                   out_buf_wr_en,
    input buf_addr_t                              out_buf_wr_addr,
    input land_count_t [            TRACKERS-1:0] land_count,
    input logic                                   skid_push,
    input logic                                   skid_ready,
    input logic        [$clog2(SKID_DEPTH+1)-1:0] skid_count,

    // read runs waiting for their last R beat
    input logic rrun_push,
    input logic rrun_queue_in_ready,
    input logic fe_trk_rrun_done_i,
    input logic rrun_queue_out_valid,

    // counter mode, only the index, status and fault type of answers and faults are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                           trk_mde_lookup_valid_o,
    input logic                           mde_trk_lookup_ready_i,
    input ctr_lookup_t                    trk_mde_lookup_o,
    input logic                           mde_trk_answer_valid_i,
    input ctr_answer_t                    mde_trk_answer_i,
    input logic                           trk_mde_incr_valid_o,
    input logic                           mde_trk_incr_ready_i,
    input ctr_incr_t                      trk_mde_incr_o,
    input logic                           mde_trk_incr_answer_valid_i,
    input ctr_incr_answer_t               mde_trk_incr_answer_i,
    input logic                           trk_mde_tag_valid_o,
    input logic                           mde_trk_tag_ready_i,
    input ctr_tag_write_t                 trk_mde_tag_o,
    input logic                           trk_mde_ctr_held_o,
    input trk_vec_t                       incr_grant,
    input logic             [KEY_IDS-1:0] ks_trk_ctr_valid_i,
    input trk_vec_t                       tag_grant,
    input trk_vec_t                       fault_grant,
    input rresp_side_t                    rresp_out_side,
    input logic                           trk_fault_valid_o,
    input fault_event_t                   trk_fault_o,
    /* verilator lint_on UNUSEDSIGNAL */

    // re-encryption job
    input trk_vec_t ctr_grant,
    input logic     reenc_overflow,
    input logic     reenc_idle,
    input trk_idx_t reenc_trigger,
    input trk_vec_t reenc_hold,
    input logic     reenc_lookup_grant,
    input logic     reenc_commit,
    input logic     reenc_mem_grant,
    // only the ID class of a job request is checked
    /* verilator lint_off UNUSEDSIGNAL */
    input mem_req_t reenc_mem_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     trk_regs_reenc_done_o,

    // re-encryption job's keystream pairs
    input logic      reenc_land_valid,
    input reenc_op_e reenc_land_kind,
    input logic      reenc_pad_valid,
    input logic      reenc_merge_push,
    input logic      reenc_merge_ready,
    input logic      reenc_merge_read
);

  // Simulation starts flops at random values and an asynchronous reset held from
  // time zero takes effect only at the first edge, so reset checks start one edge in.
  bit reset_held_q = 1'b0;

  always @(posedge clk_i) begin
    reset_held_q <= !rst_ni;
  end

  localparam int unsigned SEQ_W = 32;
  localparam int unsigned AGE_W = $clog2(PROGRESS_BOUND + 1);

  logic [LOOKUP_STAGES-1:0] reserve_hist_q;
  trk_idx_t reserve_idx_hist_q[LOOKUP_STAGES];

  // shadow of every entry, built from events
  trk_vec_t busy_q;
  trk_vec_t inserted_q;
  trk_vec_t write_q;
  trk_vec_t no_mem_q;
  trk_vec_t xts_q;
  trk_vec_t rmw_q;
  trk_vec_t written_q;
  trk_vec_t looked_up_q;
  trk_vec_t key_ready_q;
  trk_vec_t pinned_q;
  trk_vec_t entry_no_mem;
  trk_vec_t answer_sel;
  trk_vec_t insert_xts;
  trk_vec_t insert_ctr_write;
  trk_vec_t started_q;
  trk_vec_t mem_done_q;
  trk_vec_t picked_q;
  axi_id_t id_q[TRACKERS];
  line_addr_t line_q[TRACKERS];
  logic [SEQ_W-1:0] seq_q[TRACKERS];
  logic [SEQ_W-1:0] seq_next_q;
  logic [1:0] resp_count_q[TRACKERS];
  logic [AGE_W-1:0] age_q[TRACKERS];
  beat_idx_t rbeat_expect_q;

  logic insert;
  trk_idx_t insert_idx;
  logic insert_no_mem;
  trk_vec_t mem_rdone;
  trk_vec_t mem_bdone;
  trk_vec_t resp_event;
  logic rresp_order_bad;
  logic bresp_order_bad;
  logic line_order_bad;
  logic resp_twice;
  logic free_unanswered;
  logic age_over;
  logic raw_released;

  assign insert = lkp_trk_req_valid_i;
  assign insert_idx = lkp_trk_req_i.req.idx;
  assign insert_no_mem = lkp_trk_req_i.req.desc.burst_error || lkp_trk_req_i.attr.access_fault ||
                         lkp_trk_req_i.attr.tree_closed || (lkp_trk_req_i.attr.policy == POLICY_RESERVED);
  assign answer_sel = pkc_trk_answer_valid_i ? decode(pkc_trk_answer_i.idx) : '0;
  assign insert_xts = (insert && !insert_no_mem && (lkp_trk_req_i.attr.policy == POLICY_XTS)) ?
      decode(
      insert_idx
  ) : '0;

  assign insert_ctr_write = (insert && !insert_no_mem && lkp_trk_req_i.req.write &&
                             (lkp_trk_req_i.attr.policy == POLICY_CTR)) ? decode(
      insert_idx
  ) : '0;

  // lines that will make no further memory access, as the tracker sees them
  always_comb begin
    for (int unsigned i = 0; i < TRACKERS; i++) begin
      entry_no_mem[i] = entry_ctl[i].no_mem;
    end
  end

  // decode memory returns and write completions
  always_comb begin
    mem_rdone = '0;
    mem_bdone = '0;
    if (mem_trk_rbeat_valid_i && (mem_trk_rbeat_i.beat == beat_idx_t'(BEATS - 1))) begin
      mem_rdone = decode(trk_idx_t'(mem_trk_rbeat_i.id[MEM_ID_INDEX_W-1:0]));
    end
    if (mem_trk_bresp_valid_i) begin
      mem_bdone = decode(trk_idx_t'(mem_trk_bresp_i.id[MEM_ID_INDEX_W-1:0]));
    end
  end

  assign resp_event = bresp_grant | (rresp_done ? decode(rresp_done_idx) : '0);

  // track reservations through the lookup
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserve_hist_q <= '0;
    end else begin
      reserve_hist_q <= {reserve_hist_q[LOOKUP_STAGES-2:0], reserve};
    end
  end

  always_ff @(posedge clk_i) begin
    reserve_idx_hist_q[0] <= trk_fe_alloc_idx_o;
    for (int unsigned s = 1; s < LOOKUP_STAGES; s++) begin
      reserve_idx_hist_q[s] <= reserve_idx_hist_q[s-1];
    end
  end

  trk_vec_t reenc_takeover;

  assign reenc_takeover = (reenc_overflow && reenc_idle) ? decode(mde_trk_incr_answer_i.idx) : '0;

  // shadow entry state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      inserted_q <= '0;
      rmw_q <= '0;
      written_q <= '0;
      looked_up_q <= '0;
      pinned_q <= '0;
      key_ready_q <= '0;
      started_q <= '0;
      mem_done_q <= '0;
      picked_q <= '0;
      seq_next_q <= '0;
      rbeat_expect_q <= '0;
      for (int unsigned i = 0; i < TRACKERS; i++) begin
        resp_count_q[i] <= '0;
        age_q[i] <= '0;
      end
    end else begin
      busy_q <= busy_q & ~entry_free;
      inserted_q <= inserted_q & ~entry_free;
      started_q <= started_q | mem_grant;
      mem_done_q <= mem_done_q | (mem_rdone & ~write_q) | mem_bdone;
      rmw_q <= rmw_q | (mem_grant_write ? '0 : mem_grant & write_q);
      written_q <= written_q | (mem_grant_write ? mem_grant : '0);
      // The job looks up the new page key under its trigger, and takes over
      // the trigger's old pin.
      looked_up_q <= (looked_up_q | lookup_grant | (reenc_lookup_grant ? decode(
          reenc_trigger
      ) : '0)) & ~answer_sel;
      pinned_q <= (pinned_q & ~unpin_grant & ~reenc_takeover) |
                  ((pkc_trk_answer_i.status == PKC_READY) ? answer_sel : '0);
      key_ready_q <= key_ready_q | ((pkc_trk_answer_i.status == PKC_READY) ? answer_sel : '0);
      picked_q <= picked_q | rresp_grant | bresp_grant;
      for (int unsigned i = 0; i < TRACKERS; i++) begin
        if (resp_event[i]) begin
          resp_count_q[i] <= resp_count_q[i] + 2'd1;
        end
        if (busy_q[i] && (age_q[i] != AGE_W'(PROGRESS_BOUND))) begin
          age_q[i] <= age_q[i] + 1'b1;
        end
      end
      if (reserve) begin
        busy_q[trk_fe_alloc_idx_o] <= 1'b1;
        started_q[trk_fe_alloc_idx_o] <= 1'b0;
        mem_done_q[trk_fe_alloc_idx_o] <= 1'b0;
        rmw_q[trk_fe_alloc_idx_o] <= 1'b0;
        written_q[trk_fe_alloc_idx_o] <= 1'b0;
        key_ready_q[trk_fe_alloc_idx_o] <= 1'b0;
        picked_q[trk_fe_alloc_idx_o] <= 1'b0;
        resp_count_q[trk_fe_alloc_idx_o] <= '0;
        age_q[trk_fe_alloc_idx_o] <= '0;
      end
      if (insert) begin
        inserted_q[insert_idx] <= 1'b1;
        seq_next_q <= seq_next_q + 1'b1;
      end
      if (trk_fe_rbeat_valid_o && fe_trk_rbeat_ready_i) begin
        rbeat_expect_q <= (rbeat_expect_q == beat_idx_t'(BEATS - 1)) ? '0 : rbeat_expect_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (insert) begin
      write_q[insert_idx] <= lkp_trk_req_i.req.write;
      no_mem_q[insert_idx] <= insert_no_mem;
      xts_q[insert_idx] <= !insert_no_mem && (lkp_trk_req_i.attr.policy == POLICY_XTS);
      id_q[insert_idx] <= lkp_trk_req_i.req.id;
      line_q[insert_idx] <= lkp_trk_req_i.req.line_addr;
      seq_q[insert_idx] <= seq_next_q;
    end
  end

  // an older unanswered entry of the same ID and direction must go first
  always_comb begin
    rresp_order_bad = 1'b0;
    bresp_order_bad = 1'b0;
    for (int unsigned j = 0; j < TRACKERS; j++) begin
      for (int unsigned k = 0; k < TRACKERS; k++) begin
        if (inserted_q[k] && !picked_q[k] && (k != j) && (id_q[k] == id_q[j]) &&
            (write_q[k] == write_q[j]) && (seq_q[k] < seq_q[j])) begin
          rresp_order_bad = rresp_order_bad || rresp_grant[j];
          bresp_order_bad = bresp_order_bad || bresp_grant[j];
        end
      end
    end
  end

  // a later conflicting entry on a line starts only after the older one is done with memory
  always_comb begin
    line_order_bad = 1'b0;
    for (int unsigned i = 0; i < TRACKERS; i++) begin
      for (int unsigned j = 0; j < TRACKERS; j++) begin
        if (inserted_q[i] && inserted_q[j] && !no_mem_q[i] && !no_mem_q[j] && !entry_no_mem[i] &&
            (write_q[i] || write_q[j]) && (seq_q[i] < seq_q[j]) && (line_q[i] == line_q[j]) &&
            started_q[j] && !mem_done_q[i]) begin
          line_order_bad = 1'b1;
        end
      end
    end
  end

  // Writes on one line take their point of no return in acceptance order:
  // the start of an XTS encryption, a counter-mode increment or a memory write.
  trk_vec_t write_start;
  trk_vec_t write_started_q;
  logic write_order_bad;

  assign write_start = (enc_grant & write_q & xts_q) | incr_grant |
                       (mem_grant_write ? (mem_grant & write_q) : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_started_q <= '0;
    end else begin
      write_started_q <= write_started_q | write_start;
      if (reserve) begin
        write_started_q[trk_fe_alloc_idx_o] <= 1'b0;
      end
    end
  end

  // check every older live write on the line of a starting write
  always_comb begin
    write_order_bad = 1'b0;
    for (int unsigned i = 0; i < TRACKERS; i++) begin
      for (int unsigned j = 0; j < TRACKERS; j++) begin
        if (inserted_q[i] && inserted_q[j] && write_q[i] && write_q[j] && !no_mem_q[i] &&
            !no_mem_q[j] && !entry_no_mem[i] && (seq_q[i] < seq_q[j]) &&
            (line_q[i] == line_q[j]) && write_start[j] && !write_started_q[i] && !write_start[i]) begin
          write_order_bad = 1'b1;
        end
      end
    end
  end

  // responses and progress
  always_comb begin
    resp_twice = 1'b0;
    free_unanswered = 1'b0;
    age_over = 1'b0;
    for (int unsigned i = 0; i < TRACKERS; i++) begin
      resp_twice = resp_twice || (resp_event[i] && (resp_count_q[i] != '0));
      free_unanswered = free_unanswered || (entry_free[i] && (resp_count_q[i] != 2'd1));
      age_over = age_over || (age_q[i] == AGE_W'(PROGRESS_BOUND));
    end
  end

  // a line held raw leaves only after its late decryption, or as an error
  always_comb begin
    raw_released = 1'b0;
    for (int unsigned i = 0; i < TRACKERS; i++) begin
      raw_released = raw_released || (rresp_grant[i] && entry_ctl[i].raw_held &&
                                      !entry_ctl[i].mem_done && !entry_ctl[i].error);
    end
  end

  // read runs for the traffic counters
  a_rrun_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rrun_push |-> rrun_queue_in_ready);

  a_rrun_done_waits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fe_trk_rrun_done_i |-> rrun_queue_out_valid);

  // reservation and insert
  a_insert_in_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lkp_trk_req_valid_i == reserve_hist_q[LOOKUP_STAGES-1]);

  a_insert_idx :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lkp_trk_req_valid_i |-> (insert_idx == reserve_idx_hist_q[LOOKUP_STAGES-1]));

  a_reserve_free_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reserve |-> !busy_q[trk_fe_alloc_idx_o]);

  a_offer_moves :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    reserve |=> !(trk_fe_alloc_ready_o && (trk_fe_alloc_idx_o == $past(
      trk_fe_alloc_idx_o
  ))));

  a_free_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (entry_free & ~inserted_q) == '0);

  // A partial XTS write reads its line once before it writes it.
  a_memory_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (mem_grant & (no_mem_q | ~inserted_q | (started_q & ~write_q) | written_q)) == '0);

  a_memory_rmw_then_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((mem_grant & rmw_q) != '0) |-> mem_grant_write);

  // keys and pins

  a_answer_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (answer_sel & ~looked_up_q) == '0);


  a_unpin_pinned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (unpin_grant & ~pinned_q) == '0);

  a_free_unpinned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (entry_free & pinned_q) == '0);

  // ordering

  a_rresp_from_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !rresp_order_bad);

  a_bresp_from_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !bresp_order_bad);

  a_line_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !line_order_bad);

  a_line_write_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !write_order_bad);

  a_raw_decrypted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !raw_released);

  a_rbeat_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    trk_fe_rbeat_valid_o |-> (trk_fe_rbeat_o.beat == rbeat_expect_q));

  // exactly one response, bounded life
  a_one_response :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !resp_twice);

  a_free_answered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !free_unanswered);

  a_progress :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !age_over);

  // handshakes hold
  a_mem_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    trk_mem_req_valid_o && !mem_trk_req_ready_i |=> trk_mem_req_valid_o && $stable(
      trk_mem_req_o
  ));

  a_mem_wbeat_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    trk_mem_wbeat_valid_o && !mem_trk_wbeat_ready_i |=>
    trk_mem_wbeat_valid_o && $stable(
      trk_mem_wbeat_o
  ));

  a_rbeat_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    trk_fe_rbeat_valid_o && !fe_trk_rbeat_ready_i |=> trk_fe_rbeat_valid_o && $stable(
      trk_fe_rbeat_o
  ));

  a_bline_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    trk_fe_bline_valid_o && !fe_trk_bline_ready_i |=> trk_fe_bline_valid_o && $stable(
      trk_fe_bline_o
  ));

  // counter mode
  trk_vec_t ctr_vec;
  trk_vec_t ctr_answered_vec;
  trk_vec_t incr_done_vec;
  trk_vec_t no_mem_vec;
  trk_vec_t error_vec;
  trk_vec_t held_vec;
  trk_vec_t ctr_sent_q;
  trk_vec_t incr_sent_q;
  trk_vec_t incr_ok_q;
  trk_vec_t tag_sent_q;
  trk_vec_t tag_taken_q;
  key_id_t key_id_q[TRACKERS];
  trk_vec_t key_gone_q;
  trk_vec_t mem_b_seen_q;
  logic tag_owner_valid_q;
  trk_idx_t tag_owner_q;
  trk_vec_t tag_take_sel;
  trk_vec_t fault_sent_q;
  trk_vec_t ctr_answer_sel;
  trk_vec_t ctr_lookup_sel;
  trk_vec_t incr_answer_sel;
  logic incr_twice;
  logic tag_twice;
  logic ctr_answer_unasked;
  logic incr_answer_unasked;

  always_comb begin
    for (int unsigned i = 0; i < TRACKERS; i++) begin
      ctr_vec[i] = entry_ctl[i].ctr;
      ctr_answered_vec[i] = entry_ctl[i].ctr_answered;
      incr_done_vec[i] = entry_ctl[i].incr_done;
      no_mem_vec[i] = entry_ctl[i].no_mem;
      error_vec[i] = entry_ctl[i].error;
      held_vec[i] = entry_ctl[i].inserted && entry_ctl[i].ctr && entry_ctl[i].write &&
                    incr_ok_q[i] && !entry_ctl[i].no_mem && !(mem_b_seen_q[i] && tag_taken_q[i]);
    end
  end

  assign ctr_answer_sel = mde_trk_answer_valid_i ? decode(mde_trk_answer_i.idx) : '0;
  assign incr_answer_sel = mde_trk_incr_answer_valid_i ? decode(mde_trk_incr_answer_i.idx) : '0;
  assign incr_twice = mde_trk_incr_answer_valid_i && (mde_trk_incr_answer_i.status == CTR_INCR_OK) &&
                      incr_ok_q[mde_trk_incr_answer_i.idx];
  assign tag_twice = (tag_grant & tag_sent_q) != '0;
  assign tag_take_sel = (trk_mde_tag_valid_o && mde_trk_tag_ready_i && tag_owner_valid_q) ? decode(
      tag_owner_q
  ) : '0;

  // follow which entry owns the tag register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_owner_valid_q <= 1'b0;
      tag_owner_q <= '0;
    end else if (tag_grant != '0) begin
      tag_owner_valid_q <= 1'b1;
      tag_owner_q <= encode(tag_grant);
    end else if (!trk_mde_tag_valid_o || mde_trk_tag_ready_i) begin
      tag_owner_valid_q <= 1'b0;
    end
  end
  assign ctr_lookup_sel = (trk_mde_lookup_valid_o && mde_trk_lookup_ready_i) ? decode(
      trk_mde_lookup_o.idx
  ) : '0;
  assign ctr_answer_unasked = (ctr_answer_sel & ~(ctr_sent_q | ctr_lookup_sel)) != '0;
  assign incr_answer_unasked = (incr_answer_sel & ~incr_sent_q) != '0;

  // Mark counter-mode entries whose key ID lost its counter-mode working
  // key. A tree initialization clears that key before the tree opens again.
  always_ff @(posedge clk_i) begin
    if (insert) begin
      key_id_q[insert_idx] <= lkp_trk_req_i.attr.key_id;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_gone_q <= '0;
    end else begin
      for (int unsigned i = 0; i < TRACKERS; i++) begin
        if (reserve && (trk_fe_alloc_idx_o == trk_idx_t'(i))) begin
          key_gone_q[i] <= 1'b0;
        end else if (inserted_q[i] && ctr_vec[i] && !ks_trk_ctr_valid_i[key_id_q[i]]) begin
          key_gone_q[i] <= 1'b1;
        end
      end
    end
  end

  // count lookups, increments and tags of each entry's life
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctr_sent_q <= '0;
      incr_sent_q <= '0;
      incr_ok_q <= '0;
      tag_sent_q <= '0;
      tag_taken_q <= '0;
      mem_b_seen_q <= '0;
      fault_sent_q <= '0;
    end else begin
      for (int unsigned i = 0; i < TRACKERS; i++) begin
        if (reserve && (trk_fe_alloc_idx_o == trk_idx_t'(i))) begin
          ctr_sent_q[i] <= 1'b0;
          incr_sent_q[i] <= 1'b0;
          incr_ok_q[i] <= 1'b0;
          tag_sent_q[i] <= 1'b0;
          tag_taken_q[i] <= 1'b0;
          mem_b_seen_q[i] <= 1'b0;
          fault_sent_q[i] <= 1'b0;
        end else begin
          if (ctr_answer_sel[i]) begin
            ctr_sent_q[i] <= 1'b0;
          end else if (ctr_lookup_sel[i]) begin
            ctr_sent_q[i] <= 1'b1;
          end
          if (trk_mde_incr_valid_o && mde_trk_incr_ready_i &&
              (trk_mde_incr_o.idx == trk_idx_t'(i))) begin
            incr_sent_q[i] <= 1'b1;
          end else if (incr_answer_sel[i]) begin
            incr_sent_q[i] <= 1'b0;
          end
          if (incr_answer_sel[i] && (mde_trk_incr_answer_i.status == CTR_INCR_OK)) begin
            incr_ok_q[i] <= 1'b1;
          end
          if (tag_grant[i]) begin
            tag_sent_q[i] <= 1'b1;
          end
          if (tag_take_sel[i]) begin
            tag_taken_q[i] <= 1'b1;
          end
          if (mem_bdone[i] && (mem_trk_bresp_i.id[MEM_ID_W-1-:2] == MEM_CLASS_DATA)) begin
            mem_b_seen_q[i] <= 1'b1;
          end
          if (fault_grant[i]) begin
            fault_sent_q[i] <= 1'b1;
          end
        end
      end
    end
  end

  // XTS and counter-mode lines reach memory with their key and look it up once at a time
  a_memory_after_key :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (mem_grant & (xts_q | ctr_vec) & ~key_ready_q) == '0);

  // A counter-mode read fetches its line only once it holds its counter value.
  a_ctr_read_after_counter :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (mem_grant & ctr_vec & ~write_q & ~ctr_answered_vec) == '0);

  a_lookup_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (lookup_grant & (looked_up_q | ~(xts_q | ctr_vec | insert_xts | insert_ctr_write))) == '0);

  // A write may look up its page key before its counter answer, under a
  // guessed major. It increments only with the key of the major it carries
  // pinned, and under the major of its last counter or MAJOR answer when it
  // has had one. A whole-line write may have had neither.
  major_t key_major_q[TRACKERS];
  major_t answer_major_q[TRACKERS];
  trk_vec_t answer_known_q;
  longint unsigned direct_incrs_q;
  longint unsigned major_answers_q;
  longint unsigned early_lookups_q;
  longint unsigned stale_lookups_q;
  trk_vec_t early_q;
  logic key_lookup_take;
  logic incr_take;
  logic reenc_lookup_q;

  assign key_lookup_take = trk_pkc_lookup_valid_o && pkc_trk_lookup_ready_i && !reenc_lookup_q;
  assign incr_take = trk_mde_incr_valid_o && mde_trk_incr_ready_i;

  // the job's lookups go out under its trigger, so tell them apart by their grant
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reenc_lookup_q <= 1'b0;
    end else if (!trk_pkc_lookup_valid_o || pkc_trk_lookup_ready_i) begin
      reenc_lookup_q <= reenc_lookup_grant && (lookup_grant == '0);
    end
  end

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      early_q <= '0;
      answer_known_q <= '0;
    end else begin
      if (reserve) begin
        answer_known_q[trk_fe_alloc_idx_o] <= 1'b0;
      end
      if (incr_take && !answer_known_q[trk_mde_incr_o.idx]) begin
        direct_incrs_q <= direct_incrs_q + 1;
      end
      if (mde_trk_incr_answer_valid_i && (mde_trk_incr_answer_i.status == CTR_INCR_MAJOR)) begin
        answer_major_q[mde_trk_incr_answer_i.idx] <= mde_trk_incr_answer_i.major;
        answer_known_q[mde_trk_incr_answer_i.idx] <= 1'b1;
        major_answers_q <= major_answers_q + 1;
      end
      if (key_lookup_take && trk_pkc_lookup_o.ctr) begin
        key_major_q[trk_pkc_lookup_o.idx] <= trk_pkc_lookup_o.major;
        if (!entry_ctl[trk_pkc_lookup_o.idx].ctr_answered && entry_ctl[trk_pkc_lookup_o.idx].write) begin
          early_lookups_q <= early_lookups_q + 1;
          early_q[trk_pkc_lookup_o.idx] <= 1'b1;
        end
      end
      if (mde_trk_answer_valid_i && (mde_trk_answer_i.status == CTR_OK)) begin
        answer_major_q[mde_trk_answer_i.idx] <= mde_trk_answer_i.major;
        answer_known_q[mde_trk_answer_i.idx] <= 1'b1;
        if (early_q[mde_trk_answer_i.idx] &&
            (key_major_q[mde_trk_answer_i.idx] != mde_trk_answer_i.major)) begin
          stale_lookups_q <= stale_lookups_q + 1;
        end
      end
      if (mde_trk_answer_valid_i) begin
        early_q[mde_trk_answer_i.idx] <= 1'b0;
      end
    end
  end

  a_incr_under_answer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    incr_take |-> (!answer_known_q[trk_mde_incr_o.idx] ||
                   (trk_mde_incr_o.major == answer_major_q[trk_mde_incr_o.idx])) &&
                  (trk_mde_incr_o.major == key_major_q[trk_mde_incr_o.idx]) &&
                  pinned_q[trk_mde_incr_o.idx]);

  initial begin
    early_lookups_q = 0;
    stale_lookups_q = 0;
    direct_incrs_q  = 0;
    major_answers_q = 0;
  end

  // Plaintext of a counter-mode line leaves only once its tag check has
  // passed, at the earliest in the cycle of the check, and no beat of an
  // error or zero line carries data.
  a_ctr_release_checked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    trk_fe_rbeat_valid_o && rresp_out_side.gated && !trk_fe_rbeat_o.error |->
    ((entry_ctl[rresp_out_side.idx].tag_checked || check_pass[rresp_out_side.idx]) &&
     !entry_ctl[rresp_out_side.idx].error));

  a_ctr_start_clean :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (rresp_grant & ctr_vec & ~error_vec) != '0 |->
    (entry_ctl[encode(
      rresp_grant
  )].ks_done && entry_ctl[encode(
      rresp_grant
  )].tweak_done) || entry_ctl[encode(
      rresp_grant
  )].ctr_zero);

  a_error_beat_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    trk_fe_rbeat_valid_o && trk_fe_rbeat_o.error |-> (trk_fe_rbeat_o.data == '0));

  // every answer was asked for, and a write increments at most once
  a_ctr_answer_asked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !ctr_answer_unasked);

  a_incr_answer_asked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !incr_answer_unasked);

  a_incr_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !incr_twice);

  a_tag_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !tag_twice);

  a_fault_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (fault_grant & fault_sent_q) == '0);

  // A write increments only with its key pinned and nothing failed, and
  // writes memory and its tag only after the increment.
  a_incr_pinned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (incr_grant & ~(pinned_q & ~error_vec & ~no_mem_vec)) == '0);

  a_ctr_write_after_incr :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mem_grant_write |-> ((mem_grant & ctr_vec & ~incr_done_vec) == '0));

  a_tag_after_incr :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (tag_grant & ~incr_done_vec) == '0);

  // a write that holds its counter is reported to the metadata engine
  a_ctr_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (held_vec != '0) |-> trk_mde_ctr_held_o);

  // A counter-mode entry never looks up its counter or increments after its
  // key ID lost its counter-mode working key, so no request accepted before
  // a tree initialization takes a counter of the next tree.
  a_no_counter_after_key_loss :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((ctr_grant | incr_grant) & key_gone_q) == '0);

  // A counter-mode write completes only after the metadata engine took its
  // tag, and holds its counter until then, so no tree initialization can
  // start between its increment and the take.
  a_ctr_b_after_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (bresp_grant & ctr_vec & ~no_mem_vec & ~tag_taken_q) == '0);

  // only the tracker's fault types
  a_fault_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    trk_fault_valid_o |-> (trk_fault_o.kind inside {FAULT_DATA_TAG, FAULT_DATA_MEM, FAULT_KEY_WAIT}));

  // An entry's fault is sent the cycle after its grant and is not internal.
  // Any other event is a line fault of the re-encryption job, which is.
  a_fault_internal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    trk_fault_valid_o |-> trk_fault_o.internal == ($past(
      fault_grant
  ) == '0));

  a_ctr_lookup_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    trk_mde_lookup_valid_o && !mde_trk_lookup_ready_i |=> trk_mde_lookup_valid_o && $stable(
      trk_mde_lookup_o
  ));

  a_incr_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    trk_mde_incr_valid_o && !mde_trk_incr_ready_i |=> trk_mde_incr_valid_o && $stable(
      trk_mde_incr_o
  ));

  a_tag_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    trk_mde_tag_valid_o && !mde_trk_tag_ready_i |=> trk_mde_tag_valid_o && $stable(
      trk_mde_tag_o
  ));

  // output buffer landings
  a_skid_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) skid_push |-> skid_ready);

  a_skid_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) skid_count <= ($bits(
      skid_count
  ))'(SKID_DEPTH - 1));

  a_lane_land_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    aes_land.valid |-> out_buf_wr_en && (land == aes_land));

  a_direct_landed_or_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    direct_land.valid |-> skid_push || (land == direct_land));

  a_one_write_per_landing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_buf_wr_en == land.valid && (!out_buf_wr_en ||
    (out_buf_wr_addr == buf_addr(
      land.idx, land.beat
  ))));

  a_land_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    land.valid |-> (land_count_t'(land.beat) == land_count[land.idx]));

  // quiet in reset
  a_quiet_in_reset :
  assert property (@(posedge clk_i)
    !rst_ni && reset_held_q |-> !(trk_fe_alloc_ready_o || trk_mem_req_valid_o || trk_mem_wbeat_valid_o ||
                  trk_fe_rbeat_valid_o || trk_fe_bline_valid_o));

  // XTS write entry profile
  // Simulation-only: it prints the mean cycle of each step after the entry's
  // reservation, at the end of perf tests or when +trk_profile is given.
  localparam int unsigned MARK_INSERT = 0;
  localparam int unsigned MARK_ANSWER = 1;
  localparam int unsigned MARK_WDATA = 2;
  localparam int unsigned MARK_TWEAK = 3;
  localparam int unsigned MARK_ENCRYPT = 4;
  localparam int unsigned MARK_REQUEST = 5;
  localparam int unsigned MARK_LANDED = 6;
  localparam int unsigned MARK_WLAST = 7;
  localparam int unsigned MARK_BRESP = 8;
  localparam int unsigned MARK_RESPONSE = 9;
  localparam int unsigned MARK_FREE = 10;
  localparam int unsigned MARKS = 11;

  typedef logic [MARKS-1:0] mark_vec_t;

  string mark_name[MARKS] = '{
      "insert",
      "key answer",
      "W complete",
      "tweak",
      "encryption issue",
      "memory request",
      "ciphertext landed",
      "last memory W",
      "memory B",
      "response",
      "free"
  };

  bit profile_on;
  string profile_test;
  longint unsigned profile_cycle_q;
  longint unsigned reserve_cycle_q[TRACKERS];
  longint unsigned mark_cycle_q[TRACKERS][MARKS];
  mark_vec_t mark_seen_q[TRACKERS];
  trk_vec_t profiled_q;
  longint unsigned mark_sum_q[MARKS];
  longint unsigned profile_count_q;
  trk_idx_t wline_q[$];
  int unsigned wbeat_count_q;

  trk_vec_t tweak_vec;
  trk_vec_t wdata_vec;
  trk_vec_t landed_vec;
  trk_vec_t request_vec;
  trk_vec_t bresp_vec;
  mark_vec_t mark_event[TRACKERS];

  initial begin
    profile_on = $test$plusargs("trk_profile");
    if ($value$plusargs(
            "TEST=%s", profile_test
        ) && (profile_test.len() > 5) && (profile_test.substr(
            0, 4
        ) == "perf_")) begin
      profile_on = 1'b1;
    end
  end

  // decode the profiled steps
  assign tweak_vec = tweak_done ? decode(tweak_done_idx) : '0;
  assign wdata_vec = wdata_done ? decode(fe_trk_wbeat_i.idx) : '0;
  assign landed_vec = (land.valid && land.encrypt && (land.beat == beat_idx_t'(BEATS - 1))) ?
      decode(
      land.idx
  ) : '0;
  assign request_vec = mem_grant_write ? mem_grant : '0;
  assign bresp_vec = mem_bresp ? decode(mem_bresp_idx) : '0;

  always_comb begin
    for (int unsigned i = 0; i < TRACKERS; i++) begin
      mark_event[i] = '0;
      mark_event[i][MARK_INSERT] = insert && (insert_idx == trk_idx_t'(i));
      mark_event[i][MARK_ANSWER] = answer_sel[i];
      mark_event[i][MARK_WDATA] = wdata_vec[i];
      mark_event[i][MARK_TWEAK] = tweak_vec[i];
      mark_event[i][MARK_ENCRYPT] = enc_grant[i];
      mark_event[i][MARK_REQUEST] = request_vec[i];
      mark_event[i][MARK_LANDED] = landed_vec[i];
      mark_event[i][MARK_BRESP] = bresp_vec[i];
      mark_event[i][MARK_RESPONSE] = bresp_grant[i];
      mark_event[i][MARK_FREE] = entry_free[i];
    end
  end

  // time every step of each XTS write entry, first occurrence only
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      profiled_q <= '0;
      wline_q.delete();
      wbeat_count_q <= 0;
    end else begin
      profile_cycle_q <= profile_cycle_q + 1;
      for (int unsigned i = 0; i < TRACKERS; i++) begin
        for (int unsigned m = 0; m < MARKS; m++) begin
          if (mark_event[i][m] && !mark_seen_q[i][m]) begin
            mark_cycle_q[i][m] <= profile_cycle_q;
            mark_seen_q[i][m]  <= 1'b1;
          end
        end
      end

      // follow memory W beats to their lines, in request order
      if (mem_grant_write && (mem_grant != '0)) begin
        wline_q.push_back(encode(mem_grant));
      end
      if (trk_mem_wbeat_valid_o && mem_trk_wbeat_ready_i && (wline_q.size() != 0)) begin
        if (wbeat_count_q == BEATS - 1) begin
          if (!mark_seen_q[wline_q[0]][MARK_WLAST]) begin
            mark_cycle_q[wline_q[0]][MARK_WLAST] <= profile_cycle_q;
            mark_seen_q[wline_q[0]][MARK_WLAST]  <= 1'b1;
          end
          void'(wline_q.pop_front());
          wbeat_count_q <= 0;
        end else begin
          wbeat_count_q <= wbeat_count_q + 1;
        end
      end

      // add finished entries that took every step
      for (int unsigned i = 0; i < TRACKERS; i++) begin
        if (entry_free[i] && profiled_q[i] && (mark_seen_q[i] | mark_event[i]) == '1) begin
          for (int unsigned m = 0; m < MARKS; m++) begin
            mark_sum_q[m] <= mark_sum_q[m] +
                (mark_seen_q[i][m] ? mark_cycle_q[i][m] : profile_cycle_q) - reserve_cycle_q[i];
          end
          profile_count_q <= profile_count_q + 1;
        end
      end

      // start a new entry on reservation, profile it once it is an XTS write
      if (reserve) begin
        reserve_cycle_q[trk_fe_alloc_idx_o] <= profile_cycle_q;
        mark_seen_q[trk_fe_alloc_idx_o] <= '0;
        profiled_q[trk_fe_alloc_idx_o] <= 1'b0;
      end
      if (insert) begin
        profiled_q[insert_idx] <= lkp_trk_req_i.req.write && !insert_no_mem &&
                                  (lkp_trk_req_i.attr.policy == POLICY_XTS);
      end
    end
  end

  initial begin
    profile_cycle_q = 0;
    profile_count_q = 0;
    for (int unsigned m = 0; m < MARKS; m++) begin
      mark_sum_q[m] = 0;
    end
    for (int unsigned i = 0; i < TRACKERS; i++) begin
      mark_seen_q[i] = '0;
    end
  end

  function automatic real mean_of(longint unsigned sum);
    return real'(sum) / real'(profile_count_q);
  endfunction

  // print one line per run
  final begin
    string line;
    if (profile_on && (profile_count_q != 0)) begin
      line = $sformatf(
          "PERF %s XTS write entry, %0d entries, mean cycle after reservation:",
          (BUILD_ID == 0) ? "large" : "small",
          profile_count_q
      );
      for (int unsigned m = 0; m < MARKS; m++) begin
        line = {
          line,
          $sformatf(
              " %s %0.1f%s", mark_name[m], mean_of(mark_sum_q[m]), (m == MARKS - 1) ? "" : ","
          )
        };
      end
      $display("%s", line);
    end
  end

  // Counter-mode write and read entry profiles
  // Simulation-only, like the XTS profile. A stream ends once the tracker has
  // held no entry for STREAM_GAP cycles, and a stream with counter-mode reads
  // in it is printed as a mix, with a read profile beside the write one.
  // Short streams such as warm-up fills are not printed. A whole-line write
  // with no counter lookup is counted without its counter answer, whose mean
  // is taken over the writes that had one.
  localparam int unsigned CMARK_INSERT = 0;
  localparam int unsigned CMARK_WDATA = 1;
  localparam int unsigned CMARK_COUNTER = 2;
  localparam int unsigned CMARK_KEY = 3;
  localparam int unsigned CMARK_INCREMENT = 4;
  localparam int unsigned CMARK_ISSUE = 5;
  localparam int unsigned CMARK_LANDED = 6;
  localparam int unsigned CMARK_REQUEST = 7;
  localparam int unsigned CMARK_WLAST = 8;
  localparam int unsigned CMARK_HASH = 9;
  localparam int unsigned CMARK_TAG = 10;
  localparam int unsigned CMARK_BRESP = 11;
  localparam int unsigned CMARK_RESPONSE = 12;
  localparam int unsigned CMARK_FREE = 13;
  localparam int unsigned CMARKS = 14;
  localparam int unsigned STREAM_GAP = 2;
  localparam longint unsigned STREAM_MIN_LINES = 2048;

  typedef logic [CMARKS-1:0] cmark_vec_t;

  string cmark_name[CMARKS] = '{
      "insert",
      "W complete",
      "counter answer",
      "key answer",
      "increment answer",
      "keystream issue",
      "keystream landed",
      "memory request",
      "last memory W",
      "GHASH result",
      "tag sent",
      "memory B",
      "response",
      "free"
  };

  longint unsigned cmark_cycle_q[TRACKERS][CMARKS];
  cmark_vec_t cmark_seen_q[TRACKERS];
  trk_vec_t cprofiled_q;
  longint unsigned cmark_sum_q[CMARKS];
  longint unsigned cmark_count_q[CMARKS];
  longint unsigned cprofile_count_q;
  longint unsigned stream_reads_q;
  int unsigned stream_quiet_q;

  trk_vec_t counter_vec;
  trk_vec_t increment_vec;
  trk_vec_t cissue_vec;
  trk_vec_t chash_vec;
  cmark_vec_t cmark_event[TRACKERS];
  logic tracker_empty;

  assign counter_vec   = mde_trk_answer_valid_i ? decode(mde_trk_answer_i.idx) : '0;
  assign increment_vec = mde_trk_incr_answer_valid_i ? decode(mde_trk_incr_answer_i.idx) : '0;
  assign tracker_empty = (inserted_q == '0) && !reserve && !insert;

  // decode the profiled steps of a write past its increment
  always_comb begin
    for (int unsigned i = 0; i < TRACKERS; i++) begin
      cissue_vec[i] = enc_grant[i] && entry_ctl[i].incr_done;
      chash_vec[i]  = check_pass[i] && entry_ctl[i].incr_done;
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < TRACKERS; i++) begin
      cmark_event[i] = '0;
      cmark_event[i][CMARK_INSERT] = insert && (insert_idx == trk_idx_t'(i));
      cmark_event[i][CMARK_WDATA] = wdata_vec[i];
      cmark_event[i][CMARK_COUNTER] = counter_vec[i];
      cmark_event[i][CMARK_KEY] = answer_sel[i];
      cmark_event[i][CMARK_INCREMENT] = increment_vec[i];
      cmark_event[i][CMARK_ISSUE] = cissue_vec[i];
      cmark_event[i][CMARK_LANDED] = landed_vec[i];
      cmark_event[i][CMARK_REQUEST] = request_vec[i];
      cmark_event[i][CMARK_HASH] = chash_vec[i];
      cmark_event[i][CMARK_TAG] = tag_grant[i];
      cmark_event[i][CMARK_BRESP] = bresp_vec[i];
      cmark_event[i][CMARK_RESPONSE] = bresp_grant[i];
      cmark_event[i][CMARK_FREE] = entry_free[i];
    end
  end

  // read steps of the mix
  localparam int unsigned RMARK_INSERT = 0;
  localparam int unsigned RMARK_LOOKUP = 1;
  localparam int unsigned RMARK_COUNTER = 2;
  localparam int unsigned RMARK_KEY = 3;
  localparam int unsigned RMARK_REQUEST = 4;
  localparam int unsigned RMARK_RLAST = 5;
  localparam int unsigned RMARK_CHECK = 6;
  localparam int unsigned RMARK_RESPONSE = 7;
  localparam int unsigned RMARK_FREE = 8;
  localparam int unsigned RMARKS = 9;

  typedef logic [RMARKS-1:0] rmark_vec_t;

  string rmark_name[RMARKS] = '{
      "insert",
      "counter lookup",
      "counter answer",
      "key answer",
      "memory request",
      "last memory R",
      "tag check",
      "response",
      "free"
  };

  longint unsigned rmark_cycle_q[TRACKERS][RMARKS];
  rmark_vec_t rmark_seen_q[TRACKERS];
  trk_vec_t rprofiled_q;
  longint unsigned rmark_sum_q[RMARKS];
  longint unsigned rprofile_count_q;
  trk_vec_t rlast_vec;
  rmark_vec_t rmark_event[TRACKERS];

  assign rlast_vec = (mem_trk_rbeat_valid_i && (mem_trk_rbeat_i.beat == beat_idx_t'(BEATS - 1)) &&
                      (mem_trk_rbeat_i.id[MEM_ID_W-1-:2] == MEM_CLASS_DATA)) ?
      decode(
      trk_idx_t'(mem_trk_rbeat_i.id[MEM_ID_INDEX_W-1:0])
  ) : '0;

  always_comb begin
    for (int unsigned i = 0; i < TRACKERS; i++) begin
      rmark_event[i] = '0;
      rmark_event[i][RMARK_INSERT] = insert && (insert_idx == trk_idx_t'(i));
      rmark_event[i][RMARK_LOOKUP] = ctr_grant[i];
      rmark_event[i][RMARK_COUNTER] = counter_vec[i];
      rmark_event[i][RMARK_KEY] = answer_sel[i];
      rmark_event[i][RMARK_REQUEST] = mem_grant[i] && !mem_grant_write;
      rmark_event[i][RMARK_RLAST] = rlast_vec[i];
      rmark_event[i][RMARK_CHECK] = check_pass[i];
      rmark_event[i][RMARK_RESPONSE] = rresp_grant[i];
      rmark_event[i][RMARK_FREE] = entry_free[i];
    end
  end

  function automatic void print_read_profile();
    string line;
    string kind;
    if (profile_on && (rprofile_count_q >= STREAM_MIN_LINES)) begin
      kind = "reads";
      if (cprofile_count_q != 0) begin
        kind = "mix";
      end
      line = $sformatf(
          "PERF %s counter-mode read entry, %s stream, %0d entries, mean cycle after reservation:",
          (BUILD_ID == 0) ? "large" : "small",
          kind,
          rprofile_count_q
      );
      for (int unsigned m = 0; m < RMARKS; m++) begin
        line = {
          line,
          $sformatf(
              " %s %0.1f%s",
              rmark_name[m],
              real'(rmark_sum_q[m]) / real'(rprofile_count_q),
              (m == RMARKS - 1) ? "" : ","
          )
        };
      end
      $display("%s", line);
    end
  endfunction

  // time every step of each counter-mode read, first occurrence only
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      rprofiled_q <= '0;
    end else begin
      for (int unsigned i = 0; i < TRACKERS; i++) begin
        for (int unsigned m = 0; m < RMARKS; m++) begin
          if (rmark_event[i][m] && !rmark_seen_q[i][m]) begin
            rmark_cycle_q[i][m] <= profile_cycle_q;
            rmark_seen_q[i][m]  <= 1'b1;
          end
        end
      end

      // add finished reads that took every step
      for (int unsigned i = 0; i < TRACKERS; i++) begin
        if (entry_free[i] && rprofiled_q[i] && (rmark_seen_q[i] | rmark_event[i]) == '1) begin
          for (int unsigned m = 0; m < RMARKS; m++) begin
            rmark_sum_q[m] <= rmark_sum_q[m] +
                (rmark_seen_q[i][m] ? rmark_cycle_q[i][m] : profile_cycle_q) - reserve_cycle_q[i];
          end
          rprofile_count_q <= rprofile_count_q + 1;
        end
      end

      // restart at the end of a stream, which the write profile prints
      if (tracker_empty && (stream_quiet_q == STREAM_GAP)) begin
        for (int unsigned m = 0; m < RMARKS; m++) begin
          rmark_sum_q[m] <= 0;
        end
        rprofile_count_q <= 0;
      end

      // start a new entry on reservation, profile it once it is a counter-mode read
      if (reserve) begin
        rmark_seen_q[trk_fe_alloc_idx_o] <= '0;
        rprofiled_q[trk_fe_alloc_idx_o]  <= 1'b0;
      end
      if (insert) begin
        rprofiled_q[insert_idx] <= !lkp_trk_req_i.req.write && !insert_no_mem &&
                                   (lkp_trk_req_i.attr.policy == POLICY_CTR);
      end
    end
  end

  initial begin
    rprofile_count_q = 0;
    for (int unsigned m = 0; m < RMARKS; m++) begin
      rmark_sum_q[m] = 0;
    end
    for (int unsigned i = 0; i < TRACKERS; i++) begin
      rmark_seen_q[i] = '0;
    end
  end

  function automatic void print_ctr_profile();
    string line;
    string kind;
    print_read_profile();
    if (profile_on && (cprofile_count_q >= STREAM_MIN_LINES)) begin
      kind = "writes";
      if (stream_reads_q != 0) begin
        kind = "mix";
      end
      line = $sformatf(
          "PERF %s counter-mode write entry, %s stream, %0d entries, mean cycle after reservation:",
          (BUILD_ID == 0) ? "large" : "small",
          kind,
          cprofile_count_q
      );
      for (int unsigned m = 0; m < CMARKS; m++) begin
        line = {
          line,
          (cmark_count_q[m] != 0) ? $sformatf(
              " %s %0.1f", cmark_name[m], real'(cmark_sum_q[m]) / real'(cmark_count_q[m])
          ) : $sformatf(
              " %s none", cmark_name[m]
          )
        };
        if (m != CMARKS - 1) begin
          line = {line, ","};
        end
      end
      line = {line, $sformatf(", %0d with a counter lookup", cmark_count_q[CMARK_COUNTER])};
      $display("%s", line);
    end
  endfunction

  // time every step of each counter-mode write, first occurrence only
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      cprofiled_q <= '0;
      stream_quiet_q <= 0;
    end else begin
      for (int unsigned i = 0; i < TRACKERS; i++) begin
        for (int unsigned m = 0; m < CMARKS; m++) begin
          if (cmark_event[i][m] && !cmark_seen_q[i][m]) begin
            cmark_cycle_q[i][m] <= profile_cycle_q;
            cmark_seen_q[i][m]  <= 1'b1;
          end
        end
      end

      // follow memory W beats to their lines, as the XTS profile does
      if (trk_mem_wbeat_valid_o && mem_trk_wbeat_ready_i && (wline_q.size() != 0) &&
          (wbeat_count_q == BEATS - 1) && !cmark_seen_q[wline_q[0]][CMARK_WLAST]) begin
        cmark_cycle_q[wline_q[0]][CMARK_WLAST] <= profile_cycle_q;
        cmark_seen_q[wline_q[0]][CMARK_WLAST]  <= 1'b1;
      end

      // add finished writes that took every step but perhaps the counter lookup
      for (int unsigned i = 0; i < TRACKERS; i++) begin
        if (entry_free[i] && cprofiled_q[i] &&
            ((cmark_seen_q[i] | cmark_event[i]) | (cmark_vec_t'(1) << CMARK_COUNTER)) == '1) begin
          for (int unsigned m = 0; m < CMARKS; m++) begin
            if (cmark_seen_q[i][m] || cmark_event[i][m]) begin
              cmark_sum_q[m] <= cmark_sum_q[m] +
                  (cmark_seen_q[i][m] ? cmark_cycle_q[i][m] : profile_cycle_q) - reserve_cycle_q[i];
              cmark_count_q[m] <= cmark_count_q[m] + 1;
            end
          end
          cprofile_count_q <= cprofile_count_q + 1;
        end
      end

      // start a new entry on reservation, profile it once it is a counter-mode write
      if (reserve) begin
        cmark_seen_q[trk_fe_alloc_idx_o] <= '0;
        cprofiled_q[trk_fe_alloc_idx_o]  <= 1'b0;
      end
      if (insert) begin
        cprofiled_q[insert_idx] <= lkp_trk_req_i.req.write && !insert_no_mem &&
                                   (lkp_trk_req_i.attr.policy == POLICY_CTR);
        if (!lkp_trk_req_i.req.write && !insert_no_mem &&
            (lkp_trk_req_i.attr.policy == POLICY_CTR)) begin
          stream_reads_q <= stream_reads_q + 1;
        end
      end

      // close the stream after a quiet gap
      stream_quiet_q <= tracker_empty ? stream_quiet_q + 1 : 0;
      if (tracker_empty && (stream_quiet_q == STREAM_GAP)) begin
        print_ctr_profile();
        for (int unsigned m = 0; m < CMARKS; m++) begin
          cmark_sum_q[m]   <= 0;
          cmark_count_q[m] <= 0;
        end
        cprofile_count_q <= 0;
        stream_reads_q   <= 0;
      end
    end
  end

  initial begin
    cprofile_count_q = 0;
    stream_reads_q   = 0;
    for (int unsigned m = 0; m < CMARKS; m++) begin
      cmark_sum_q[m]   = 0;
      cmark_count_q[m] = 0;
    end
    for (int unsigned i = 0; i < TRACKERS; i++) begin
      cmark_seen_q[i] = '0;
    end
  end

  final begin
    print_ctr_profile();
    if (profile_on && (early_lookups_q != 0)) begin
      $display(
          "PERF %s early page-key lookups of counter-mode writes: %0d, %0d under a stale major",
          (BUILD_ID == 0) ? "large" : "small", early_lookups_q, stale_lookups_q);
      $display("PERF %s counter-mode increments without a counter answer: %0d, MAJOR answers: %0d",
               (BUILD_ID == 0) ? "large" : "small", direct_incrs_q, major_answers_q);
    end
  end

  // re-encryption job

  // held entries take no counter while their page's job runs
  a_reenc_hold_lookup :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (ctr_grant & reenc_hold) == '0);

  a_reenc_hold_incr :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (incr_grant & reenc_hold) == '0);

  a_reenc_commit_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    reenc_commit |=> (!reenc_commit until_with trk_regs_reenc_done_o));

  a_reenc_mem_class :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    reenc_mem_grant |-> (reenc_mem_req.id[MEM_ID_W-1-:2] == MEM_CLASS_REENC));

  a_reenc_idle_no_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reenc_idle |-> (reenc_hold == '0));

  // no keystream pair is dropped for want of queue room
  a_reenc_merge_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reenc_merge_push |-> reenc_merge_ready);

  // the two halves of a pair land next to each other
  a_reenc_pair_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (reenc_land_valid && (reenc_land_kind == REENC_KS_OLD)) |-> !reenc_pad_valid);

  a_reenc_pair_joined :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    reenc_merge_push |-> (reenc_pad_valid == reenc_merge_read));

  a_reenc_pair_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (reenc_pad_valid && reenc_land_valid) |-> (reenc_land_kind == REENC_KS_NEW));

endmodule

bind cie_tracker cie_tracker_checker u_tracker_checker (
    .*,
    .reenc_land_valid (u_reenc.land_valid),
    .reenc_land_kind  (u_reenc.land_kind),
    .reenc_pad_valid  (u_reenc.pad_valid_q),
    .reenc_merge_push (u_reenc.merge_push),
    .reenc_merge_ready(u_reenc.u_merge_queue.in_ready_o),
    .reenc_merge_read (u_reenc.merge_in.read)
);
