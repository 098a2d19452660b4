// Traffic and miss counters

module cie_counters
  import cie_pkg::*;
#(
    localparam int unsigned COUNTERS  = 13,
    localparam int unsigned COUNTER_W = 32
) (
    input logic clk_i,
    input logic rst_ni,

    // answered runs
    input logic       trk_cnt_read_valid_i,
    input run_event_t trk_cnt_read_i,
    input logic       trk_cnt_write_valid_i,
    input run_event_t trk_cnt_write_i,

    // metadata, key and overflow events
    input mde_count_t mde_count_i,
    input logic       pkc_cnt_key_miss_i,
    input logic       reenc_cnt_overflow_i,

    output logic [COUNTERS-1:0][COUNTER_W-1:0] cnt_regs_value_o
);

  typedef enum int unsigned {
    CNT_READ_LINES   = 0,
    CNT_WRITE_LINES  = 1,
    CNT_ERROR_LINES  = 2,
    CNT_BYPASS_LINES = 3,
    CNT_XTS_LINES    = 4,
    CNT_CTR_LINES    = 5,
    CNT_CTR_HITS     = 6,
    CNT_CTR_MISSES   = 7,
    CNT_META_FETCHES = 8,
    CNT_TAG_FETCHES  = 9,
    CNT_META_WRITES  = 10,
    CNT_KEY_MISSES   = 11,
    CNT_OVERFLOWS    = 12
  } counter_e;

  logic [COUNTERS-1:0][COUNTER_W-1:0] count_q;
  logic [COUNTERS-1:0][1:0] step;
  logic read_attributed;
  logic write_attributed;

  // An access fault or an error burst has no policy to count under.
  assign read_attributed  = trk_cnt_read_valid_i && trk_cnt_read_i.attributed;
  assign write_attributed = trk_cnt_write_valid_i && trk_cnt_write_i.attributed;

  // increments of this cycle
  always_comb begin
    step = '0;
    step[CNT_READ_LINES] = 2'(trk_cnt_read_valid_i);
    step[CNT_WRITE_LINES] = 2'(trk_cnt_write_valid_i);
    step[CNT_ERROR_LINES] = 2'(trk_cnt_read_valid_i && trk_cnt_read_i.error)
        + 2'(trk_cnt_write_valid_i && trk_cnt_write_i.error);
    step[CNT_BYPASS_LINES] = 2'(read_attributed && (trk_cnt_read_i.policy == POLICY_BYPASS))
        + 2'(write_attributed && (trk_cnt_write_i.policy == POLICY_BYPASS));
    step[CNT_XTS_LINES] = 2'(read_attributed && (trk_cnt_read_i.policy == POLICY_XTS))
        + 2'(write_attributed && (trk_cnt_write_i.policy == POLICY_XTS));
    step[CNT_CTR_LINES] = 2'(read_attributed && (trk_cnt_read_i.policy == POLICY_CTR))
        + 2'(write_attributed && (trk_cnt_write_i.policy == POLICY_CTR));
    step[CNT_CTR_HITS] = 2'(mde_count_i.ctr_hit);
    step[CNT_CTR_MISSES] = 2'(mde_count_i.ctr_miss);
    step[CNT_META_FETCHES] = 2'(mde_count_i.meta_fetch);
    step[CNT_TAG_FETCHES] = 2'(mde_count_i.tag_fetch);
    step[CNT_META_WRITES] = 2'(mde_count_i.meta_write);
    step[CNT_KEY_MISSES] = 2'(pkc_cnt_key_miss_i);
    step[CNT_OVERFLOWS] = 2'(reenc_cnt_overflow_i);
  end

  // Register the increments, so that no event from another unit reaches an
  // adder in its own cycle. A count moves a cycle after its event.
  logic [COUNTERS-1:0][1:0] step_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= '0;
    end else begin
      step_q <= step;
    end
  end

  // add and wrap
  for (genvar c = 0; c < COUNTERS; c++) begin : g_counter
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q[c] <= '0;
      end else if (step_q[c] != '0) begin
        count_q[c] <= count_q[c] + COUNTER_W'(step_q[c]);
      end
    end
  end

  assign cnt_regs_value_o = count_q;

endmodule
