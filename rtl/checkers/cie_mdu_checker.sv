// Masked derivation unit checker

// verilator lint_off SYNCASYNCNET
// The checker samples the reset synchronously to disable its properties.

module cie_mdu_checker
  import cie_pkg::*;
(
    input logic          clk_i,
    input logic          rst_ni,
    input logic          ks_mdu_req_valid_i,
    input logic          mdu_ks_req_ready_o,
    input mdu_op_e       ks_mdu_req_op_i,
    input logic    [1:0] ks_mdu_req_blocks_m1_i,
    input logic          mdu_pkc_key_valid_o,
    input logic          mdu_ks_work_valid_o,
    input logic          rng_mdu_valid_i,
    input logic          mdu_rng_take_o,
    input logic          ks_mdu_abort_i,
    input logic          rng_mdu_alarm_i,
    input logic          mdu_busy_o
);

  // Simulation starts flops at random values and an asynchronous reset held from
  // time zero takes effect only at the first edge, so reset checks start one edge in.
  bit reset_held_q = 1'b0;

  logic accept;
  logic stop;
  logic result;
  logic job_open_q;
  logic job_aborted_q;
  mdu_op_e job_op_q;

  always @(posedge clk_i) begin
    reset_held_q <= !rst_ni;
  end

  assign accept = ks_mdu_req_valid_i && mdu_ks_req_ready_o;
  assign stop   = ks_mdu_abort_i || rng_mdu_alarm_i;
  assign result = mdu_pkc_key_valid_o || mdu_ks_work_valid_o;

  // follow each job from acceptance to its result or abort
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_open_q <= 1'b0;
      job_aborted_q <= 1'b0;
      job_op_q <= MDU_OP_ACTIVATE;
    end else if (accept) begin
      job_open_q <= 1'b1;
      job_aborted_q <= 1'b0;
      job_op_q <= ks_mdu_req_op_i;
    end else if (stop && job_open_q) begin
      job_open_q <= 1'b0;
      job_aborted_q <= 1'b1;
    end else if (result) begin
      job_open_q <= 1'b0;
    end
  end

  // quiet in reset
  assert property (@(posedge clk_i) reset_held_q && !rst_ni |-> !mdu_ks_req_ready_o
      && !mdu_rng_take_o && !result && !mdu_busy_o)
  else $error("ready, take, result or busy high in reset");

  // masks are taken only when offered, and only for a job
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mdu_rng_take_o |-> rng_mdu_valid_i && mdu_busy_o && !stop)
  else $error("masks taken without valid bits or outside a job");

  // one job at a time, and none accepted during an abort
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |-> !mdu_busy_o && !stop)
  else $error("request accepted while busy or stopped");

  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |-> ks_mdu_req_blocks_m1_i[0])
  else $error("job with other than 2 or 4 blocks");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept && ks_mdu_req_op_i == MDU_OP_ACTIVATE |-> ks_mdu_req_blocks_m1_i == 2'd1)
  else $error("activation with other than 2 blocks");

  // an abort ends the job at once
  assert property (@(posedge clk_i) disable iff (!rst_ni) stop |=> !mdu_busy_o)
  else $error("busy after an abort");

  assert property (@(posedge clk_i) disable iff (!rst_ni) job_aborted_q |-> !result)
  else $error("result after an abort");

  // results only at the end of an open job, one per job, on the port of its op
  assert property (@(posedge clk_i) disable iff (!rst_ni) result |-> job_open_q && !mdu_busy_o
      && $past(
      mdu_busy_o
  ))
  else $error("result outside the end of a job");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      result |-> !(mdu_pkc_key_valid_o && mdu_ks_work_valid_o))
  else $error("both results at once");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mdu_pkc_key_valid_o |-> job_op_q == MDU_OP_DERIVE)
  else $error("session key for an activation");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mdu_ks_work_valid_o |-> job_op_q == MDU_OP_ACTIVATE)
  else $error("working key for a derivation");

  assert property (@(posedge clk_i) disable iff (!rst_ni) mdu_busy_o |-> job_open_q)
  else $error("busy without an open job");

endmodule

bind cie_mdu cie_mdu_checker u_mdu_checker (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .ks_mdu_req_valid_i    (ks_mdu_req_valid_i),
    .mdu_ks_req_ready_o    (mdu_ks_req_ready_o),
    .ks_mdu_req_op_i       (ks_mdu_req_i.op),
    .ks_mdu_req_blocks_m1_i(ks_mdu_req_i.blocks_m1),
    .mdu_pkc_key_valid_o   (mdu_pkc_key_valid_o),
    .mdu_ks_work_valid_o   (mdu_ks_work_valid_o),
    .rng_mdu_valid_i       (rng_mdu_valid_i),
    .mdu_rng_take_o        (mdu_rng_take_o),
    .ks_mdu_abort_i        (ks_mdu_abort_i),
    .rng_mdu_alarm_i       (rng_mdu_alarm_i),
    .mdu_busy_o            (mdu_busy_o)
);
