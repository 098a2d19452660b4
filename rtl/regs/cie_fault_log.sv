// Fault log FIFO

module cie_fault_log
  import cie_pkg::*;
#(
    parameter  int unsigned DEPTH   = 16,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1),
    localparam int unsigned LOST_W  = 16
) (
    input logic clk_i,
    input logic rst_ni,

    // fault sources, the tracker's entry goes first
    input logic         trk_fault_valid_i,
    input fault_event_t trk_fault_i,
    input logic         mde_fault_valid_i,
    input fault_event_t mde_fault_i,

    // register access
    input  logic                       regs_flt_pop_i,
    input  logic                       regs_flt_clear_lost_i,
    output logic         [COUNT_W-1:0] flt_regs_count_o,
    output logic         [ LOST_W-1:0] flt_regs_lost_o,
    output fault_event_t               flt_regs_head_o,
    output logic                       flt_regs_logged_o,
    output logic                       flt_regs_dropped_o
);

  // Entry 0 is always the oldest, so the head needs no read mux behind the
  // APB decode. A pop shifts every entry down by one.
  fault_event_t entry_q[DEPTH];
  logic [COUNT_W-1:0] count_q;
  logic [LOST_W-1:0] lost_q;

  logic first_valid;
  logic second_valid;
  fault_event_t first_event;
  logic first_take;
  logic second_take;
  logic [1:0] dropped;
  logic pop;
  logic [COUNT_W-1:0] kept;
  logic [LOST_W:0] lost_sum;

  // order the two sources
  assign first_valid = trk_fault_valid_i || mde_fault_valid_i;
  assign second_valid = trk_fault_valid_i && mde_fault_valid_i;
  assign first_event = trk_fault_valid_i ? trk_fault_i : mde_fault_i;

  // Room is judged on the fill at the start of the cycle, so a pop in the
  // same cycle does not save an entry that arrives while the log is full.
  assign first_take = first_valid && (count_q < COUNT_W'(DEPTH));
  assign second_take = second_valid && (count_q < COUNT_W'(DEPTH - 1));
  assign dropped = 2'(first_valid && !first_take) + 2'(second_valid && !second_take);

  assign pop = regs_flt_pop_i && (count_q != '0);
  assign kept = count_q - COUNT_W'(pop);

  // shift on a pop and append behind the kept entries
  for (genvar e = 0; e < DEPTH; e++) begin : g_entry
    localparam logic [COUNT_W-1:0] POSITION = COUNT_W'(e);

    logic first_here;
    logic second_here;
    fault_event_t shifted;

    assign first_here  = first_take && (kept == POSITION);
    assign second_here = second_take && (kept + 1'b1 == POSITION);
    if (e < DEPTH - 1) begin : g_shift
      assign shifted = entry_q[e+1];
    end else begin : g_last
      assign shifted = entry_q[e];
    end

    always_ff @(posedge clk_i) begin
      if (first_here) begin
        entry_q[e] <= first_event;
      end else if (second_here) begin
        entry_q[e] <= mde_fault_i;
      end else if (pop) begin
        entry_q[e] <= shifted;
      end
    end
  end

  // fill and lost count
  assign lost_sum = (LOST_W + 1)'(regs_flt_clear_lost_i ? '0 : lost_q) + (LOST_W + 1)'(dropped);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      lost_q  <= '0;
    end else begin
      if (pop || first_take) begin
        count_q <= kept + COUNT_W'(first_take) + COUNT_W'(second_take);
      end
      if (regs_flt_clear_lost_i || (dropped != '0)) begin
        lost_q <= lost_sum[LOST_W] ? '1 : lost_sum[LOST_W-1:0];
      end
    end
  end

  assign flt_regs_count_o = count_q;
  assign flt_regs_lost_o = lost_q;
  assign flt_regs_head_o = (count_q != '0) ? entry_q[0] : '0;
  assign flt_regs_logged_o = first_take;
  assign flt_regs_dropped_o = (dropped != '0);

endmodule
