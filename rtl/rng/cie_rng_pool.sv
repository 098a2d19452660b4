// Seed pool

module cie_rng_pool
  import cie_rng_pkg::*;
#(
    parameter int unsigned INSTANCES = cie_pkg::DRBG_INSTANCES
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          health_pool_valid_i,
    input  logic                          health_pool_bit_i,
    input  logic                          health_pool_flush_i,
    input  logic      [MIN_ENTROPY_W-1:0] regs_rng_min_entropy_i,
    input  logic                          drbg_pool_take_i,
    output logic                          pool_drbg_ready_o,
    output rng_seed_t [    INSTANCES-1:0] pool_drbg_seed_o
);

  localparam int unsigned SLOT_W = (INSTANCES > 1) ? $clog2(INSTANCES) : 1;

  logic absorb;
  logic feedback;
  logic [SEED_W-1:0] crc_q;
  logic [SEED_W-1:0] crc_d;
  logic [CREDIT_W-1:0] credit_q;
  logic [CREDIT_W-1:0] credit_sum;
  logic seed_done;
  logic [SLOT_W-1:0] slot_q;
  logic last_slot;
  logic full_q;
  rng_seed_t [INSTANCES-1:0] seed_q;

  // Condition by folding every healthy sample into a 160-bit CRC with the
  // polynomial x^160 + x^159 + x^142 + x^141 + 1. The map is linear and keeps
  // up to 160 bits of the entropy it absorbs, and each seed takes the register
  // once 256 bits have been credited, so the Trivium key and IV are full entropy.
  assign absorb = health_pool_valid_i && !full_q && !health_pool_flush_i;
  assign feedback = crc_q[SEED_W-1] ^ health_pool_bit_i;
  assign crc_d = {crc_q[SEED_W-2:0], 1'b0} ^ (feedback ? POOL_POLY : '0);

  // credit H bits per sample and close a seed at 256 bits
  assign credit_sum = credit_q + CREDIT_W'(regs_rng_min_entropy_i);
  assign seed_done = absorb && (credit_sum >= CREDIT_W'(SEED_CREDIT));
  assign last_slot = (slot_q == SLOT_W'(INSTANCES - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_q <= '0;
      credit_q <= '0;
      slot_q <= '0;
      full_q <= 1'b0;
    end else if (health_pool_flush_i) begin
      crc_q <= '0;
      credit_q <= '0;
      slot_q <= '0;
      full_q <= 1'b0;
    end else if (drbg_pool_take_i) begin
      slot_q <= '0;
      full_q <= 1'b0;
    end else if (absorb) begin
      crc_q <= crc_d;
      credit_q <= seed_done ? '0 : credit_sum;
      if (seed_done) begin
        slot_q <= last_slot ? '0 : slot_q + 1'b1;
        full_q <= last_slot;
      end
    end
  end

  // capture a finished seed into its instance slot
  for (genvar i = 0; i < INSTANCES; i++) begin : g_slot
    always_ff @(posedge clk_i) begin
      if (seed_done && slot_q == SLOT_W'(i)) begin
        seed_q[i] <= crc_d;
      end
    end
  end

  assign pool_drbg_ready_o = full_q;
  assign pool_drbg_seed_o  = seed_q;

endmodule
