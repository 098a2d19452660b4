// Entropy sampling and health tests

module cie_rng_health
  import cie_rng_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   trng_ime_bit_i,
    input  logic [  DIVIDER_W-1:0] regs_rng_divider_i,
    input  logic [RCT_COUNT_W-1:0] regs_rng_rct_cutoff_i,
    input  logic [APT_COUNT_W-1:0] regs_rng_apt_cutoff_i,
    input  logic                   regs_rng_alarm_clear_i,
    output logic                   health_pool_valid_o,
    output logic                   health_pool_bit_o,
    output logic                   health_drbg_halt_o,
    output logic                   health_regs_alarm_o,
    output logic                   health_regs_rct_fail_o,
    output logic                   health_regs_apt_fail_o,
    output logic                   health_regs_startup_busy_o,
    output logic                   health_regs_alarm_event_o
);

  logic entropy_bit_sync;

  logic [DIVIDER_W-1:0] divider_count_q;
  logic [DIVIDER_W-1:0] divider_count_d;
  logic sample_strobe;
  logic sample_valid_q;
  logic sample_bit_q;
  logic sample_active;

  logic rct_last_q;
  logic [RCT_COUNT_W-1:0] rct_count_q;
  logic [RCT_COUNT_W-1:0] rct_count_d;
  logic rct_fail;

  logic apt_reference_q;
  logic apt_reference_d;
  logic [APT_INDEX_W-1:0] apt_index_q;
  logic [APT_COUNT_W-1:0] apt_count_q;
  logic [APT_COUNT_W-1:0] apt_count_d;
  logic apt_fail;

  logic test_fail;
  logic alarm_clear;
  logic startup_q;
  logic startup_pass;
  logic alarm_q;
  logic rct_fail_q;
  logic apt_fail_q;
  logic alarm_event_q;

  // synchronize the raw bit
  cie_sync #(
      .STAGES(2),
      .RESET_VALUE(1'b0)
  ) u_entropy_sync (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .async_i(trng_ime_bit_i),
      .sync_o (entropy_bit_sync)
  );

  // sample once every divider cycles, a divider of zero acts as one
  assign sample_strobe   = ({1'b0, divider_count_q} + 1'b1) >= {1'b0, regs_rng_divider_i};
  assign divider_count_d = sample_strobe ? '0 : divider_count_q + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      divider_count_q <= '0;
      sample_valid_q <= 1'b0;
      sample_bit_q <= 1'b0;
    end else begin
      divider_count_q <= divider_count_d;
      sample_valid_q  <= sample_strobe;
      if (sample_strobe) begin
        sample_bit_q <= entropy_bit_sync;
      end
    end
  end

  // Tests stop while the alarm is set and restart from an empty state on a clear.
  assign sample_active = sample_valid_q && !alarm_q;
  assign alarm_clear   = alarm_q && regs_rng_alarm_clear_i;

  // repetition count test, NIST SP 800-90B section 4.4.1
  always_comb begin
    if (rct_count_q == '0 || sample_bit_q != rct_last_q) begin
      rct_count_d = RCT_COUNT_W'(1);
    end else if (rct_count_q == '1) begin
      rct_count_d = rct_count_q;
    end else begin
      rct_count_d = rct_count_q + 1'b1;
    end
  end

  assign rct_fail = sample_active && (rct_count_d >= regs_rng_rct_cutoff_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rct_last_q  <= 1'b0;
      rct_count_q <= '0;
    end else if (alarm_clear) begin
      rct_count_q <= '0;
    end else if (sample_active) begin
      rct_last_q  <= sample_bit_q;
      rct_count_q <= rct_count_d;
    end
  end

  // adaptive proportion test, NIST SP 800-90B section 4.4.2
  always_comb begin
    if (apt_index_q == '0) begin
      apt_reference_d = sample_bit_q;
      apt_count_d = APT_COUNT_W'(1);
    end else begin
      apt_reference_d = apt_reference_q;
      apt_count_d = apt_count_q + APT_COUNT_W'(sample_bit_q == apt_reference_q);
    end
  end

  assign apt_fail = sample_active && (apt_count_d >= regs_rng_apt_cutoff_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apt_reference_q <= 1'b0;
      apt_index_q <= '0;
      apt_count_q <= '0;
    end else if (alarm_clear) begin
      apt_index_q <= '0;
      apt_count_q <= '0;
    end else if (sample_active) begin
      apt_reference_q <= apt_reference_d;
      apt_index_q <= apt_index_q + 1'b1;
      apt_count_q <= apt_count_d;
    end
  end

  // end the startup test with the last sample of its first window
  assign test_fail = rct_fail || apt_fail;
  assign startup_pass = startup_q && sample_active && !test_fail && (apt_index_q == '1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      startup_q <= 1'b1;
    end else if (alarm_clear) begin
      startup_q <= 1'b1;
    end else if (startup_pass) begin
      startup_q <= 1'b0;
    end
  end

  // hold the alarm and its cause until cleared
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alarm_q <= 1'b0;
      rct_fail_q <= 1'b0;
      apt_fail_q <= 1'b0;
    end else if (alarm_clear) begin
      alarm_q <= 1'b0;
      rct_fail_q <= 1'b0;
      apt_fail_q <= 1'b0;
    end else if (test_fail) begin
      alarm_q <= 1'b1;
      rct_fail_q <= rct_fail;
      apt_fail_q <= apt_fail;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alarm_event_q <= 1'b0;
    end else begin
      alarm_event_q <= test_fail;
    end
  end

  // pass healthy samples after startup to the pool
  assign health_pool_valid_o = sample_active && !startup_q && !test_fail;
  assign health_pool_bit_o = sample_bit_q;

  // The failing sample halts the DRBG in its own cycle, so no output is given
  // in the first alarm cycle.
  assign health_drbg_halt_o = alarm_q || test_fail;

  assign health_regs_alarm_o = alarm_q;
  assign health_regs_rct_fail_o = rct_fail_q;
  assign health_regs_apt_fail_o = apt_fail_q;
  assign health_regs_startup_busy_o = startup_q && !alarm_q;
  assign health_regs_alarm_event_o = alarm_event_q;

endmodule
