// Randomness unit

module cie_rng
  import cie_rng_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              trng_ime_bit_i,
    input  logic        [      DIVIDER_W-1:0] regs_rng_divider_i,
    input  logic        [  MIN_ENTROPY_W-1:0] regs_rng_min_entropy_i,
    input  logic        [    RCT_COUNT_W-1:0] regs_rng_rct_cutoff_i,
    input  logic        [    APT_COUNT_W-1:0] regs_rng_apt_cutoff_i,
    input  logic        [       RESEED_W-1:0] regs_rng_reseed_interval_i,
    input  logic                              regs_rng_alarm_clear_i,
    output rng_status_t                       rng_regs_status_o,
    output logic                              rng_regs_alarm_event_o,
    output logic        [cie_pkg::RAND_W-1:0] rng_mdu_bits_o,
    output logic                              rng_mdu_valid_o,
    input  logic                              mdu_rng_take_i,
    output logic        [cie_pkg::RAND_W-1:0] rng_kst_bits_o,
    output logic                              rng_kst_valid_o,
    // Only the checker reads the key store take, because a word that is not
    // taken is dropped anyway.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                              kst_rng_take_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                              mde_rng_epoch_req_i,
    output logic                              rng_mde_epoch_valid_o,
    output logic        [               95:0] rng_mde_epoch_o
);

  localparam int unsigned INSTANCES = cie_pkg::DRBG_INSTANCES;
  localparam int unsigned EPOCH_W = 96;
  localparam int unsigned EPOCH_WORDS = (EPOCH_W + cie_pkg::RAND_W - 1) / cie_pkg::RAND_W;
  localparam int unsigned EPOCH_COUNT_W = $clog2(EPOCH_WORDS + 1);

  logic health_pool_valid;
  logic health_pool_bit;
  logic health_drbg_halt;
  logic health_alarm;
  logic health_rct_fail;
  logic health_apt_fail;
  logic health_startup_busy;
  logic pool_drbg_ready;
  rng_seed_t [INSTANCES-1:0] pool_drbg_seed;
  logic drbg_pool_take;
  logic drbg_seeded;
  logic drbg_startup_done;
  logic drbg_valid;
  logic [cie_pkg::RAND_W-1:0] drbg_bits;
  logic epoch_take;
  logic epoch_done_q;
  logic [EPOCH_COUNT_W-1:0] epoch_words_q;
  logic [EPOCH_W-1:0] epoch_q;

  // sampling and health tests
  cie_rng_health u_health (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .trng_ime_bit_i(trng_ime_bit_i),
      .regs_rng_divider_i(regs_rng_divider_i),
      .regs_rng_rct_cutoff_i(regs_rng_rct_cutoff_i),
      .regs_rng_apt_cutoff_i(regs_rng_apt_cutoff_i),
      .regs_rng_alarm_clear_i(regs_rng_alarm_clear_i),
      .health_pool_valid_o(health_pool_valid),
      .health_pool_bit_o(health_pool_bit),
      .health_drbg_halt_o(health_drbg_halt),
      .health_regs_alarm_o(health_alarm),
      .health_regs_rct_fail_o(health_rct_fail),
      .health_regs_apt_fail_o(health_apt_fail),
      .health_regs_startup_busy_o(health_startup_busy),
      .health_regs_alarm_event_o(rng_regs_alarm_event_o)
  );

  // seed pool, emptied by an alarm
  cie_rng_pool #(
      .INSTANCES(INSTANCES)
  ) u_pool (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .health_pool_valid_i(health_pool_valid),
      .health_pool_bit_i(health_pool_bit),
      .health_pool_flush_i(health_drbg_halt),
      .regs_rng_min_entropy_i(regs_rng_min_entropy_i),
      .drbg_pool_take_i(drbg_pool_take),
      .pool_drbg_ready_o(pool_drbg_ready),
      .pool_drbg_seed_o(pool_drbg_seed)
  );

  // DRBG
  cie_rng_drbg #(
      .INSTANCES(INSTANCES),
      .BITS_W(cie_pkg::RAND_W)
  ) u_drbg (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .health_drbg_halt_i(health_drbg_halt),
      .pool_drbg_ready_i(pool_drbg_ready),
      .pool_drbg_seed_i(pool_drbg_seed),
      .regs_rng_reseed_interval_i(regs_rng_reseed_interval_i),
      .drbg_pool_take_o(drbg_pool_take),
      .drbg_regs_seeded_o(drbg_seeded),
      .drbg_regs_startup_done_o(drbg_startup_done),
      .drbg_rng_valid_o(drbg_valid),
      .drbg_rng_bits_o(drbg_bits)
  );

  // The masked unit has first claim on every word. The key store valid
  // depends on mdu_rng_take_i in the same cycle, so that take must come from
  // a flop or shallow logic in the masked unit.
  assign rng_mdu_bits_o = drbg_bits;
  assign rng_mdu_valid_o = drbg_valid;
  assign rng_kst_bits_o = drbg_bits;
  assign rng_kst_valid_o = drbg_valid && !mdu_rng_take_i && !epoch_take;

  // The tree epoch takes whole words after the masked unit and ahead of the
  // key store, so that no bit of it is used anywhere else.
  assign epoch_take = mde_rng_epoch_req_i && drbg_valid && !mdu_rng_take_i && !epoch_done_q
      && epoch_words_q != EPOCH_COUNT_W'(EPOCH_WORDS);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_done_q  <= 1'b0;
      epoch_words_q <= '0;
    end else if (epoch_done_q) begin
      epoch_done_q  <= 1'b0;
      epoch_words_q <= '0;
    end else if (epoch_take) begin
      epoch_words_q <= epoch_words_q + 1'b1;
      epoch_done_q  <= epoch_words_q == EPOCH_COUNT_W'(EPOCH_WORDS - 1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (epoch_take) begin
      epoch_q <= EPOCH_W'({epoch_q, drbg_bits});
    end
  end

  assign rng_mde_epoch_valid_o = epoch_done_q;
  assign rng_mde_epoch_o = epoch_q;

  assign rng_regs_status_o = '{
          alarm: health_alarm,
          rct_fail: health_rct_fail,
          apt_fail: health_apt_fail,
          startup_busy: health_startup_busy,
          startup_done: drbg_startup_done,
          seeded: drbg_seeded
      };

endmodule
