// Randomness unit checker

module cie_rng_checker
  import cie_rng_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic        regs_rng_alarm_clear_i,
    input rng_status_t rng_regs_status_o,
    input logic        rng_regs_alarm_event_o,
    input logic        rng_mdu_valid_o,
    input logic        mdu_rng_take_i,
    input logic        rng_kst_valid_o,
    input logic        kst_rng_take_i
);

  // Simulation starts flops at random values and an asynchronous reset held from
  // time zero takes effect only at the first edge, so reset checks start one edge in.
  bit reset_held_q = 1'b0;

  always @(posedge clk_i) begin
    reset_held_q <= !rst_ni;
  end

  // Check the outputs in reset by sampling rst_ni as data. SYNCASYNCNET is
  // waived for these lines because the checker has no flops of its own.
  /* verilator lint_off SYNCASYNCNET */
  assert property (@(posedge clk_i) !rst_ni && reset_held_q |-> !rng_mdu_valid_o && !rng_kst_valid_o
      && !rng_regs_alarm_event_o)
  else $error("valid or alarm event high in reset");
  /* verilator lint_on SYNCASYNCNET */

  // no output during an alarm or before seeding
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rng_regs_status_o.alarm |-> !rng_mdu_valid_o && !rng_kst_valid_o)
  else $error("random bits offered during an alarm");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rng_mdu_valid_o || rng_kst_valid_o |-> rng_regs_status_o.seeded
      && rng_regs_status_o.startup_done)
  else $error("random bits offered before seeding");

  // takes only with valid, one consumer per word
  assert property (@(posedge clk_i) disable iff (!rst_ni) mdu_rng_take_i |-> rng_mdu_valid_o)
  else $error("masked unit takes without valid");

  assert property (@(posedge clk_i) disable iff (!rst_ni) kst_rng_take_i |-> rng_kst_valid_o)
  else $error("key store takes without valid");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(rng_kst_valid_o && mdu_rng_take_i))
  else $error("one word offered to both consumers");

  assert property (@(posedge clk_i) disable iff (!rst_ni) rng_kst_valid_o |-> rng_mdu_valid_o)
  else $error("key store valid without a word");

  // sticky alarm and its event
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rng_regs_alarm_event_o |-> rng_regs_status_o.alarm && !$past(
      rng_regs_status_o.alarm
  ))
  else $error("alarm event without a rising alarm");

  assert property (@(posedge clk_i) disable iff (!rst_ni) rng_regs_status_o.alarm && !$past(
      rng_regs_status_o.alarm
  ) |-> rng_regs_alarm_event_o)
  else $error("alarm rose without an event");

  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rng_regs_status_o.alarm
  ) && !$past(
      regs_rng_alarm_clear_i
  ) |-> rng_regs_status_o.alarm)
  else $error("alarm dropped without a clear");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rng_regs_status_o.alarm |-> rng_regs_status_o.rct_fail || rng_regs_status_o.apt_fail)
  else $error("alarm without a failed test");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rng_regs_status_o.alarm |-> !rng_regs_status_o.seeded && !rng_regs_status_o.startup_done
      && !rng_regs_status_o.startup_busy)
  else $error("seeded or starting up during an alarm");

endmodule

bind cie_rng cie_rng_checker u_rng_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .regs_rng_alarm_clear_i(regs_rng_alarm_clear_i),
    .rng_regs_status_o(rng_regs_status_o),
    .rng_regs_alarm_event_o(rng_regs_alarm_event_o),
    .rng_mdu_valid_o(rng_mdu_valid_o),
    .mdu_rng_take_i(mdu_rng_take_i),
    .rng_kst_valid_o(rng_kst_valid_o),
    .kst_rng_take_i(kst_rng_take_i)
);
