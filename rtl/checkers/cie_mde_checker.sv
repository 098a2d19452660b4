// Metadata engine checker

module cie_mde_checker
  import cie_pkg::*;
(
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            trk_mde_lookup_valid_i,
    input logic                            mde_trk_lookup_ready_o,
    input logic                            trk_mde_incr_valid_i,
    input logic                            mde_trk_incr_ready_o,
    input logic                            mde_trk_incr_answer_valid_o,
    input logic                            mde_trk_answer_valid_o,
    // Only the status of an answer is checked here.
    /* verilator lint_off UNUSEDSIGNAL */
    input ctr_lookup_t                     trk_mde_lookup_i,
    input ctr_answer_t                     mde_trk_answer_o,
    input ctr_incr_answer_t                mde_trk_incr_answer_o,
    input mem_req_t                        mde_mem_req_o,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                            trk_mde_ctr_held_i,
    input logic                            mde_mem_req_valid_o,
    input logic                            mde_tree_ready_o,
    input logic                            mde_tree_init_busy_o,
    input logic                            mde_tree_failed_o,
    input logic                            mde_ctr_open_o,
    input logic                            mde_tree_init_o,
    input logic                            mde_rng_epoch_req_o,
    input logic                            rng_mde_epoch_valid_i,
    input logic                            mde_fault_valid_o,
    input logic                            mdc_evict_valid,
    input logic                            mdc_evict_ready,
    input logic                            evb_hit,
    input cie_mdc_pkg::mdc_lookup_status_e mdc_lookup_answer_status
);
  import cie_mdc_pkg::*;


  // Simulation starts flops at random values and an asynchronous reset held from
  // time zero takes effect only at the first edge, so reset checks start one edge in.
  bit reset_held_q = 1'b0;

  always @(posedge clk_i) begin
    reset_held_q <= !rst_ni;
  end

  // one answer per accepted lookup, by tracker entry
  logic [TRACKERS-1:0] lookup_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_open_q <= '0;
    end else begin
      if (mde_trk_answer_valid_o) begin
        lookup_open_q[mde_trk_answer_o.idx] <= 1'b0;
      end
      if (trk_mde_lookup_valid_i && mde_trk_lookup_ready_o) begin
        lookup_open_q[trk_mde_lookup_i.idx] <= 1'b1;
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mde_trk_answer_valid_o |-> lookup_open_q[mde_trk_answer_o.idx])
  else $error("answer for a tracker entry without a lookup");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      trk_mde_lookup_valid_i && mde_trk_lookup_ready_o |-> !lookup_open_q[trk_mde_lookup_i.idx]
      || (mde_trk_answer_valid_o && mde_trk_answer_o.idx == trk_mde_lookup_i.idx))
  else $error("second lookup of a tracker entry before its answer");

  // quiet in reset
  assert property (@(posedge clk_i) reset_held_q && !rst_ni |-> !mde_trk_answer_valid_o
      && !mde_trk_incr_answer_valid_o && !mde_mem_req_valid_o && !mde_fault_valid_o
      && !mde_tree_ready_o && !mde_tree_init_busy_o)
  else $error("valid or tree status high in reset");

  // increments answer after a fixed latency
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      trk_mde_incr_valid_i && mde_trk_incr_ready_o |-> ##CTR_INCR_LATENCY
      mde_trk_incr_answer_valid_o)
  else $error("increment answer not CTR_INCR_LATENCY cycles after the increment");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mde_trk_incr_answer_valid_o |-> mde_trk_incr_answer_o.status != CTR_INCR_RESERVED)
  else $error("increment answer with the reserved status");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mde_trk_answer_valid_o |-> mde_trk_answer_o.status != CTR_RESERVED)
  else $error("lookup answer with the reserved status");

  // tree state
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mde_ctr_open_o == (mde_tree_ready_o && !mde_tree_init_busy_o && !mde_tree_failed_o))
  else $error("counter-mode open flag differs from the tree state");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mde_trk_answer_valid_o && mde_trk_answer_o.status == CTR_OK |-> $past(
      mde_ctr_open_o
  ))
  else $error("counter answered OK while the tree was not open");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mde_tree_init_o |-> mde_tree_init_busy_o && !trk_mde_ctr_held_i)
  else $error("initialization pulse outside a drained initialization");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mde_rng_epoch_req_o && !rng_mde_epoch_valid_i |=> mde_rng_epoch_req_o)
  else $error("epoch request dropped before its epoch");

  // only metadata and tag classes on the memory port
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mde_mem_req_valid_o |-> mde_mem_req_o.id[MEM_ID_W-1-:2] inside {MEM_CLASS_TAG, MEM_CLASS_META})
  else $error("memory request outside the metadata classes");

  // a dirty victim finds its chain reserved
  assert property (@(posedge clk_i) disable iff (!rst_ni) mdc_evict_valid |-> mdc_evict_ready)
  else $error("dirty metadata line evicted without a reserved chain");

  // one copy of a metadata line on chip
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      evb_hit |-> mdc_lookup_answer_status != LOOKUP_HIT)
  else $error("metadata line held in both the cache and the eviction buffer");

endmodule

bind cie_mde cie_mde_checker u_mde_checker (
    .clk_i                      (clk_i),
    .rst_ni                     (rst_ni),
    .trk_mde_lookup_valid_i     (trk_mde_lookup_valid_i),
    .mde_trk_lookup_ready_o     (mde_trk_lookup_ready_o),
    .trk_mde_lookup_i           (trk_mde_lookup_i),
    .trk_mde_incr_valid_i       (trk_mde_incr_valid_i),
    .mde_trk_incr_ready_o       (mde_trk_incr_ready_o),
    .mde_trk_incr_answer_valid_o(mde_trk_incr_answer_valid_o),
    .mde_trk_answer_valid_o     (mde_trk_answer_valid_o),
    .mde_trk_answer_o           (mde_trk_answer_o),
    .mde_trk_incr_answer_o      (mde_trk_incr_answer_o),
    .mde_mem_req_o              (mde_mem_req_o),
    .trk_mde_ctr_held_i         (trk_mde_ctr_held_i),
    .mde_mem_req_valid_o        (mde_mem_req_valid_o),
    .mde_tree_ready_o           (mde_tree_ready_o),
    .mde_tree_init_busy_o       (mde_tree_init_busy_o),
    .mde_tree_failed_o          (mde_tree_failed_o),
    .mde_ctr_open_o             (mde_ctr_open_o),
    .mde_tree_init_o            (mde_tree_init_o),
    .mde_rng_epoch_req_o        (mde_rng_epoch_req_o),
    .rng_mde_epoch_valid_i      (rng_mde_epoch_valid_i),
    .mde_fault_valid_o          (mde_fault_valid_o),
    .mdc_evict_valid            (mdc_evict_valid),
    .mdc_evict_ready            (mdc_evict_ready),
    .evb_hit                    (evb_hit),
    .mdc_lookup_answer_status   (mdc_lookup_answer.status)
);
