// Leakage trace harness

module cie_leak_tb
  import cie_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // derivation job from the trace driver
    input  logic                 driver_mdu_req_valid_i,
    output logic                 mdu_driver_req_ready_o,
    input  block_t  [       1:0] driver_mdu_blocks_i,
    input  key256_t [SHARES-1:0] driver_mdu_key_shares_i,

    // results
    output logic mdu_driver_key_valid_o,
    output block_t [1:0] mdu_driver_key_o,
    output logic mdu_driver_work_valid_o,
    output logic mdu_driver_busy_o,

    // mask source
    input  logic                   driver_drbg_seed_valid_i,
    input  cie_rng_pkg::rng_seed_t driver_drbg_seed_i,
    input  logic                   driver_mdu_masks_zero_i,
    output logic                   drbg_driver_seeded_o,
    output logic                   drbg_driver_valid_o
);

  localparam int unsigned INSTANCES = DRBG_INSTANCES;
  localparam logic [MDU_TAG_W-1:0] TRACE_TAG = MDU_TAG_W'(16'h1ea7);

  // Hold the reseed interval at its largest value so that the DRBG never
  // pauses for a reseed, which would stall a job and misalign its trace.
  localparam logic [cie_rng_pkg::RESEED_W-1:0] RESEED_NEVER = '1;

  cie_rng_pkg::rng_seed_t [INSTANCES-1:0] driver_drbg_seed;
  logic drbg_mdu_valid;
  logic [RAND_W-1:0] drbg_mdu_bits;
  logic [RAND_W-1:0] tb_mdu_bits;

  // outputs the trace driver does not watch
  /* verilator lint_off UNUSEDSIGNAL */
  logic drbg_driver_take;
  logic mdu_drbg_take;
  mdu_session_t mdu_driver_key;
  key256_t [SHARES-1:0] mdu_driver_work_shares;
  logic [MDU_TAG_W-1:0] mdu_driver_work_tag;
  logic drbg_driver_startup_done;
  /* verilator lint_on UNUSEDSIGNAL */
  mdu_req_t driver_mdu_req;

  // two-block session key derivation of the driven public blocks
  always_comb begin
    driver_mdu_req = '0;
    driver_mdu_req.op = MDU_OP_DERIVE;
    driver_mdu_req.blocks_m1 = 2'd1;
    driver_mdu_req.block[0] = driver_mdu_blocks_i[0];
    driver_mdu_req.block[1] = driver_mdu_blocks_i[1];
    driver_mdu_req.tag = TRACE_TAG;
  end

  // give each instance its own seed
  always_comb begin
    for (int unsigned instance_index = 0; instance_index < INSTANCES; instance_index++) begin
      driver_drbg_seed[instance_index] = driver_drbg_seed_i;
      driver_drbg_seed[instance_index].iv ^= cie_rng_pkg::TRIVIUM_IV_W'(instance_index + 1);
    end
  end

  cie_rng_drbg #(
      .INSTANCES(INSTANCES),
      .BITS_W   (RAND_W)
  ) u_drbg (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .health_drbg_halt_i        (1'b0),
      .pool_drbg_ready_i         (driver_drbg_seed_valid_i),
      .pool_drbg_seed_i          (driver_drbg_seed),
      .regs_rng_reseed_interval_i(RESEED_NEVER),
      .drbg_pool_take_o          (drbg_driver_take),
      .drbg_regs_seeded_o        (drbg_driver_seeded_o),
      .drbg_regs_startup_done_o  (drbg_driver_startup_done),
      .drbg_rng_valid_o          (drbg_mdu_valid),
      .drbg_rng_bits_o           (drbg_mdu_bits)
  );

  assign mdu_driver_key_o = mdu_driver_key.key[1:0];

  // zero every mask for the control run
  assign tb_mdu_bits = driver_mdu_masks_zero_i ? '0 : drbg_mdu_bits;
  assign drbg_driver_valid_o = drbg_mdu_valid;

  cie_mdu u_mdu (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .ks_mdu_req_valid_i  (driver_mdu_req_valid_i),
      .mdu_ks_req_ready_o  (mdu_driver_req_ready_o),
      .ks_mdu_req_i        (driver_mdu_req),
      .ks_mdu_key_shares_i (driver_mdu_key_shares_i),
      .mdu_pkc_key_valid_o (mdu_driver_key_valid_o),
      .mdu_pkc_key_o       (mdu_driver_key),
      .mdu_ks_work_valid_o (mdu_driver_work_valid_o),
      .mdu_ks_work_shares_o(mdu_driver_work_shares),
      .mdu_ks_work_tag_o   (mdu_driver_work_tag),
      .rng_mdu_bits_i      (tb_mdu_bits),
      .rng_mdu_valid_i     (drbg_mdu_valid),
      .mdu_rng_take_o      (mdu_drbg_take),
      .ks_mdu_abort_i      (1'b0),
      .rng_mdu_alarm_i     (1'b0),
      .mdu_busy_o          (mdu_driver_busy_o)
  );

endmodule
