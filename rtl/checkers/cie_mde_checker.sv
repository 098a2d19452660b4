// Metadata engine checker

module cie_mde_checker
  import cie_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic trk_mde_lookup_valid_i,
    input logic mde_trk_lookup_ready_o,
    input logic trk_mde_incr_valid_i,
    input logic mde_trk_incr_ready_o,
    input logic mde_trk_incr_answer_valid_o,
    input logic mde_trk_answer_valid_o,
    // Only some fields of the requests and answers are checked here.
    /* verilator lint_off UNUSEDSIGNAL */
    input ctr_lookup_t trk_mde_lookup_i,
    input ctr_answer_t mde_trk_answer_o,
    input ctr_incr_answer_t mde_trk_incr_answer_o,
    input ctr_incr_t trk_mde_incr_i,
    input mem_req_t mde_mem_req_o,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic trk_mde_ctr_held_i,
    input logic mde_mem_req_valid_o,
    input logic mde_tree_ready_o,
    input logic mde_tree_init_busy_o,
    input logic mde_tree_failed_o,
    input logic mde_ctr_open_o,
    input logic mde_tree_init_o,
    input logic mde_rng_epoch_req_o,
    input logic rng_mde_epoch_valid_i,
    input logic mde_fault_valid_o,
    input logic mdc_evict_valid,
    input logic mdc_evict_ready,
    input logic evb_hit,
    input cie_mdc_pkg::mdc_lookup_status_e mdc_lookup_answer_status,
    input logic walk_start,
    input cie_mde_pkg::walk_idx_t walk_free_slot,
    input logic [(1<<cie_mde_pkg::WALK_IDX_W)-1:0] walk_end,
    input logic [CHAIN_SLOTS-1:0] chain_take,
    input logic [CHAIN_SLOTS-1:0] chain_end,
    input logic walk_free,
    input logic chain_idle,
    input logic evb_room,
    input logic mdc_fill_valid,
    input logic waits_empty,
    input cie_mde_pkg::chain_state_e chain_state[CHAIN_SLOTS]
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

  // A MAJOR answer gives a major other than the one the increment carried.
  major_t incr_major_q[CTR_INCR_LATENCY];

  always_ff @(posedge clk_i) begin
    incr_major_q[0] <= trk_mde_incr_i.major;
    for (int unsigned s = 1; s < CTR_INCR_LATENCY; s++) begin
      incr_major_q[s] <= incr_major_q[s-1];
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mde_trk_incr_answer_valid_o && (mde_trk_incr_answer_o.status == CTR_INCR_MAJOR)
      |-> mde_trk_incr_answer_o.major != incr_major_q[CTR_INCR_LATENCY-1])
  else $error("MAJOR answer with the major of its increment");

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

  // Walk and chain times
  // Simulation-only: the mean and longest cycles from a walk's start to its
  // end and from a chain's victim to its end, printed at the end of every run
  // that had one.
  localparam int unsigned WALK_CODES = 1 << cie_mde_pkg::WALK_IDX_W;

  longint unsigned profile_cycle_q;
  longint unsigned walk_start_q[WALK_CODES];
  longint unsigned walk_sum_q;
  longint unsigned walk_count_q;
  longint unsigned walk_max_q;
  longint unsigned chain_start_q[CHAIN_SLOTS];
  bit chain_open_q[CHAIN_SLOTS];
  longint unsigned chain_sum_q;
  longint unsigned chain_count_q;
  longint unsigned chain_max_q;

  initial begin
    profile_cycle_q = 0;
    walk_sum_q = 0;
    walk_count_q = 0;
    walk_max_q = 0;
    for (int unsigned c = 0; c < CHAIN_SLOTS; c++) begin
      chain_start_q[c] = 0;
      chain_open_q[c]  = 1'b0;
    end
    chain_sum_q   = 0;
    chain_count_q = 0;
    chain_max_q   = 0;
  end

  // Several walks or chains can end in one cycle, so the sums are gathered
  // in locals first.
  always @(posedge clk_i) begin
    longint unsigned walk_sum;
    longint unsigned walk_count;
    longint unsigned walk_max;
    longint unsigned chain_sum;
    longint unsigned chain_count;
    longint unsigned chain_max;
    walk_sum = walk_sum_q;
    walk_count = walk_count_q;
    walk_max = walk_max_q;
    chain_sum = chain_sum_q;
    chain_count = chain_count_q;
    chain_max = chain_max_q;
    if (rst_ni) begin
      profile_cycle_q <= profile_cycle_q + 1;
      for (int unsigned s = 0; s < WALK_CODES; s++) begin
        if (walk_end[s]) begin
          walk_sum += profile_cycle_q - walk_start_q[s];
          walk_count += 1;
          if (profile_cycle_q - walk_start_q[s] > walk_max) begin
            walk_max = profile_cycle_q - walk_start_q[s];
          end
        end
      end
      if (walk_start) begin
        walk_start_q[walk_free_slot] <= profile_cycle_q;
      end
      for (int unsigned c = 0; c < CHAIN_SLOTS; c++) begin
        if (chain_end[c] && chain_open_q[c]) begin
          chain_sum += profile_cycle_q - chain_start_q[c];
          chain_count += 1;
          if (profile_cycle_q - chain_start_q[c] > chain_max) begin
            chain_max = profile_cycle_q - chain_start_q[c];
          end
        end
        if (chain_take[c]) begin
          chain_start_q[c] <= profile_cycle_q;
          chain_open_q[c]  <= 1'b1;
        end else if (chain_end[c]) begin
          chain_open_q[c] <= 1'b0;
        end
      end
      walk_sum_q <= walk_sum;
      walk_count_q <= walk_count;
      walk_max_q <= walk_max;
      chain_sum_q <= chain_sum;
      chain_count_q <= chain_count;
      chain_max_q <= chain_max;
    end
  end

  // Chain slot cycles by chain state, for the trace's status line
  localparam int unsigned CHAIN_STATES = 17;

  longint unsigned state_cycles_q[CHAIN_STATES];

  initial begin
    for (int unsigned s = 0; s < CHAIN_STATES; s++) begin
      state_cycles_q[s] = 0;
    end
  end

  always @(posedge clk_i) begin
    longint unsigned cycles[CHAIN_STATES];
    cycles = state_cycles_q;
    if (rst_ni) begin
      for (int unsigned c = 0; c < CHAIN_SLOTS; c++) begin
        if (32'(chain_state[c]) < CHAIN_STATES) begin
          cycles[32'(chain_state[c])] += 1;
        end
      end
      state_cycles_q <= cycles;
    end
  end

  // Walk and chain trace, with +mde_trace, and a status line every 10,000 cycles
  bit trace_on;

  initial trace_on = $test$plusargs("mde_trace");

  always @(posedge clk_i) begin
    if (rst_ni && trace_on) begin
      if (walk_start) begin
        $display("[mde] %0d walk start slot %0d", profile_cycle_q, walk_free_slot);
      end
      for (int unsigned s = 0; s < WALK_CODES; s++) begin
        if (walk_end[s]) begin
          $display("[mde] %0d walk end slot %0d after %0d", profile_cycle_q, s,
                   profile_cycle_q - walk_start_q[s]);
        end
      end
      for (int unsigned c = 0; c < CHAIN_SLOTS; c++) begin
        if (chain_take[c]) begin
          $display("[mde] %0d chain start slot %0d", profile_cycle_q, c);
        end
        if (chain_end[c]) begin
          $display("[mde] %0d chain end slot %0d", profile_cycle_q, c);
        end
      end
      if (profile_cycle_q % 10000 == 0) begin
        $display("[mde] %0d status: slot free %0d, chain idle %0d, room %0d, fill %0d, %s %0d %0d",
                 profile_cycle_q, walk_free, chain_idle, evb_room, mdc_fill_valid,
                 "waits empty, lookup valid", waits_empty, trk_mde_lookup_valid_i);
        $display("[mde] %0d chain slot cycles by state: %s", profile_cycle_q, state_summary());
      end
    end
  end

  function automatic string state_summary();
    string text = "";
    for (int unsigned s = 0; s < CHAIN_STATES; s++) begin
      text = {text, $sformatf(" %s %0d", cie_mde_pkg::chain_state_e'(s), state_cycles_q[s])};
    end
    return text;
  endfunction

  final begin
    if (walk_count_q != 0 || chain_count_q != 0) begin
      $display(
          "PERF %s metadata walks %0d, mean %0.1f cycles, longest %0d, %s %0d, mean %0.1f cycles, longest %0d",
          (BUILD_ID == 0) ? "large" : "small", walk_count_q,
          (walk_count_q != 0) ? real'(walk_sum_q) / real'(walk_count_q) : 0.0, walk_max_q,
          "chains", chain_count_q,
          (chain_count_q != 0) ? real'(chain_sum_q) / real'(chain_count_q) : 0.0, chain_max_q);
    end
  end

endmodule

bind cie_mde cie_mde_checker u_mde_checker (
    .clk_i                      (clk_i),
    .rst_ni                     (rst_ni),
    .trk_mde_lookup_valid_i     (trk_mde_lookup_valid_i),
    .mde_trk_lookup_ready_o     (mde_trk_lookup_ready_o),
    .trk_mde_lookup_i           (trk_mde_lookup_i),
    .trk_mde_incr_i             (trk_mde_incr_i),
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
    .mdc_lookup_answer_status   (mdc_lookup_answer.status),
    .walk_start                 (p1_walk_start || commit_walk_start),
    .walk_free_slot             (walk_free_slot),
    .walk_end                   (walk_end),
    .chain_take                 (chain_take),
    .chain_end                  (chain_end),
    .walk_free                  (walk_free),
    .chain_idle                 (chain_idle),
    .evb_room                   (evb_room),
    .mdc_fill_valid             (mdc_fill_valid),
    .waits_empty                (waits_empty),
    .chain_state                (u_evb.chain_state)
);
