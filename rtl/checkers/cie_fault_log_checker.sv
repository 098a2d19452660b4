// Fault log checker

// verilator lint_off SYNCASYNCNET
// The checker samples the reset synchronously to disable its properties.

module cie_fault_log_checker
  import cie_pkg::*;
#(
    parameter  int unsigned DEPTH   = 16,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1),
    localparam int unsigned LOST_W  = 16
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       trk_fault_valid_i,
    input fault_event_t               trk_fault_i,
    input logic                       mde_fault_valid_i,
    input fault_event_t               mde_fault_i,
    input logic                       regs_flt_pop_i,
    input logic                       regs_flt_clear_lost_i,
    input logic         [COUNT_W-1:0] flt_regs_count_o,
    input logic         [ LOST_W-1:0] flt_regs_lost_o,
    input fault_event_t               flt_regs_head_o,
    input logic                       flt_regs_logged_o,
    input logic                       flt_regs_dropped_o
);

  localparam int unsigned PTR_W = $clog2(DEPTH);

  // Simulation starts flops at random values and an asynchronous reset held from
  // time zero takes effect only at the first edge, so reset checks start one edge in.
  bit reset_held_q = 1'b0;

  always @(posedge clk_i) begin
    reset_held_q <= !rst_ni;
  end

  // ring-buffer model of the log, filled in source order
  fault_event_t model_q[DEPTH];
  logic [PTR_W-1:0] model_head_q;
  int unsigned model_count_q;
  int unsigned model_lost_q;
  int unsigned arrivals;
  int unsigned room;
  int unsigned taken;

  assign arrivals = 32'(trk_fault_valid_i) + 32'(mde_fault_valid_i);
  assign room = DEPTH - model_count_q;
  assign taken = (arrivals < room) ? arrivals : room;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_head_q  <= '0;
      model_count_q <= 0;
      model_lost_q  <= 0;
    end else begin
      logic [PTR_W-1:0] tail;
      int unsigned lost;
      tail = model_head_q + PTR_W'(model_count_q);
      if (taken != 0) begin
        model_q[tail] <= trk_fault_valid_i ? trk_fault_i : mde_fault_i;
      end
      if (taken == 2) begin
        model_q[tail+1'b1] <= mde_fault_i;
      end
      if (regs_flt_pop_i && (model_count_q != 0)) begin
        model_head_q  <= model_head_q + 1'b1;
        model_count_q <= model_count_q + taken - 1;
      end else begin
        model_count_q <= model_count_q + taken;
      end
      lost = (regs_flt_clear_lost_i ? 0 : model_lost_q) + arrivals - taken;
      model_lost_q <= (lost > 65535) ? 65535 : lost;
    end
  end

  // fill, lost count and oldest entry follow the model
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(flt_regs_count_o) == model_count_q && 32'(flt_regs_lost_o) == model_lost_q);

  assert property (@(posedge clk_i) disable iff (!rst_ni) flt_regs_count_o <= COUNT_W'(DEPTH));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (model_count_q != 0) |-> flt_regs_head_o == model_q[model_head_q]);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (flt_regs_count_o == '0) |-> flt_regs_head_o == '0);

  // interrupt events
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    flt_regs_logged_o == (taken != 0) && flt_regs_dropped_o == (arrivals > taken));

  // empty after reset
  assert property (@(posedge clk_i) !rst_ni && reset_held_q |->
      flt_regs_count_o == '0 && flt_regs_lost_o == '0);

  // well-formed events from both sources
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    trk_fault_valid_i |-> trk_fault_i.kind inside {FAULT_DATA_TAG, FAULT_DATA_MEM, FAULT_KEY_WAIT}
        && trk_fault_i.slot < slot_t'(KEY_IDS));

  // The tracker port also carries the line faults of a re-encryption job,
  // which are internal. Key waits come only from requests.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    trk_fault_valid_i && trk_fault_i.internal |->
        trk_fault_i.kind inside {FAULT_DATA_TAG, FAULT_DATA_MEM}
        && trk_fault_i.id == '0 && !trk_fault_i.write);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mde_fault_valid_i |-> mde_fault_i.kind inside {[FAULT_DATA_TAG:FAULT_KEY_WAIT]});

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mde_fault_valid_i && mde_fault_i.internal |-> mde_fault_i.id == '0 && !mde_fault_i.write);

endmodule

bind cie_fault_log cie_fault_log_checker #(
    .DEPTH(DEPTH)
) u_fault_log_checker (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .trk_fault_valid_i    (trk_fault_valid_i),
    .trk_fault_i          (trk_fault_i),
    .mde_fault_valid_i    (mde_fault_valid_i),
    .mde_fault_i          (mde_fault_i),
    .regs_flt_pop_i       (regs_flt_pop_i),
    .regs_flt_clear_lost_i(regs_flt_clear_lost_i),
    .flt_regs_count_o     (flt_regs_count_o),
    .flt_regs_lost_o      (flt_regs_lost_o),
    .flt_regs_head_o      (flt_regs_head_o),
    .flt_regs_logged_o    (flt_regs_logged_o),
    .flt_regs_dropped_o   (flt_regs_dropped_o)
);
