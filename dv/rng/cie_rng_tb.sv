// Randomness unit testbench

module cie_rng_tb;
  import cie_rng_pkg::*;

  localparam int unsigned INSTANCES = cie_pkg::DRBG_INSTANCES;
  localparam int unsigned RAND_W = cie_pkg::RAND_W;

  // register reset values
  localparam int unsigned DIVIDER_RESET = 8;
  localparam int unsigned MIN_ENTROPY_RESET = 8;
  localparam int unsigned RCT_CUTOFF_RESET = 41;
  localparam int unsigned APT_CUTOFF_RESET = 793;
  localparam int unsigned RESEED_INTERVAL_RESET = 1048576;

  // health test and pool rules
  localparam int unsigned WINDOW = 1024;
  localparam int unsigned STARTUP_SAMPLES = 1024;
  localparam int unsigned CREDIT_PER_SEED = 256 * 16;

  // A raw bit reaches the sample register through two synchronizer flops.
  localparam int unsigned RAW_TO_SAMPLE = 3;

  // cycles from the load decision to the first output word
  localparam int unsigned LOAD_TO_OUTPUT = TRIVIUM_WARMUP_CYCLES + 2;

  // eSTREAM Trivium test vectors, 80-bit key and 80-bit IV, Set 1 vector 0
  // and Set 6 vector 0, keystream bytes 0 to 63 and 0 to 15
  localparam bit [79:0] SET1_KEY = 80'h8000_0000_0000_0000_0000;
  localparam bit [79:0] SET1_IV = 80'h0000_0000_0000_0000_0000;
  localparam bit [511:0] SET1_STREAM = {
    128'h38EB86FF730D7A9CAF8DF13A4420540D,
    128'hBB7B651464C87501552041C249F29A64,
    128'hD2FBF515610921EBE06C8F92CECF7F80,
    128'h98FF20CCCC6A62B97BE8EF7454FC80F9
  };
  localparam bit [79:0] SET6_KEY = 80'h0053_A6F9_4C9F_F245_98EB;
  localparam bit [79:0] SET6_IV = 80'h0D74_DB42_A910_77DE_45AC;
  localparam bit [127:0] SET6_STREAM = 128'hF4CD954A717F26A7D6930830C4E7CF08;

  // CRC polynomial of the seed pool without its x^160 term
  localparam bit [159:0] POOL_TAPS = (160'd1 << 159) | (160'd1 << 142) | (160'd1 << 141) | 160'd1;

  typedef enum int {
    SOURCE_BALANCED,
    SOURCE_STUCK,
    SOURCE_BIASED
  } source_e;

  import "DPI-C" function int cie_trivium_ref_load(
    input int handle,
    input bit [79:0] key,
    input bit [79:0] iv
  );

  import "DPI-C" function int cie_trivium_ref_word(
    input int handle,
    output bit [63:0] word
  );

  localparam int VECTOR_HANDLE = 15;

  logic clk;
  logic rst_n;
  logic trng_bit;
  logic [7:0] divider;
  logic [7:0] min_entropy;
  logic [15:0] rct_cutoff;
  logic [10:0] apt_cutoff;
  logic [31:0] reseed_interval;
  logic alarm_clear;
  rng_status_t status;
  logic alarm_event;
  logic [RAND_W-1:0] mdu_bits;
  logic mdu_valid;
  logic mdu_take;
  logic [RAND_W-1:0] kst_bits;
  logic kst_valid;
  logic kst_take;

  cie_rng u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .trng_ime_bit_i(trng_bit),
      .regs_rng_divider_i(divider),
      .regs_rng_min_entropy_i(min_entropy),
      .regs_rng_rct_cutoff_i(rct_cutoff),
      .regs_rng_apt_cutoff_i(apt_cutoff),
      .regs_rng_reseed_interval_i(reseed_interval),
      .regs_rng_alarm_clear_i(alarm_clear),
      .rng_regs_status_o(status),
      .rng_regs_alarm_event_o(alarm_event),
      .rng_mdu_bits_o(mdu_bits),
      .rng_mdu_valid_o(mdu_valid),
      .mdu_rng_take_i(mdu_take),
      .rng_kst_bits_o(kst_bits),
      .rng_kst_valid_o(kst_valid),
      .kst_rng_take_i(kst_take),
      .mde_rng_epoch_req_i(1'b0),
      .rng_mde_epoch_valid_o(),
      .rng_mde_epoch_o()
  );

  // Trivium instance driven directly for the published vectors
  logic vector_load;
  rng_seed_t vector_seed;
  logic vector_step;
  logic vector_ready;
  logic [63:0] vector_keystream;

  cie_rng_trivium u_vector_trivium (
      .clk_i(clk),
      .rst_ni(rst_n),
      .drbg_trivium_load_i(vector_load),
      .drbg_trivium_seed_i(vector_seed),
      .drbg_trivium_step_i(vector_step),
      .trivium_drbg_ready_o(vector_ready),
      .trivium_drbg_keystream_o(vector_keystream)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // bookkeeping
  int unsigned errors;
  int unsigned checks;
  int unsigned passed;
  int unsigned failed;
  longint unsigned cycle;
  bit in_reset;
  longint unsigned reset_cycle;
  bit clear_request;
  longint unsigned clear_sample;

  // stimulus
  source_e source;
  bit stuck_value;
  int unsigned bias_permille;
  int unsigned mdu_take_percent;
  int unsigned kst_take_percent;
  bit [RAW_TO_SAMPLE:0] raw_log;

  // sampling model
  longint unsigned samples;
  longint unsigned last_sample_cycle;
  bit spacing_known;

  // health model
  bit model_alarm;
  bit model_rct_fail;
  bit model_apt_fail;
  bit model_startup;
  int unsigned rct_count;
  bit rct_last;
  int unsigned apt_position;
  bit apt_reference;
  int unsigned apt_count;
  bit fail_pending;
  bit fail_pending_rct;
  bit fail_pending_apt;
  int unsigned rct_count_at_fail;
  int unsigned apt_count_at_fail;
  longint unsigned fail_sample;

  // pool model
  bit [159:0] pool_crc;
  int unsigned pool_credit;
  int unsigned pool_slot;
  bit pool_full;
  bit [159:0] pool_seed[INSTANCES];

  // DRBG model
  bit model_keyed;
  bit model_startup_done;
  int unsigned warmup_left;
  longint unsigned interval_left;
  bit valid_expected;
  longint unsigned words_checked;
  longint unsigned words_this_seed;
  int unsigned loads;
  longint unsigned startup_done_sample;
  longint unsigned startup_end_sample;
  int unsigned mdu_takes;
  int unsigned kst_takes;

  // run control
  localparam string UNIT_NAME = "rng";
  localparam int unsigned ERROR_LIMIT = 200;
  localparam int unsigned ERRORS_SHOWN = 200;
  localparam longint unsigned CYCLE_LIMIT = 40_000_000;

  `include "cie_unit_run.svh"

  task automatic check(bit condition, string message);
    checks++;
    if (!condition) begin
      fail(message);
    end
  endtask

  // draw the next raw bit of the source
  function automatic bit next_raw();
    unique case (source)
      SOURCE_STUCK: return stuck_value;
      SOURCE_BIASED: return ($urandom_range(999) < bias_permille);
      default: return bit'($urandom_range(1));
    endcase
  endfunction

  task automatic model_reset();
    samples = 0;
    spacing_known = 1'b0;
    model_alarm = 1'b0;
    model_rct_fail = 1'b0;
    model_apt_fail = 1'b0;
    health_restart();
    fail_pending = 1'b0;
    pool_empty();
    model_keyed = 1'b0;
    model_startup_done = 1'b0;
    warmup_left = 0;
    interval_left = 0;
    valid_expected = 1'b0;
    startup_done_sample = 0;
    startup_end_sample = 0;
    clear_sample = 0;
    reset_cycle = cycle;
  endtask

  task automatic health_restart();
    model_startup = 1'b1;
    rct_count = 0;
    rct_last = 1'b0;
    apt_position = 0;
    apt_count = 0;
    apt_reference = 1'b0;
  endtask

  task automatic pool_empty();
    pool_crc = '0;
    pool_credit = 0;
    pool_slot = 0;
    pool_full = 1'b0;
  endtask

  // run one sample through both tests, as the specification counts them
  task automatic health_sample(bit value, output bit rct_trip, output bit apt_trip);
    if (rct_count == 0 || value != rct_last) begin
      rct_count = 1;
    end else if (rct_count < 65535) begin
      rct_count++;
    end
    rct_last = value;
    rct_trip = (rct_count >= rct_cutoff);

    if (apt_position == 0) begin
      apt_reference = value;
      apt_count = 1;
    end else if (value == apt_reference) begin
      apt_count++;
    end
    apt_trip = (apt_count >= apt_cutoff);
    apt_position = (apt_position + 1) % WINDOW;

    if (model_startup && apt_position == 0 && !rct_trip && !apt_trip) begin
      model_startup = 1'b0;
      startup_end_sample = samples - clear_sample;
    end
  endtask

  // fold a healthy sample into the pool
  task automatic pool_sample(bit value);
    bit feedback;
    feedback = pool_crc[159] ^ value;
    pool_crc = {pool_crc[158:0], 1'b0} ^ (feedback ? POOL_TAPS : '0);
    pool_credit += 32'(min_entropy);
    if (pool_credit >= CREDIT_PER_SEED) begin
      pool_credit = 0;
      pool_seed[pool_slot] = pool_crc;
      pool_slot++;
      if (pool_slot == INSTANCES) begin
        pool_slot = 0;
        pool_full = 1'b1;
      end
    end
  endtask

  // check the outputs, then advance the model by one cycle
  task automatic observe();
    bit sample_valid;
    bit sample_value;
    bit rct_trip;
    bit apt_trip;
    bit fail_now;
    bit halt;
    bit waiting;
    bit load_expected;
    bit load_seen;
    bit produce;
    bit alarm_now;
    bit exhausted;
    bit was_startup;
    bit pool_sample_ok;
    rng_status_t expected;
    bit [RAND_W-1:0] word;
    bit [63:0] instance_word;
    rng_seed_t seed;

    // alarm raised by the sample of the previous cycle
    check(alarm_event == fail_pending, "alarm event pulse wrong");
    if (fail_pending) begin
      model_alarm = 1'b1;
      model_rct_fail = fail_pending_rct;
      model_apt_fail = fail_pending_apt;
      fail_pending = 1'b0;
    end

    // status
    expected = '{
        alarm: model_alarm,
        rct_fail: model_rct_fail,
        apt_fail: model_apt_fail,
        startup_busy: model_startup && !model_alarm,
        startup_done: model_startup_done,
        seeded: model_keyed
    };
    if (status != expected) begin
      fail($sformatf(
           "status %b, expected %b (state %0d, remaining %0d, pool %0b, left %0d)",
           status,
           expected,
           u_dut.u_drbg.state_q,
           u_dut.u_drbg.remaining_q,
           u_dut.u_pool.full_q,
           interval_left
           ));
    end
    checks++;

    // output words against the reference of the loaded seeds
    check(mdu_valid == valid_expected, $sformatf(
          "mdu valid %0b, expected %0b", mdu_valid, valid_expected));
    if (mdu_valid && valid_expected) begin
      for (int i = 0; i < INSTANCES; i++) begin
        void'(cie_trivium_ref_word(i, instance_word));
        word[64*i+:64] = instance_word;
      end
      check(mdu_bits == word, $sformatf(
            "word %0d is %h, expected %h", words_this_seed, mdu_bits, word));
      check(kst_bits == mdu_bits, "key store bits differ from the masked unit bits");
      words_checked++;
      words_this_seed++;
    end

    // sample taken in this cycle
    sample_valid = u_dut.u_health.sample_valid_q;
    sample_value = u_dut.u_health.sample_bit_q;
    alarm_now = model_alarm;
    fail_now = 1'b0;
    pool_sample_ok = 1'b0;
    if (sample_valid) begin
      samples++;
      if (spacing_known) begin
        check(cycle - last_sample_cycle == 64'((divider == 0) ? 8'd1 : divider), $sformatf(
              "sample spacing %0d", cycle - last_sample_cycle));
      end
      last_sample_cycle = cycle;
      spacing_known = 1'b1;
      if (cycle - reset_cycle > 64'(RAW_TO_SAMPLE)) begin
        check(sample_value == raw_log[RAW_TO_SAMPLE],
              "sampled bit is not the synchronized raw bit");
      end
      if (!alarm_now) begin
        was_startup = model_startup;
        health_sample(sample_value, rct_trip, apt_trip);
        fail_now = rct_trip || apt_trip;
        pool_sample_ok = !fail_now && !was_startup;
        if (fail_now) begin
          fail_pending = 1'b1;
          fail_pending_rct = rct_trip;
          fail_pending_apt = apt_trip;
          rct_count_at_fail = rct_count;
          apt_count_at_fail = apt_count;
          fail_sample = samples - clear_sample;
        end
      end
    end

    // seed loads and reseed interval
    halt = alarm_now || fail_now;
    exhausted = model_keyed && interval_left == 0;
    waiting = !model_keyed || exhausted;
    load_expected = !halt && waiting && pool_full;
    load_seen = u_dut.u_drbg.load;
    check(load_seen == load_expected, $sformatf(
          "seed load %0b, expected %0b", load_seen, load_expected));
    if (!halt && exhausted) begin
      check(words_this_seed == 64'(reseed_interval), $sformatf(
            "%0d words from one seed, interval %0d", words_this_seed, reseed_interval));
    end

    produce = !halt && model_keyed && interval_left != 0 && warmup_left == 0;
    valid_expected = produce;
    if (produce) begin
      interval_left--;
    end
    if (!halt && model_keyed && warmup_left != 0) begin
      warmup_left--;
    end

    if (halt) begin
      model_keyed = 1'b0;
      model_startup_done = 1'b0;
      pool_empty();
    end else if (load_expected) begin
      for (int i = 0; i < INSTANCES; i++) begin
        seed = u_dut.u_pool.pool_drbg_seed_o[i];
        check(seed == pool_seed[i], $sformatf("seed %0d is %h, expected %h", i, seed, pool_seed[i]
              ));
        seed = pool_seed[i];
        void'(cie_trivium_ref_load(i, seed.key, seed.iv));
      end
      if (!model_startup_done) begin
        startup_done_sample = samples - clear_sample;
      end
      model_keyed = 1'b1;
      model_startup_done = 1'b1;
      warmup_left = TRIVIUM_WARMUP_CYCLES;
      interval_left = 64'(reseed_interval);
      words_this_seed = 0;
      pool_full = 1'b0;
      loads++;
    end else begin
      if (exhausted) begin
        model_keyed = 1'b0;
      end
      if (pool_sample_ok && !pool_full) begin
        pool_sample(sample_value);
      end
    end

    // alarm clear, taken at the next edge
    if (alarm_clear && alarm_now) begin
      model_alarm = 1'b0;
      model_rct_fail = 1'b0;
      model_apt_fail = 1'b0;
      health_restart();
      clear_sample = samples;
    end
  endtask

  // One clock cycle. Inputs change at the falling edge, then the model checks
  // the cycle with the inputs that the next rising edge will take.
  task automatic tick();
    @(negedge clk);
    cycle++;
    alarm_clear = clear_request;
    clear_request = 1'b0;
    trng_bit = next_raw();
    raw_log = {raw_log[RAW_TO_SAMPLE-1:0], trng_bit};

    // masked unit first, the key store only gets what is left
    mdu_take = mdu_valid && ($urandom_range(99) < mdu_take_percent);
    #1;
    check(!(kst_valid && mdu_take), "key store valid while the masked unit takes");
    kst_take = kst_valid && ($urandom_range(99) < kst_take_percent);
    mdu_takes += int'(mdu_take);
    kst_takes += int'(kst_take);

    if (in_reset) begin
      check(!mdu_valid && !kst_valid && !alarm_event, "output valid in reset");
    end else begin
      observe();
    end
  endtask

  task automatic run(int unsigned cycles);
    repeat (cycles) tick();
  endtask

  task automatic apply_reset();
    in_reset = 1'b1;
    rst_n = 1'b0;
    run(4);
    rst_n = 1'b1;
    in_reset = 1'b0;
    model_reset();
  endtask

  task automatic default_registers();
    divider = 8'(DIVIDER_RESET);
    min_entropy = 8'(MIN_ENTROPY_RESET);
    rct_cutoff = 16'(RCT_CUTOFF_RESET);
    apt_cutoff = 11'(APT_CUTOFF_RESET);
    reseed_interval = 32'(RESEED_INTERVAL_RESET);
    source = SOURCE_BALANCED;
    mdu_take_percent = 50;
    kst_take_percent = 50;
  endtask

  // wait up to a limit for a condition on the model
  task automatic wait_seeded(int unsigned limit, string what);
    longint unsigned start = cycle;
    while (!(model_startup_done && mdu_valid) && cycle - start < 64'(limit)) tick();
    check(model_startup_done && mdu_valid, {what, ": no output within the limit"});
  endtask

  task automatic wait_alarm(int unsigned limit, string what);
    longint unsigned start = cycle;
    while (!status.alarm && cycle - start < 64'(limit)) tick();
    check(status.alarm, {what, ": no alarm within the limit"});
  endtask

  task automatic clear_alarm();
    clear_request = 1'b1;
    tick();
    tick();
  endtask

  // test framing
  int unsigned test_errors;
  int unsigned test_checks;
  string test_name;

  task automatic begin_test(string name);
    test_name   = name;
    test_errors = errors;
    test_checks = checks;
    $display("[rng] test %s", name);
  endtask

  task automatic end_test();
    count_test(test_name, test_errors, test_checks);
  endtask

  // The vectors give key and IV as bytes whose bits, least significant bit
  // first, run from K80 down to K1. Bit i of the result is K(i+1).
  function automatic bit [79:0] key_bits(bit [79:0] text);
    bit [79:0] bits;
    for (int i = 0; i < 10; i++) begin
      for (int j = 0; j < 8; j++) bits[79-(8*i+j)] = text[8*(9-i)+j];
    end
    return bits;
  endfunction

  // keystream bytes, least significant bit first, so bit j of word w is z(64w+j+1)
  function automatic bit [63:0] stream_word(bit [511:0] text, int bytes, int word);
    bit [63:0] bits;
    for (int i = 0; i < 8; i++) bits[8*i+:8] = text[8*(bytes-1-(8*word+i))+:8];
    return bits;
  endfunction

  // check the C reference and the RTL instance against a published vector
  task automatic vector_check(string name, bit [79:0] key, bit [79:0] iv, bit [511:0] stream,
                              int bytes);
    bit [63:0] word;
    int unsigned steps;
    int words = bytes / 8;

    void'(cie_trivium_ref_load(VECTOR_HANDLE, key_bits(key), key_bits(iv)));
    for (int w = 0; w < words; w++) begin
      void'(cie_trivium_ref_word(VECTOR_HANDLE, word));
      check(
          word == stream_word(stream, bytes, w), $sformatf(
          "%s: reference word %0d is %h, expected %h", name, w, word, stream_word(stream, bytes, w)
          ));
    end

    @(negedge clk);
    vector_seed.key = key_bits(key);
    vector_seed.iv = key_bits(iv);
    vector_load = 1'b1;
    @(negedge clk);
    vector_load = 1'b0;
    vector_step = 1'b1;
    steps = 0;
    while (!vector_ready && steps < 100) begin
      @(negedge clk);
      steps++;
    end
    check(steps == TRIVIUM_WARMUP_ROUNDS / 64, $sformatf("%s: warm-up took %0d steps", name, steps
          ));
    for (int w = 0; w < words; w++) begin
      check(vector_keystream == stream_word(stream, bytes, w), $sformatf(
            "%s: RTL word %0d is %h, expected %h",
            name,
            w,
            vector_keystream,
            stream_word(
                stream, bytes, w
            )
            ));
      @(negedge clk);
    end
    vector_step = 1'b0;
  endtask

  task automatic test_trivium_vectors();
    begin_test("trivium_vectors");
    vector_check("set 1 vector 0", SET1_KEY, SET1_IV, SET1_STREAM, 64);
    vector_check("set 6 vector 0", SET6_KEY, SET6_IV, {384'd0, SET6_STREAM}, 16);
    end_test();
  endtask

  // startup, then one seed per instance at the reset values
  task automatic test_startup_seeding();
    int unsigned expected_samples;
    begin_test("startup_seeding");
    default_registers();
    apply_reset();
    expected_samples = STARTUP_SAMPLES + INSTANCES * (CREDIT_PER_SEED / MIN_ENTROPY_RESET);
    $display("[rng] expecting startup_done after %0d samples", expected_samples);
    wait_seeded((expected_samples + 100) * DIVIDER_RESET, "startup");
    check(startup_end_sample == 64'(STARTUP_SAMPLES), $sformatf(
          "startup test ended at sample %0d", startup_end_sample));
    check(startup_done_sample == 64'(expected_samples), $sformatf(
          "startup_done after %0d samples, expected %0d", startup_done_sample, expected_samples));
    run(2000);
    check(words_checked > 1000, "too few words checked");
    end_test();
  endtask

  // balanced source over many windows with frequent reseeds
  task automatic test_balanced_source();
    int unsigned windows = 48;
    int unsigned loads_before;
    begin_test("balanced_source");
    default_registers();
    divider = 8'd1;
    reseed_interval = 32'd700;
    mdu_take_percent = 30;
    kst_take_percent = 80;
    apply_reset();
    loads_before = loads;
    run(windows * WINDOW);
    $display("[rng] %0d samples, %0d loads, %0d words, %0d/%0d taken", samples,
             loads - loads_before, words_checked, mdu_takes, kst_takes);
    check(!status.alarm, "balanced source raised the alarm");
    check(samples >= windows * WINDOW - 8, "too few samples");
    check(loads - loads_before >= 20, "too few reseeds");
    check(mdu_takes > 0 && kst_takes > 0, "a consumer never took bits");
    end_test();
  endtask

  // exact reseed interval, with the pool keeping up
  task automatic test_reseed_interval();
    int unsigned loads_before;
    begin_test("reseed_interval");
    default_registers();
    divider = 8'd1;
    min_entropy = 8'd128;
    reseed_interval = 32'd64;
    apply_reset();
    wait_seeded(8000, "reseed interval");
    loads_before = loads;
    run(3000);
    $display("[rng] %0d reseeds", loads - loads_before);
    check(loads - loads_before >= 20, "too few reseeds");
    end_test();
  endtask

  // output pauses while no seed is ready at the end of an interval
  task automatic test_reseed_wait();
    int unsigned gap;
    begin_test("reseed_wait");
    default_registers();
    divider = 8'd2;
    reseed_interval = 32'd300;
    apply_reset();
    wait_seeded(20000, "reseed wait");
    while (words_this_seed < 300) tick();
    tick();
    gap = 0;
    while (!mdu_valid && gap < 10000) begin
      check(status.startup_done && !status.alarm, "startup_done dropped while waiting");
      tick();
      gap++;
    end
    $display("[rng] output paused for %0d cycles", gap);
    check(gap > 300, "output did not wait for a new seed");
    check(mdu_valid, "output did not resume");
    end_test();
  endtask

  // stuck source after seeding trips the RCT at its cutoff
  task automatic test_rct_stuck();
    int unsigned run_length;
    bit last_value;
    begin_test("rct_stuck");
    default_registers();
    apply_reset();
    wait_seeded(30000, "rct");
    source = SOURCE_STUCK;
    stuck_value = 1'b1;
    run_length = rct_count;
    last_value = rct_last;
    while (!status.alarm && cycle < 64'd10_000_000) begin
      tick();
      if (u_dut.u_health.sample_valid_q) begin
        run_length = (u_dut.u_health.sample_bit_q == last_value) ? run_length + 1 : 1;
        last_value = u_dut.u_health.sample_bit_q;
      end
    end
    $display("[rng] RCT tripped after a run of %0d", run_length);
    check(status.alarm && status.rct_fail && !status.apt_fail, "RCT alarm bits wrong");
    check(run_length == 32'(rct_cutoff), $sformatf("run of %0d, cutoff %0d", run_length, rct_cutoff
          ));
    check(!mdu_valid && !kst_valid, "output in the first alarm cycle");
    check(!status.startup_done && !status.seeded, "still seeded in alarm");

    // hold the alarm with a good source, then clear it
    source = SOURCE_BALANCED;
    run(30000);
    check(status.alarm && status.rct_fail, "alarm not sticky");
    clear_alarm();
    check(status.startup_busy && !status.alarm, "startup did not restart after the clear");
    wait_seeded((STARTUP_SAMPLES + INSTANCES * 512 + 100) * DIVIDER_RESET, "rct clear");
    check(startup_done_sample == 64'(STARTUP_SAMPLES + INSTANCES * 512), $sformatf(
          "reseeded after %0d samples from the clear", startup_done_sample));
    run(500);
    end_test();
  endtask

  // stuck source from reset trips the RCT during startup
  task automatic test_rct_startup();
    begin_test("rct_startup");
    default_registers();
    rct_cutoff = 16'd21;
    source = SOURCE_STUCK;
    stuck_value = 1'b0;
    apply_reset();
    wait_alarm(100 * DIVIDER_RESET, "rct startup");
    check(fail_sample == 21, $sformatf("tripped at sample %0d", fail_sample));
    check(status.rct_fail && !status.apt_fail, "RCT alarm bits wrong");
    check(!status.startup_busy && !status.startup_done, "startup flags wrong in alarm");
    end_test();
  endtask

  // biased source trips the APT with the RCT out of reach
  task automatic test_apt_biased();
    begin_test("apt_biased");
    default_registers();
    divider = 8'd1;
    rct_cutoff = 16'd1000;
    source = SOURCE_BIASED;
    bias_permille = 850;
    apply_reset();
    wait_alarm(20 * WINDOW, "apt");
    $display("[rng] APT tripped at sample %0d with a count of %0d", fail_sample, apt_count_at_fail);
    check(status.apt_fail && !status.rct_fail, "APT alarm bits wrong");
    check(apt_count_at_fail == 32'(apt_cutoff), "APT count at the trip is not the cutoff");
    end_test();
  endtask

  // biased source after seeding: output stops and no reseed during the alarm
  task automatic test_alarm_stops_output();
    int unsigned loads_before;
    int unsigned valid_cycles;
    begin_test("alarm_stops_output");
    default_registers();
    divider = 8'd1;
    reseed_interval = 32'd200;
    rct_cutoff = 16'd2000;
    apply_reset();
    wait_seeded(8000, "alarm");
    run(1500);
    source = SOURCE_BIASED;
    bias_permille = 900;
    wait_alarm(20 * WINDOW, "alarm");
    check(!mdu_valid && !kst_valid, "output in the first alarm cycle");
    loads_before = loads;
    valid_cycles = 0;
    source = SOURCE_BALANCED;
    repeat (5000) begin
      tick();
      valid_cycles += int'(mdu_valid || kst_valid);
    end
    check(valid_cycles == 0, "output during the alarm");
    check(loads == loads_before, "reseed during the alarm");
    check(!u_dut.u_pool.full_q, "pool holds a seed during the alarm");
    clear_alarm();
    wait_seeded(8000, "alarm clear");
    end_test();
  endtask

  // a clear with no alarm set changes nothing
  task automatic test_idle_clear();
    int unsigned loads_before;
    begin_test("idle_clear");
    default_registers();
    divider = 8'd1;
    apply_reset();
    wait_seeded(8000, "idle clear");
    loads_before = loads;
    clear_alarm();
    run(100);
    check(!status.startup_busy && status.startup_done && mdu_valid, "clear without alarm acted");
    check(loads == loads_before, "clear without alarm reseeded");
    end_test();
  endtask

  // other divider and min-entropy values
  task automatic test_divider_entropy();
    int unsigned expected_samples;
    begin_test("divider_entropy");
    default_registers();
    divider = 8'd3;
    min_entropy = 8'd16;
    rct_cutoff = 16'd21;
    apt_cutoff = 11'd589;
    apply_reset();
    expected_samples = STARTUP_SAMPLES + INSTANCES * (CREDIT_PER_SEED / 16);
    wait_seeded((expected_samples + 100) * 3, "divider");
    check(startup_done_sample == 64'(expected_samples), $sformatf(
          "startup_done after %0d samples, expected %0d", startup_done_sample, expected_samples));
    run(1000);
    end_test();
  endtask

  // reset while words are flowing
  task automatic test_reset_mid_traffic();
    begin_test("reset_mid_traffic");
    default_registers();
    divider = 8'd1;
    apply_reset();
    wait_seeded(8000, "reset");
    run(37);
    apply_reset();
    check(!mdu_valid && !kst_valid && !status.startup_done, "output right after reset");
    check(status.startup_busy, "startup not running after reset");
    wait_seeded(8000, "after reset");
    run(100);
    end_test();
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    $display("[rng] build with %0d DRBG instances, seed %0d", INSTANCES, seed);

    errors = 0;
    checks = 0;
    passed = 0;
    failed = 0;
    cycle = 0;
    loads = 0;
    words_checked = 0;
    words_this_seed = 0;
    mdu_takes = 0;
    kst_takes = 0;
    raw_log = '0;
    clear_request = 1'b0;
    trng_bit = 1'b0;
    alarm_clear = 1'b0;
    mdu_take = 1'b0;
    kst_take = 1'b0;
    vector_load = 1'b0;
    vector_step = 1'b0;
    vector_seed = '0;
    default_registers();
    model_reset();
    apply_reset();

    test_trivium_vectors();
    test_startup_seeding();
    test_balanced_source();
    test_reseed_interval();
    test_reseed_wait();
    test_rct_stuck();
    test_rct_startup();
    test_apt_biased();
    test_alarm_stops_output();
    test_idle_clear();
    test_divider_entropy();
    test_reset_mid_traffic();

    $display("[rng] %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
