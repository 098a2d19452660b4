// Trivium keystream generator

module cie_rng_trivium
  import cie_rng_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           drbg_trivium_load_i,
    input  rng_seed_t                      drbg_trivium_seed_i,
    input  logic                           drbg_trivium_step_i,
    output logic                           trivium_drbg_ready_o,
    output logic      [TRIVIUM_WORD_W-1:0] trivium_drbg_keystream_o
);

  // Register a holds s1 to s93 of the specification in bits 0 to 92, b holds
  // s94 to s177 and c holds s178 to s288. Key bit i is K(i+1), IV bit i is IV(i+1).
  logic [TRIVIUM_A_W-1:0] state_a_q;
  logic [TRIVIUM_B_W-1:0] state_b_q;
  logic [TRIVIUM_C_W-1:0] state_c_q;
  logic [TRIVIUM_A_W-1:0] step_a;
  logic [TRIVIUM_B_W-1:0] step_b;
  logic [TRIVIUM_C_W-1:0] step_c;
  logic [TRIVIUM_WORD_W-1:0] keystream;
  logic [TRIVIUM_WARMUP_W-1:0] warmup_q;
  logic t1;
  logic t2;
  logic t3;

  // Unroll 64 rounds. No tap lies below s66, so a new bit is never read
  // within the same cycle and every output bit is a few gates deep.
  always_comb begin
    step_a = state_a_q;
    step_b = state_b_q;
    step_c = state_c_q;
    keystream = '0;
    t1 = 1'b0;
    t2 = 1'b0;
    t3 = 1'b0;
    for (int unsigned round = 0; round < TRIVIUM_WORD_W; round++) begin
      t1 = step_a[65] ^ step_a[92];
      t2 = step_b[68] ^ step_b[83];
      t3 = step_c[65] ^ step_c[110];
      keystream[round] = t1 ^ t2 ^ t3;
      t1 = t1 ^ (step_a[90] & step_a[91]) ^ step_b[77];
      t2 = t2 ^ (step_b[81] & step_b[82]) ^ step_c[86];
      t3 = t3 ^ (step_c[108] & step_c[109]) ^ step_a[68];
      step_a = {step_a[TRIVIUM_A_W-2:0], t3};
      step_b = {step_b[TRIVIUM_B_W-2:0], t1};
      step_c = {step_c[TRIVIUM_C_W-2:0], t2};
    end
  end

  // load key and IV, or advance 64 rounds
  always_ff @(posedge clk_i) begin
    if (drbg_trivium_load_i) begin
      state_a_q <= {(TRIVIUM_A_W - TRIVIUM_KEY_W)'(0), drbg_trivium_seed_i.key};
      state_b_q <= {(TRIVIUM_B_W - TRIVIUM_IV_W)'(0), drbg_trivium_seed_i.iv};
      state_c_q <= {3'b111, (TRIVIUM_C_W - 3)'(0)};
    end else if (drbg_trivium_step_i) begin
      state_a_q <= step_a;
      state_b_q <= step_b;
      state_c_q <= step_c;
    end
  end

  // count the 1152 warm-up rounds
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      warmup_q <= TRIVIUM_WARMUP_W'(TRIVIUM_WARMUP_CYCLES);
    end else if (drbg_trivium_load_i) begin
      warmup_q <= TRIVIUM_WARMUP_W'(TRIVIUM_WARMUP_CYCLES);
    end else if (drbg_trivium_step_i && warmup_q != '0) begin
      warmup_q <= warmup_q - 1'b1;
    end
  end

  assign trivium_drbg_ready_o = (warmup_q == '0);
  assign trivium_drbg_keystream_o = keystream;

endmodule
