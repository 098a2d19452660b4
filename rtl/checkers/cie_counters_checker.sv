// Traffic counter checker

// verilator lint_off SYNCASYNCNET
// The checker samples the reset synchronously to disable its properties.

module cie_counters_checker
  import cie_pkg::*;
#(
    localparam int unsigned COUNTERS  = 13,
    localparam int unsigned COUNTER_W = 32
) (
    input logic                                     clk_i,
    input logic                                     rst_ni,
    input logic                                     trk_cnt_read_valid_i,
    input run_event_t                               trk_cnt_read_i,
    input logic                                     trk_cnt_write_valid_i,
    input run_event_t                               trk_cnt_write_i,
    input mde_count_t                               mde_count_i,
    input logic                                     pkc_cnt_key_miss_i,
    input logic                                     reenc_cnt_overflow_i,
    input logic       [COUNTERS-1:0][COUNTER_W-1:0] cnt_regs_value_o
);

  // Simulation starts flops at random values and an asynchronous reset held from
  // time zero takes effect only at the first edge, so reset checks start one edge in.
  bit reset_held_q = 1'b0;

  always @(posedge clk_i) begin
    reset_held_q <= !rst_ni;
  end

  // expected increments, one table row per counter
  logic [COUNTERS-1:0][1:0] expected;

  always_comb begin
    run_event_t runs[2];
    logic valid[2];

    runs[0]  = trk_cnt_read_i;
    runs[1]  = trk_cnt_write_i;
    valid[0] = trk_cnt_read_valid_i;
    valid[1] = trk_cnt_write_valid_i;
    expected = '0;
    for (int r = 0; r < 2; r++) begin
      if (valid[r]) begin
        expected[r] += 2'd1;
        if (runs[r].error) expected[2] += 2'd1;
        if (runs[r].attributed && (runs[r].policy != POLICY_RESERVED)) begin
          expected[3+int'(runs[r].policy)] += 2'd1;
        end
      end
    end
    expected[6]  = 2'(mde_count_i.ctr_hit);
    expected[7]  = 2'(mde_count_i.ctr_miss);
    expected[8]  = 2'(mde_count_i.meta_fetch);
    expected[9]  = 2'(mde_count_i.tag_fetch);
    expected[10] = 2'(mde_count_i.meta_write);
    expected[11] = 2'(pkc_cnt_key_miss_i);
    expected[12] = 2'(reenc_cnt_overflow_i);
  end

  // events of the previous cycle
  logic [COUNTERS-1:0][1:0] expected_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_q <= '0;
    end else begin
      expected_q <= expected;
    end
  end

  // every counter moves by exactly its events a cycle later, wrapping
  for (genvar c = 0; c < COUNTERS; c++) begin : g_counter
    assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
        rst_ni
    ) |-> cnt_regs_value_o[c] == $past(
        cnt_regs_value_o[c] + COUNTER_W'(expected_q[c])
    ));
  end

  // cleared by reset
  assert property (@(posedge clk_i) !rst_ni && reset_held_q |-> cnt_regs_value_o == '0);

endmodule

bind cie_counters cie_counters_checker u_counters_checker (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .trk_cnt_read_valid_i (trk_cnt_read_valid_i),
    .trk_cnt_read_i       (trk_cnt_read_i),
    .trk_cnt_write_valid_i(trk_cnt_write_valid_i),
    .trk_cnt_write_i      (trk_cnt_write_i),
    .mde_count_i          (mde_count_i),
    .pkc_cnt_key_miss_i   (pkc_cnt_key_miss_i),
    .reenc_cnt_overflow_i (reenc_cnt_overflow_i),
    .cnt_regs_value_o     (cnt_regs_value_o)
);
