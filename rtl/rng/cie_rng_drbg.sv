// Trivium DRBG with reseed control

module cie_rng_drbg
  import cie_rng_pkg::*;
#(
    parameter int unsigned INSTANCES = cie_pkg::DRBG_INSTANCES,
    parameter int unsigned BITS_W = TRIVIUM_WORD_W * INSTANCES
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      health_drbg_halt_i,
    input  logic                      pool_drbg_ready_i,
    input  rng_seed_t [INSTANCES-1:0] pool_drbg_seed_i,
    input  logic      [ RESEED_W-1:0] regs_rng_reseed_interval_i,
    output logic                      drbg_pool_take_o,
    output logic                      drbg_regs_seeded_o,
    output logic                      drbg_regs_startup_done_o,
    output logic                      drbg_rng_valid_o,
    output logic      [   BITS_W-1:0] drbg_rng_bits_o
);

  drbg_state_e state_q;
  drbg_state_e state_d;
  logic [RESEED_W-1:0] remaining_q;
  logic exhausted;
  logic load;
  logic produce;
  logic step;
  logic [INSTANCES-1:0] ready;
  logic [INSTANCES-1:0][TRIVIUM_WORD_W-1:0] keystream;
  logic startup_done_q;
  logic valid_q;
  logic [BITS_W-1:0] bits_q;

  // load a seed when empty or when the interval is used up
  assign exhausted = (remaining_q == '0);

  always_comb begin
    state_d = state_q;
    load = 1'b0;
    if (health_drbg_halt_i) begin
      state_d = DRBG_EMPTY;
    end else begin
      unique case (state_q)
        DRBG_EMPTY: begin
          if (pool_drbg_ready_i) begin
            load = 1'b1;
            state_d = DRBG_KEYED;
          end
        end
        DRBG_KEYED: begin
          if (exhausted) begin
            load = pool_drbg_ready_i;
            state_d = pool_drbg_ready_i ? DRBG_KEYED : DRBG_EMPTY;
          end
        end
        default: state_d = DRBG_EMPTY;
      endcase
    end
  end

  // step through the warm-up, then once per output word
  assign produce = !health_drbg_halt_i && state_q == DRBG_KEYED && !exhausted && (&ready);
  assign step = !health_drbg_halt_i && state_q == DRBG_KEYED && (!(&ready) || produce);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= DRBG_EMPTY;
      remaining_q <= '0;
      startup_done_q <= 1'b0;
      valid_q <= 1'b0;
    end else begin
      state_q <= state_d;
      valid_q <= produce;
      if (load) begin
        remaining_q <= regs_rng_reseed_interval_i;
      end else if (produce) begin
        remaining_q <= remaining_q - 1'b1;
      end
      if (health_drbg_halt_i) begin
        startup_done_q <= 1'b0;
      end else if (load) begin
        startup_done_q <= 1'b1;
      end
    end
  end

  // Trivium instances
  for (genvar i = 0; i < INSTANCES; i++) begin : g_trivium
    cie_rng_trivium u_trivium (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .drbg_trivium_load_i(load),
        .drbg_trivium_seed_i(pool_drbg_seed_i[i]),
        .drbg_trivium_step_i(step),
        .trivium_drbg_ready_o(ready[i]),
        .trivium_drbg_keystream_o(keystream[i])
    );
  end

  // register one word per instance
  always_ff @(posedge clk_i) begin
    if (produce) begin
      bits_q <= keystream;
    end
  end

  assign drbg_pool_take_o = load;
  assign drbg_regs_seeded_o = (state_q == DRBG_KEYED);
  assign drbg_regs_startup_done_o = startup_done_q;
  assign drbg_rng_valid_o = valid_q;
  assign drbg_rng_bits_o = bits_q;

endmodule
