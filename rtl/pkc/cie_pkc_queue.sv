// Page-key cache derivation queues

module cie_pkc_queue
  import cie_pkg::*;
  import cie_pkc_pkg::*;
#(
    parameter  int unsigned ENTRIES = PKC_ENTRIES,
    localparam int unsigned ENTRY_W = $clog2(ENTRIES),
    localparam int unsigned COUNT_W = ENTRY_W + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // entries that need a key, from the lookup's second stage
    input logic     push_valid_i,
    input logic     push_chain_i,
    input pkc_idx_t push_entry_i,

    // derivation request free for a load, and the job to ask for again
    input logic     unit_free_i,
    input logic     load_hold_i,
    input logic     retry_valid_i,
    input pkc_idx_t retry_entry_i,

    // entry flags read by the candidate check
    input logic [ENTRIES-1:0] entry_need_i,

    // candidate two cycles after its read, and whether it loads a request
    output logic                   candidate_valid_o,
    output pkc_idx_t               candidate_entry_o,
    output logic     [ENTRIES-1:0] candidate_onehot_o,
    output logic                   load_o,

    // queue fill for the checker
    output logic [COUNT_W-1:0] order_count_o,
    output logic [COUNT_W-1:0] chain_count_o
);

  localparam int unsigned RUN_W = $clog2(CHAIN_RUN + 1);

  typedef logic [ENTRIES-1:0] entry_vec_t;
  typedef logic [ENTRY_W-1:0] queue_ptr_t;
  typedef logic [COUNT_W-1:0] queue_count_t;

  // queue a candidate comes from
  typedef enum logic [1:0] {
    SOURCE_RETRY = 2'd0,
    SOURCE_CHAIN = 2'd1,
    SOURCE_ORDER = 2'd2
  } queue_source_e;

  logic                        push_valid_q;
  logic                        push_chain_q;
  pkc_idx_t                    push_entry_q;
  logic                        order_push;
  logic                        chain_push;
  logic                        bypass;
  logic                        order_write;
  logic                        chain_write;
  entry_vec_t                  order_member_q;
  entry_vec_t                  chain_member_q;
  queue_ptr_t                  order_head_q;
  queue_ptr_t                  order_tail_q;
  queue_count_t                order_count_q;
  queue_ptr_t                  chain_head_q;
  queue_ptr_t                  chain_tail_q;
  queue_count_t                chain_count_q;
  logic          [ENTRY_W-1:0] order_read_entry;
  logic          [ENTRY_W-1:0] chain_read_entry;
  logic          [  RUN_W-1:0] chain_run_q;
  logic                        retry_pending_q;
  pkc_idx_t                    retry_entry_q;
  logic                        derive_idle;
  logic                        pop_retry;
  logic                        pop_chain;
  logic                        pop_order;
  logic                        candidate_valid_q;
  queue_source_e               candidate_source_q;
  pkc_idx_t                    candidate_entry;
  entry_vec_t                  candidate_onehot;
  logic                        pick_valid_q;
  queue_source_e               pick_source_q;
  pkc_idx_t                    pick_entry_q;
  entry_vec_t                  pick_onehot_q;
  logic                        derive_load;

  // take pushes a cycle after the lookup, so that they start from flops
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_valid_q <= 1'b0;
      push_chain_q <= 1'b0;
      push_entry_q <= '0;
    end else begin
      push_valid_q <= push_valid_i;
      if (push_valid_i) begin
        push_chain_q <= push_chain_i;
        push_entry_q <= push_entry_i;
      end
    end
  end

  // An entry sits in each queue at most once, so neither queue can overflow.
  // An entry that is still listed keeps its place, and the entry read out of
  // a queue in this cycle no longer counts as listed there.
  assign order_push = push_valid_q && !push_chain_q && !(order_member_q[push_entry_q]
      && !(candidate_valid_q && candidate_source_q == SOURCE_ORDER
      && candidate_entry == push_entry_q));
  assign chain_push = push_valid_q && push_chain_q && !(chain_member_q[push_entry_q]
      && !(candidate_valid_q && candidate_source_q == SOURCE_CHAIN
      && candidate_entry == push_entry_q));

  // Issue one derivation at a time, picked once the running job has handed
  // over its result, while that key is still being installed. A retried job
  // goes first, then the chain queue, then the order queue. After CHAIN_RUN
  // chain keys in a row the order queue gets the next turn, so no key waits
  // without bound.
  assign derive_idle = unit_free_i && !candidate_valid_q && !pick_valid_q;
  assign pop_retry = derive_idle && retry_pending_q;
  assign pop_chain = derive_idle && !retry_pending_q && chain_count_q != '0
      && (order_count_q == '0 || chain_run_q < RUN_W'(CHAIN_RUN));
  assign pop_order = derive_idle && !retry_pending_q && !pop_chain && order_count_q != '0;

  // A key pushed while both queues are empty and the unit is free goes
  // straight to the pick, two cycles ahead of a pass through the queue RAM.
  assign bypass = (order_push || chain_push) && derive_idle && !retry_pending_q
      && order_count_q == '0 && chain_count_q == '0;
  assign order_write = order_push && !bypass;
  assign chain_write = chain_push && !bypass;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_head_q   <= '0;
      order_tail_q   <= '0;
      order_count_q  <= '0;
      chain_head_q   <= '0;
      chain_tail_q   <= '0;
      chain_count_q  <= '0;
      order_member_q <= '0;
      chain_member_q <= '0;
    end else begin
      if (order_write) begin
        order_tail_q <= order_tail_q == queue_ptr_t'(ENTRIES - 1) ? '0 : order_tail_q + 1'b1;
      end
      if (pop_order) begin
        order_head_q <= order_head_q == queue_ptr_t'(ENTRIES - 1) ? '0 : order_head_q + 1'b1;
      end
      order_count_q <= order_count_q + queue_count_t'(order_write) - queue_count_t'(pop_order);
      if (chain_write) begin
        chain_tail_q <= chain_tail_q == queue_ptr_t'(ENTRIES - 1) ? '0 : chain_tail_q + 1'b1;
      end
      if (pop_chain) begin
        chain_head_q <= chain_head_q == queue_ptr_t'(ENTRIES - 1) ? '0 : chain_head_q + 1'b1;
      end
      chain_count_q <= chain_count_q + queue_count_t'(chain_write) - queue_count_t'(pop_chain);
      for (int unsigned e = 0; e < ENTRIES; e++) begin
        if (order_write && push_entry_q == pkc_idx_t'(e)) begin
          order_member_q[e] <= 1'b1;
        end else if (candidate_valid_q && candidate_source_q == SOURCE_ORDER
                     && candidate_onehot[e]) begin
          order_member_q[e] <= 1'b0;
        end
        if (chain_write && push_entry_q == pkc_idx_t'(e)) begin
          chain_member_q[e] <= 1'b1;
        end else if (candidate_valid_q && candidate_source_q == SOURCE_CHAIN
                     && candidate_onehot[e]) begin
          chain_member_q[e] <= 1'b0;
        end
      end
    end
  end

  // order queue, entry numbers in arrival order
  cie_ram_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(ENTRIES)
  ) u_order_queue (
      .clk_i    (clk_i),
      .wr_en_i  (order_write),
      .wr_addr_i(order_tail_q),
      .wr_data_i(push_entry_q[ENTRY_W-1:0]),
      .rd_en_i  (pop_order),
      .rd_addr_i(order_head_q),
      .rd_data_o(order_read_entry)
  );

  // chain queue
  cie_ram_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(ENTRIES)
  ) u_chain_queue (
      .clk_i    (clk_i),
      .wr_en_i  (chain_write),
      .wr_addr_i(chain_tail_q),
      .wr_data_i(push_entry_q[ENTRY_W-1:0]),
      .rd_en_i  (pop_chain),
      .rd_addr_i(chain_head_q),
      .rd_data_o(chain_read_entry)
  );

  // Check the candidate in the cycle after its read. An entry that lost its
  // key or was already derived through the other queue is dropped here.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      candidate_valid_q  <= 1'b0;
      candidate_source_q <= SOURCE_RETRY;
    end else begin
      candidate_valid_q <= pop_retry || pop_chain || pop_order;
      if (pop_retry) begin
        candidate_source_q <= SOURCE_RETRY;
      end else if (pop_chain) begin
        candidate_source_q <= SOURCE_CHAIN;
      end else if (pop_order) begin
        candidate_source_q <= SOURCE_ORDER;
      end
    end
  end

  always_comb begin
    unique case (candidate_source_q)
      SOURCE_CHAIN: candidate_entry = pkc_idx_t'(chain_read_entry);
      SOURCE_ORDER: candidate_entry = pkc_idx_t'(order_read_entry);
      default: candidate_entry = retry_entry_q;
    endcase
  end

  always_comb begin
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      candidate_onehot[e] = candidate_entry == pkc_idx_t'(e);
    end
  end

  // Register the candidate as an entry number and as a one-hot vector, so
  // that every read of entry state for the load is an AND-OR over flops and
  // not a wide multiplexer behind the queue's read data.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q  <= 1'b0;
      pick_source_q <= SOURCE_RETRY;
    end else begin
      pick_valid_q <= candidate_valid_q || bypass;
      if (candidate_valid_q) begin
        pick_source_q <= candidate_source_q;
      end else if (bypass) begin
        pick_source_q <= push_chain_q ? SOURCE_CHAIN : SOURCE_ORDER;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (candidate_valid_q) begin
      pick_entry_q  <= candidate_entry;
      pick_onehot_q <= candidate_onehot;
    end else if (bypass) begin
      pick_entry_q <= push_entry_q;
      for (int unsigned e = 0; e < ENTRIES; e++) begin
        pick_onehot_q[e] <= push_entry_q == pkc_idx_t'(e);
      end
    end
  end

  // The load looks at registered entry state only, so a kill in the cycle of
  // the load is not seen here. It starts the job dead instead, and the key
  // store's answer to it is dropped like that of a job killed in flight. A
  // pick whose entry is taken by a new key in this cycle is dropped, because
  // the job would carry the old key's context.
  assign derive_load = pick_valid_q && |(entry_need_i & pick_onehot_q) && !load_hold_i;

  // chain keys issued since the order queue last had a turn
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chain_run_q <= '0;
    end else if (derive_load && pick_source_q == SOURCE_CHAIN) begin
      if (chain_run_q != RUN_W'(CHAIN_RUN)) begin
        chain_run_q <= chain_run_q + 1'b1;
      end
    end else if (derive_load && pick_source_q == SOURCE_ORDER) begin
      chain_run_q <= '0;
    end
  end

  // a job to ask for again waits for the unit ahead of both queues
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retry_pending_q <= 1'b0;
      retry_entry_q   <= '0;
    end else if (retry_valid_i) begin
      retry_pending_q <= 1'b1;
      retry_entry_q   <= retry_entry_i;
    end else if (pop_retry) begin
      retry_pending_q <= 1'b0;
    end
  end

  assign candidate_valid_o = pick_valid_q;
  assign candidate_entry_o = pick_entry_q;
  assign candidate_onehot_o = pick_onehot_q;
  assign load_o = derive_load;
  assign order_count_o = order_count_q;
  assign chain_count_o = chain_count_q;

endmodule
