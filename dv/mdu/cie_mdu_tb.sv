// Masked derivation unit testbench

module cie_mdu_tb;
  import cie_pkg::*;

  localparam int unsigned RANDOM_JOBS = 12;
  localparam int unsigned ABORT_JOBS = 8;
  localparam int unsigned RESULT_TIMEOUT = 20000;
  localparam int unsigned SBOX_RAND_W = cie_mdu_pkg::SBOX_RAND_W;

  // FIPS 197, Appendix C.3, AES-256
  localparam key256_t FIPS_KEY =
      256'h000102030405060708090a0b0c0d0e0f_101112131415161718191a1b1c1d1e1f;
  localparam block_t FIPS_PLAIN = 128'h00112233445566778899aabbccddeeff;
  localparam block_t FIPS_CIPHER = 128'h8ea2b7ca516745bfeafc49904b496089;

  typedef enum int {
    SHARES_RANDOM,
    SHARES_ZERO_LAST
  } share_mode_e;

  typedef enum int {
    MASKS_FULL,
    MASKS_WITHHELD
  } mask_mode_e;

  typedef struct {
    mdu_op_e op;
    logic [1:0] blocks_m1;
    block_t [3:0] block;
    key256_t key;
    logic [MDU_TAG_W-1:0] tag;
  } job_t;

  import "DPI-C" function int cie_mdu_ref_encrypt(
    input  bit [255:0] key,
    input  bit [127:0] plain,
    output bit [127:0] cipher
  );

  logic clk;
  logic rst_n;

  logic ks_mdu_req_valid;
  logic mdu_ks_req_ready;
  mdu_req_t ks_mdu_req;
  key256_t [SHARES-1:0] ks_mdu_key_shares;
  logic mdu_pkc_key_valid;
  mdu_session_t mdu_pkc_key;
  logic mdu_ks_work_valid;
  key256_t [SHARES-1:0] mdu_ks_work_shares;
  logic [MDU_TAG_W-1:0] mdu_ks_work_tag;
  logic [RAND_W-1:0] rng_mdu_bits;
  logic rng_mdu_valid;
  logic mdu_rng_take;
  logic ks_mdu_abort;
  logic rng_mdu_alarm;
  logic mdu_busy;

  cie_mdu u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .ks_mdu_req_valid_i  (ks_mdu_req_valid),
      .mdu_ks_req_ready_o  (mdu_ks_req_ready),
      .ks_mdu_req_i        (ks_mdu_req),
      .ks_mdu_key_shares_i (ks_mdu_key_shares),
      .mdu_pkc_key_valid_o (mdu_pkc_key_valid),
      .mdu_pkc_key_o       (mdu_pkc_key),
      .mdu_ks_work_valid_o (mdu_ks_work_valid),
      .mdu_ks_work_shares_o(mdu_ks_work_shares),
      .mdu_ks_work_tag_o   (mdu_ks_work_tag),
      .rng_mdu_bits_i      (rng_mdu_bits),
      .rng_mdu_valid_i     (rng_mdu_valid),
      .mdu_rng_take_o      (mdu_rng_take),
      .ks_mdu_abort_i      (ks_mdu_abort),
      .rng_mdu_alarm_i     (rng_mdu_alarm),
      .mdu_busy_o          (mdu_busy)
  );

  longint unsigned cycle;
  int unsigned errors;
  int unsigned checks;
  int unsigned passed;
  int unsigned failed;

  // randomness source
  mask_mode_e mask_mode;
  int unsigned mask_percent;
  longint unsigned taken_words;
  longint unsigned busy_cycles;
  longint unsigned starved_cycles;
  longint unsigned waited_cycles;

  // monitor records
  int unsigned accept_count;
  longint unsigned accept_cycle;
  int unsigned result_count;
  longint unsigned result_cycle;
  bit result_derive;
  mdu_session_t result_session;
  key256_t [SHARES-1:0] result_shares;
  logic [MDU_TAG_W-1:0] result_tag;

  key256_t [SHARES-1:0] loaded_shares;

  // measured job lengths at full rate, by blocks_m1
  longint unsigned full_rate_cycles[4];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // run control
  localparam string UNIT_NAME = "mdu";
  localparam int unsigned ERROR_LIMIT = 200;
  localparam int unsigned ERRORS_SHOWN = 20;
  localparam longint unsigned CYCLE_LIMIT = 50_000_000;

  `include "cie_unit_run.svh"

  function automatic block_t random_block();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  function automatic key256_t random_key();
    return {random_block(), random_block()};
  endfunction

  function automatic block_t ref_encrypt(key256_t key, block_t plain);
    bit [127:0] cipher;
    if (cie_mdu_ref_encrypt(key, plain, cipher) != 0) begin
      fail("OpenSSL encryption failed");
    end
    return cipher;
  endfunction

  // Drive the masks for the coming edge, then sample the cycle once the
  // inputs have settled.
  always @(negedge clk) begin
    rng_mdu_valid = (mask_mode == MASKS_FULL) || ($urandom_range(99) < mask_percent);
    rng_mdu_bits  = '0;
    for (int unsigned word = 0; word < RAND_W / 32; word++) begin
      rng_mdu_bits[32*word+:32] = $urandom();
    end
    #1;
    monitor();
    cycle++;
  end

  task automatic monitor();
    if (!rst_n) begin
      if (mdu_ks_req_ready || mdu_rng_take || mdu_pkc_key_valid || mdu_ks_work_valid || mdu_busy)
      begin
        fail("ready, take, valid or busy high in reset");
      end
      return;
    end
    if (ks_mdu_req_valid && mdu_ks_req_ready) begin
      accept_count++;
      accept_cycle = cycle;
    end
    if (mdu_busy) begin
      busy_cycles++;
      if (!rng_mdu_valid) begin
        starved_cycles++;
      end
      if (rng_mdu_valid && !ks_mdu_abort && !rng_mdu_alarm && !mdu_rng_take) begin
        waited_cycles++;
      end
    end
    if (mdu_rng_take) begin
      taken_words++;
    end

    // results are zero outside their valid cycle
    if (!mdu_pkc_key_valid && mdu_pkc_key !== '0) begin
      fail("session key output not zero while invalid");
    end
    if (!mdu_ks_work_valid && (mdu_ks_work_shares !== '0 || mdu_ks_work_tag !== '0)) begin
      fail("working key shares not zero while invalid");
    end
    if (mdu_pkc_key_valid || mdu_ks_work_valid) begin
      result_count++;
      result_cycle = cycle;
      result_derive = mdu_pkc_key_valid;
      result_session = mdu_pkc_key;
      result_shares = mdu_ks_work_shares;
      result_tag = mdu_ks_work_tag;
      if (mdu_pkc_key_valid && mdu_ks_work_valid) begin
        fail("both results valid in one cycle");
      end
    end
  endtask

  function automatic key256_t [SHARES-1:0] share_key(key256_t key, share_mode_e mode);
    key256_t [SHARES-1:0] shares;
    key256_t last;
    last = key;
    for (int unsigned share = 0; share + 1 < SHARES; share++) begin
      shares[share] = random_key();
      last ^= shares[share];
    end
    shares[SHARES-1] = last;

    // a two-share load: the last share is zero and the others carry the key
    if (mode == SHARES_ZERO_LAST) begin
      shares[SHARES-1] = '0;
      shares[0] ^= last;
    end
    return shares;
  endfunction

  function automatic job_t random_job(mdu_op_e op, logic [1:0] blocks_m1);
    job_t job;
    job.op = op;
    job.blocks_m1 = blocks_m1;
    for (int unsigned block = 0; block < 4; block++) begin
      job.block[block] = random_block();
    end
    job.key = random_key();
    job.tag = MDU_TAG_W'($urandom());
    return job;
  endfunction

  // offer a job until it is taken
  task automatic start_job(job_t job, share_mode_e mode);
    int unsigned accepted;
    accepted = accept_count;
    @(negedge clk);
    ks_mdu_req_valid = 1'b1;
    ks_mdu_req = '{op: job.op, blocks_m1: job.blocks_m1, block: job.block, tag: job.tag};
    ks_mdu_key_shares = share_key(job.key, mode);
    loaded_shares = ks_mdu_key_shares;
    while (accept_count == accepted) begin
      @(negedge clk);
    end
    ks_mdu_req_valid = 1'b0;
    ks_mdu_req = 'x;
    ks_mdu_key_shares = 'x;
  endtask

  // wait for the result of the job just started and check it
  task automatic finish_job(job_t job, output longint unsigned length);
    int unsigned results;
    int unsigned waited;
    block_t expected;
    key256_t recombined;
    results = result_count;
    waited  = 0;
    length  = 0;
    while (result_count == results && waited < RESULT_TIMEOUT) begin
      @(negedge clk);
      #2;
      waited++;
    end
    if (result_count == results) begin
      fail($sformatf("no result for tag %0h", job.tag));
      return;
    end
    length = result_cycle - accept_cycle;
    if (result_count != results + 1) begin
      fail("more than one result for a job");
    end
    if (job.op == MDU_OP_DERIVE) begin
      if (!result_derive) begin
        fail("derivation answered on the working key port");
        return;
      end
      if (result_session.tag !== job.tag) begin
        fail($sformatf("tag %0h, expected %0h", result_session.tag, job.tag));
      end
      for (int unsigned block = 0; block < 4; block++) begin
        expected = (block <= job.blocks_m1) ? ref_encrypt(job.key, job.block[block]) : '0;
        if (result_session.key[block] !== expected) begin
          fail($sformatf(
               "block %0d: got %h, expected %h", block, result_session.key[block], expected));
        end
        checks++;
      end
    end else begin
      if (result_derive) begin
        fail("activation answered on the session key port");
        return;
      end
      if (result_tag !== job.tag) begin
        fail($sformatf("tag %0h, expected %0h", result_tag, job.tag));
      end
      recombined = '0;
      for (int unsigned share = 0; share < SHARES; share++) begin
        recombined ^= result_shares[share];
      end
      if (recombined !== {ref_encrypt(
              job.key, job.block[0]
          ), ref_encrypt(
              job.key, job.block[1]
          )}) begin
        fail($sformatf("working key %h is wrong", recombined));
      end
      for (int unsigned share = 0; share < SHARES; share++) begin
        if (result_shares[share] == recombined) begin
          fail($sformatf("working key share %0d equals the key", share));
        end
      end
      checks++;
    end
  endtask

  // Look inside once the refresh has run at full rate. Every key share must
  // differ from every loaded share, and the shares must still give the key.
  task automatic check_refresh(key256_t key);
    key256_t recombined;
    repeat (cie_mdu_pkg::REFRESH_STEPS) @(negedge clk);
    recombined = '0;
    for (int unsigned share = 0; share < SHARES; share++) begin
      recombined ^= u_dut.key_q[share];
      for (int unsigned loaded = 0; loaded < SHARES; loaded++) begin
        if (u_dut.key_q[share] == loaded_shares[loaded]) begin
          fail($sformatf("key share %0d not refreshed", share));
        end
      end
    end
    if (recombined != key) begin
      fail("refreshed key shares do not give the key");
    end
    checks++;
  endtask

  task automatic run_job(job_t job, share_mode_e mode, output longint unsigned length);
    start_job(job, mode);
    finish_job(job, length);
  endtask

  task automatic idle_inputs();
    ks_mdu_req_valid = 1'b0;
    ks_mdu_req = 'x;
    ks_mdu_key_shares = 'x;
    ks_mdu_abort = 1'b0;
    rng_mdu_alarm = 1'b0;
  endtask

  task automatic begin_test(string name, output int unsigned errors_before,
                            output int unsigned checks_before);
    $display("[mdu] test %s", name);
    errors_before = errors;
    checks_before = checks;
  endtask

  task automatic end_test(string name, int unsigned errors_before, int unsigned checks_before);
    repeat (4) @(negedge clk);
    if (mdu_busy) begin
      fail("unit still busy at the end of the test");
    end
    count_test(name, errors_before, checks_before);
  endtask

  task automatic reset_unit();
    rst_n = 1'b0;
    idle_inputs();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // FIPS 197 vector in block 0 of a derivation
  task automatic test_fips_vector();
    int unsigned errors_before, checks_before;
    job_t job;
    longint unsigned length;
    begin_test("fips197_c3", errors_before, checks_before);
    if (ref_encrypt(FIPS_KEY, FIPS_PLAIN) != FIPS_CIPHER) begin
      fail("OpenSSL disagrees with the FIPS 197 vector");
    end
    job = random_job(MDU_OP_DERIVE, 2'd1);
    job.key = FIPS_KEY;
    job.block[0] = FIPS_PLAIN;
    run_job(job, SHARES_RANDOM, length);
    end_test("fips197_c3", errors_before, checks_before);
  endtask

  // Random jobs at full mask rate. Every job of one size takes the same
  // time, and the unit takes masks in every busy cycle.
  task automatic test_random_jobs(string name, mdu_op_e op, logic [1:0] blocks_m1,
                                  share_mode_e mode);
    int unsigned errors_before, checks_before;
    longint unsigned length;
    longint unsigned taken_before, busy_before, waited_before;
    job_t job;
    begin_test(name, errors_before, checks_before);
    mask_mode = MASKS_FULL;
    taken_before = taken_words;
    busy_before = busy_cycles;
    waited_before = waited_cycles;
    for (int unsigned i = 0; i < RANDOM_JOBS; i++) begin
      job = random_job(op, blocks_m1);
      start_job(job, mode);
      check_refresh(job.key);
      finish_job(job, length);
      if (full_rate_cycles[blocks_m1] == 0) begin
        full_rate_cycles[blocks_m1] = length;
      end else if (length != full_rate_cycles[blocks_m1]) begin
        fail($sformatf("job took %0d cycles, earlier jobs %0d", length, full_rate_cycles[blocks_m1]
             ));
      end
    end
    if (waited_cycles != waited_before) begin
      fail($sformatf("unit left fresh masks untaken in %0d cycles", waited_cycles - waited_before));
    end
    checks++;
    $display(
        "[mdu]   %0d jobs of %0d blocks, %0d cycles each, masks taken in %0d of %0d busy cycles",
        RANDOM_JOBS, blocks_m1 + 1, full_rate_cycles[blocks_m1], taken_words - taken_before,
        busy_cycles - busy_before);
    end_test(name, errors_before, checks_before);
  endtask

  // The same key and inputs twice must give fresh working key shares.
  task automatic test_fresh_shares();
    int unsigned errors_before, checks_before;
    job_t job;
    longint unsigned length;
    key256_t [SHARES-1:0] first;
    begin_test("fresh_shares", errors_before, checks_before);
    job = random_job(MDU_OP_ACTIVATE, 2'd1);
    run_job(job, SHARES_ZERO_LAST, length);
    first = result_shares;
    run_job(job, SHARES_ZERO_LAST, length);
    for (int unsigned share = 0; share < SHARES; share++) begin
      if (result_shares[share] == first[share]) begin
        fail($sformatf("share %0d repeated across two activations", share));
      end
    end
    checks++;
    end_test("fresh_shares", errors_before, checks_before);
  endtask

  // Withhold masks at random. Each job must take exactly its full-rate
  // length plus the busy cycles without masks.
  task automatic test_withheld_masks();
    int unsigned errors_before, checks_before;
    longint unsigned length;
    longint unsigned starved_before;
    job_t job;
    begin_test("withheld_masks", errors_before, checks_before);
    mask_mode = MASKS_WITHHELD;
    for (int unsigned i = 0; i < RANDOM_JOBS; i++) begin
      mask_percent = (i % 3 == 0) ? 10 : 60;
      job = random_job(mdu_op_e'(i % 2), (i % 4 < 2) ? 2'd1 : 2'd3);
      if (job.op == MDU_OP_ACTIVATE) begin
        job.blocks_m1 = 2'd1;
      end
      starved_before = starved_cycles;
      run_job(job, SHARES_RANDOM, length);
      if (length != full_rate_cycles[job.blocks_m1] + (starved_cycles - starved_before)) begin
        fail($sformatf(
             "job took %0d cycles with %0d starved, full rate %0d",
             length,
             starved_cycles - starved_before,
             full_rate_cycles[job.blocks_m1]
             ));
      end
      checks++;
    end
    mask_mode = MASKS_FULL;
    end_test("withheld_masks", errors_before, checks_before);
  endtask

  // Abort a job at a random point with a zeroize pulse or a held alarm. No
  // result may follow, and the next job must be clean.
  task automatic test_abort(string name, bit alarm);
    int unsigned errors_before, checks_before;
    int unsigned results;
    longint unsigned length;
    job_t job;
    int unsigned delay;
    begin_test(name, errors_before, checks_before);
    for (int unsigned i = 0; i < ABORT_JOBS; i++) begin
      job = random_job(mdu_op_e'(i % 2), (i % 4 < 2) ? 2'd1 : 2'd3);
      if (job.op == MDU_OP_ACTIVATE) begin
        job.blocks_m1 = 2'd1;
      end
      start_job(job, SHARES_RANDOM);
      delay = (i == 0) ? 0 : (i == 1) ? 32'(full_rate_cycles[job.blocks_m1]) - 2 :
          $urandom_range(1, 32'(full_rate_cycles[job.blocks_m1]) - 3);
      repeat (delay) @(negedge clk);
      results = result_count;
      if (alarm) begin
        rng_mdu_alarm = 1'b1;
        repeat ($urandom_range(
            1, 20
        )) begin
          @(negedge clk);
          #2;
          if (mdu_ks_req_ready) begin
            fail("ready high during the alarm");
          end
        end
        rng_mdu_alarm = 1'b0;
      end else begin
        ks_mdu_abort = 1'b1;
        @(negedge clk);
        ks_mdu_abort = 1'b0;
      end
      #2;
      if (mdu_busy) begin
        fail($sformatf("busy after abort %0d cycles into the job", delay));
      end
      repeat (32'(full_rate_cycles[3]) + 20) @(negedge clk);
      if (result_count != results) begin
        fail($sformatf("result after abort %0d cycles into the job", delay));
      end
      checks++;
      run_job(random_job(MDU_OP_DERIVE, 2'd3), SHARES_RANDOM, length);
    end
    end_test(name, errors_before, checks_before);
  endtask

  // Reset in mid-job, with a request waiting for the first cycle after it.
  task automatic test_reset_mid_job();
    int unsigned errors_before, checks_before;
    longint unsigned length;
    int unsigned results;
    job_t job;
    begin_test("reset_mid_job", errors_before, checks_before);
    start_job(random_job(MDU_OP_DERIVE, 2'd3), SHARES_RANDOM);
    repeat ($urandom_range(10, 400)) @(negedge clk);
    results = result_count;
    reset_unit();
    job = random_job(MDU_OP_ACTIVATE, 2'd1);
    ks_mdu_req_valid = 1'b1;
    ks_mdu_req = '{op: job.op, blocks_m1: job.blocks_m1, block: job.block, tag: job.tag};
    ks_mdu_key_shares = share_key(job.key, SHARES_RANDOM);
    #2;
    if (!mdu_ks_req_ready) begin
      fail("request not taken in the first cycle after reset");
    end
    @(negedge clk);
    idle_inputs();
    if (result_count != results) begin
      fail("result from the job cut by reset");
    end
    finish_job(job, length);
    end_test("reset_mid_job", errors_before, checks_before);
  endtask

  // Hold the next request while a job runs. It must be taken in the cycle
  // of the result, and both jobs must be right.
  task automatic test_back_to_back();
    int unsigned errors_before, checks_before;
    longint unsigned length;
    job_t first;
    job_t second;
    int unsigned accepted;
    begin_test("back_to_back", errors_before, checks_before);
    for (int unsigned i = 0; i < 4; i++) begin
      first  = random_job(mdu_op_e'(i % 2), 2'd1);
      second = random_job(MDU_OP_DERIVE, 2'd3);
      start_job(first, SHARES_RANDOM);
      @(negedge clk);
      accepted = accept_count;
      ks_mdu_req_valid = 1'b1;
      ks_mdu_req = '{
          op: second.op,
          blocks_m1: second.blocks_m1,
          block: second.block,
          tag: second.tag
      };
      ks_mdu_key_shares = share_key(second.key, SHARES_RANDOM);
      finish_job(first, length);
      if (accept_count != accepted + 1 || accept_cycle != result_cycle) begin
        fail("next request not taken in the cycle of the result");
      end
      checks++;
      @(negedge clk);
      ks_mdu_req_valid = 1'b0;
      ks_mdu_req = 'x;
      ks_mdu_key_shares = 'x;
      finish_job(second, length);
    end
    end_test("back_to_back", errors_before, checks_before);
  endtask

  initial begin
    longint unsigned length;
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("[mdu] seed %0d, %0d shares, %0d random bits offered per cycle", seed, SHARES, RAND_W);
    mask_mode = MASKS_FULL;
    mask_percent = 100;
    idle_inputs();
    reset_unit();

    test_fips_vector();
    test_random_jobs("derive_two_blocks", MDU_OP_DERIVE, 2'd1, SHARES_RANDOM);
    test_random_jobs("derive_four_blocks", MDU_OP_DERIVE, 2'd3, SHARES_RANDOM);
    test_random_jobs("activate", MDU_OP_ACTIVATE, 2'd1, SHARES_RANDOM);
    test_random_jobs("derive_zero_share_key", MDU_OP_DERIVE, 2'd3, SHARES_ZERO_LAST);
    test_random_jobs("activate_zero_share_key", MDU_OP_ACTIVATE, 2'd1, SHARES_ZERO_LAST);
    test_fresh_shares();
    test_withheld_masks();
    test_back_to_back();
    test_abort("abort_on_zeroize", 1'b0);
    test_abort("abort_on_alarm", 1'b1);
    test_reset_mid_job();

    $display("[mdu] job length at full mask rate: %0d cycles for 2 blocks, %0d for 4 blocks",
             full_rate_cycles[1], full_rate_cycles[3]);
    $display(
        "[mdu] masks: %0d of %0d offered bits used per cycle, %0d words taken in %0d busy cycles",
        SBOX_RAND_W, RAND_W, taken_words, busy_cycles);
    $display("[mdu] %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
