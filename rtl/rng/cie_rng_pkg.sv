// Randomness unit types

package cie_rng_pkg;

  // Trivium sizes
  localparam int unsigned TRIVIUM_KEY_W = 80;
  localparam int unsigned TRIVIUM_IV_W = 80;
  localparam int unsigned TRIVIUM_A_W = 93;
  localparam int unsigned TRIVIUM_B_W = 84;
  localparam int unsigned TRIVIUM_C_W = 111;
  localparam int unsigned TRIVIUM_WORD_W = 64;
  localparam int unsigned TRIVIUM_WARMUP_ROUNDS = 1152;
  localparam int unsigned TRIVIUM_WARMUP_CYCLES = TRIVIUM_WARMUP_ROUNDS / TRIVIUM_WORD_W;
  localparam int unsigned TRIVIUM_WARMUP_W = $clog2(TRIVIUM_WARMUP_CYCLES + 1);

  // health tests
  localparam int unsigned RCT_COUNT_W = 16;
  localparam int unsigned APT_WINDOW = 1024;
  localparam int unsigned APT_INDEX_W = $clog2(APT_WINDOW);
  localparam int unsigned APT_COUNT_W = 11;
  localparam int unsigned DIVIDER_W = 8;
  localparam int unsigned MIN_ENTROPY_W = 8;

  // seed pool, credit counted in 1/16 bit
  localparam int unsigned SEED_W = TRIVIUM_KEY_W + TRIVIUM_IV_W;
  localparam int unsigned SEED_CREDIT = 256 * 16;
  localparam int unsigned CREDIT_W = $clog2(SEED_CREDIT) + 1;
  localparam logic [SEED_W-1:0] POOL_POLY = (SEED_W'(1) << 159) | (SEED_W'(1) << 142)
      | (SEED_W'(1) << 141) | SEED_W'(1);

  localparam int unsigned RESEED_W = 32;

  typedef struct packed {
    logic [TRIVIUM_KEY_W-1:0] key;
    logic [TRIVIUM_IV_W-1:0]  iv;
  } rng_seed_t;

  // Both startup_done and seeded clear on an alarm. seeded also drops while
  // the DRBG waits for a reseed, startup_done stays set then.
  typedef struct packed {
    logic alarm;
    logic rct_fail;
    logic apt_fail;
    logic startup_busy;
    logic startup_done;
    logic seeded;
  } rng_status_t;

  typedef enum logic {
    DRBG_EMPTY = 1'b0,
    DRBG_KEYED = 1'b1
  } drbg_state_e;

endpackage
