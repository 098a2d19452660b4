// AES pipeline testbench

module cie_aes_tb;
  import cie_aes_pkg::*;

  localparam int unsigned LANES = cie_pkg::AES_LANES;
  localparam int unsigned TAG_W = 16;
  localparam int unsigned SIDE_TAG_W = 16;
  localparam int unsigned POST_LEAD = 1;
  localparam int unsigned TRAFFIC_OPS = 1500;
  localparam int unsigned PAIR_CHECKS = 200;

  // FIPS 197, Appendix C.3, AES-256
  localparam aes_key_t FIPS_KEY =
      256'h000102030405060708090a0b0c0d0e0f_101112131415161718191a1b1c1d1e1f;
  localparam aes_block_t FIPS_PLAIN = 128'h00112233445566778899aabbccddeeff;
  localparam aes_block_t FIPS_CIPHER = 128'h8ea2b7ca516745bfeafc49904b496089;

  typedef aes_block_t [LANES-1:0] lane_blocks_t;

  typedef struct {
    longint unsigned due;
    lane_blocks_t data;
  } data_expect_t;

  typedef struct {
    longint unsigned due;
    aes_block_t data;
    bit final_key;
    aes_key_t pair;
    aes_block_t plain;
  } side_expect_t;

  import "DPI-C" function int cie_aes_ref_encrypt(
    input  bit [255:0] key,
    input  bit [127:0] plain,
    output bit [127:0] cipher
  );

  import "DPI-C" function int cie_aes_ref_decrypt(
    input  bit [255:0] key,
    input  bit [127:0] cipher,
    output bit [127:0] plain
  );

  import "DPI-C" function int cie_aes_ref_final_pair(
    input  bit [255:0] key,
    output bit [255:0] pair
  );

  logic clk;
  logic rst_n;

  logic trk_aes_valid;
  logic trk_aes_decrypt;
  aes_key_t trk_aes_key;
  lane_blocks_t trk_aes_data;
  lane_blocks_t trk_aes_pre_xor;
  logic [TAG_W-1:0] trk_aes_tag;
  logic aes_trk_post_valid;
  logic [TAG_W-1:0] aes_trk_post_tag;
  lane_blocks_t trk_aes_post_xor_q;
  logic aes_trk_valid;
  lane_blocks_t aes_trk_data;
  logic [TAG_W-1:0] aes_trk_tag;

  logic trk_aes_side_valid;
  aes_key_t trk_aes_side_key;
  aes_block_t trk_aes_side_data;
  logic trk_aes_side_final_key;
  logic [SIDE_TAG_W-1:0] trk_aes_side_tag;
  logic aes_trk_side_valid;
  aes_block_t aes_trk_side_data;
  logic [SIDE_TAG_W-1:0] aes_trk_side_tag;
  logic aes_trk_side_final_key_valid;
  aes_key_t aes_trk_side_final_key;

  cie_aes_pipeline #(
      .LANES(LANES),
      .TAG_W(TAG_W),
      .SIDE_TAG_W(SIDE_TAG_W),
      .POST_LEAD(POST_LEAD)
  ) u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .trk_aes_valid_i(trk_aes_valid),
      .trk_aes_decrypt_i(trk_aes_decrypt),
      .trk_aes_key_i(trk_aes_key),
      .trk_aes_data_i(trk_aes_data),
      .trk_aes_pre_xor_i(trk_aes_pre_xor),
      .trk_aes_tag_i(trk_aes_tag),
      .aes_trk_post_valid_o(aes_trk_post_valid),
      .aes_trk_post_tag_o(aes_trk_post_tag),
      .trk_aes_post_xor_i(trk_aes_post_xor_q),
      .aes_trk_valid_o(aes_trk_valid),
      .aes_trk_data_o(aes_trk_data),
      .aes_trk_tag_o(aes_trk_tag),
      .trk_aes_side_valid_i(trk_aes_side_valid),
      .trk_aes_side_key_i(trk_aes_side_key),
      .trk_aes_side_data_i(trk_aes_side_data),
      .trk_aes_side_final_key_i(trk_aes_side_final_key),
      .trk_aes_side_tag_i(trk_aes_side_tag),
      .aes_trk_side_valid_o(aes_trk_side_valid),
      .aes_trk_side_data_o(aes_trk_side_data),
      .aes_trk_side_tag_o(aes_trk_side_tag),
      .aes_trk_side_final_key_valid_o(aes_trk_side_final_key_valid),
      .aes_trk_side_final_key_o(aes_trk_side_final_key)
  );

  longint unsigned cycle;
  int unsigned errors;
  int unsigned checks;
  int unsigned passed;
  int unsigned failed;
  logic [TAG_W-1:0] next_tag;
  logic [SIDE_TAG_W-1:0] next_side_tag;

  data_expect_t data_expected[logic [TAG_W-1:0]];
  side_expect_t side_expected[logic [SIDE_TAG_W-1:0]];
  lane_blocks_t post_table[logic [TAG_W-1:0]];

  // keep side lane pairs for the round trip
  aes_key_t returned_pairs[$];
  aes_block_t returned_plains[$];
  aes_block_t returned_ciphers[$];
  bit collect_pairs;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // model the client tweak buffer with a one-cycle read
  always @(posedge clk) begin
    if (aes_trk_post_valid) begin
      if (post_table.exists(aes_trk_post_tag)) begin
        trk_aes_post_xor_q <= post_table[aes_trk_post_tag];
      end else begin
        fail($sformatf("post-whitening read of unknown tag %0h", aes_trk_post_tag));
        trk_aes_post_xor_q <= 'x;
      end
    end
  end

  // run control
  localparam string UNIT_NAME = "aes";
  localparam int unsigned ERROR_LIMIT = 200;
  localparam int unsigned ERRORS_SHOWN = 10;
  localparam longint unsigned CYCLE_LIMIT = 50_000_000;

  `include "cie_unit_run.svh"

  function automatic aes_block_t random_block();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  function automatic aes_key_t random_key();
    return {random_block(), random_block()};
  endfunction

  function automatic aes_block_t ref_encrypt(aes_key_t key, aes_block_t plain);
    bit [127:0] cipher;
    if (cie_aes_ref_encrypt(key, plain, cipher) != 0) begin
      fail("OpenSSL encryption failed");
    end
    return cipher;
  endfunction

  function automatic aes_block_t ref_decrypt(aes_key_t key, aes_block_t cipher);
    bit [127:0] plain;
    if (cie_aes_ref_decrypt(key, cipher, plain) != 0) begin
      fail("OpenSSL decryption failed");
    end
    return plain;
  endfunction

  function automatic aes_key_t ref_final_pair(aes_key_t key);
    bit [255:0] pair;
    if (cie_aes_ref_final_pair(key, pair) != 0) begin
      fail("OpenSSL key schedule failed");
    end
    return pair;
  endfunction

  // check results at the falling edge
  always @(negedge clk) begin
    if (!rst_n) begin
      if (aes_trk_valid || aes_trk_post_valid || aes_trk_side_valid
          || aes_trk_side_final_key_valid) begin
        fail("valid output in reset");
      end
      checks++;
    end else begin
      check_data_lanes();
      check_side_lane();
    end
  end

  task automatic check_data_lanes();
    logic [TAG_W-1:0] late_data_tags[$];
    if (aes_trk_valid) begin
      if (!data_expected.exists(aes_trk_tag)) begin
        fail($sformatf("data result with unknown tag %0h", aes_trk_tag));
      end else begin
        if (data_expected[aes_trk_tag].due != cycle) begin
          fail($sformatf(
               "data tag %0h due in cycle %0d", aes_trk_tag, data_expected[aes_trk_tag].due));
        end
        for (int unsigned lane = 0; lane < LANES; lane++) begin
          if (aes_trk_data[lane] !== data_expected[aes_trk_tag].data[lane]) begin
            fail($sformatf(
                 "data tag %0h lane %0d: got %h, expected %h",
                 aes_trk_tag,
                 lane,
                 aes_trk_data[lane],
                 data_expected[aes_trk_tag].data[lane]
                 ));
          end
        end
        checks++;
        data_expected.delete(aes_trk_tag);
        post_table.delete(aes_trk_tag);
      end
    end
    foreach (data_expected[tag]) begin
      if (data_expected[tag].due <= cycle) begin
        fail($sformatf("data tag %0h missing", tag));
        late_data_tags.push_back(tag);
      end
    end
    while (late_data_tags.size() != 0) begin
      data_expected.delete(late_data_tags.pop_front());
    end
  endtask

  task automatic check_side_lane();
    logic [SIDE_TAG_W-1:0] late_side_tags[$];
    if (aes_trk_side_valid) begin
      if (!side_expected.exists(aes_trk_side_tag)) begin
        fail($sformatf("side result with unknown tag %0h", aes_trk_side_tag));
      end else begin
        if (side_expected[aes_trk_side_tag].due != cycle) begin
          fail(
              $sformatf(
              "side tag %0h due in cycle %0d", aes_trk_side_tag, side_expected[aes_trk_side_tag].due
              ));
        end
        if (aes_trk_side_data !== side_expected[aes_trk_side_tag].data) begin
          fail($sformatf(
               "side tag %0h: got %h, expected %h",
               aes_trk_side_tag,
               aes_trk_side_data,
               side_expected[aes_trk_side_tag].data
               ));
        end
        if (aes_trk_side_final_key_valid !== side_expected[aes_trk_side_tag].final_key) begin
          fail($sformatf(
               "side tag %0h: final key flag %b", aes_trk_side_tag, aes_trk_side_final_key_valid));
        end else if (aes_trk_side_final_key_valid) begin
          if (aes_trk_side_final_key !== side_expected[aes_trk_side_tag].pair) begin
            fail($sformatf(
                 "side tag %0h: final key %h, expected %h",
                 aes_trk_side_tag,
                 aes_trk_side_final_key,
                 side_expected[aes_trk_side_tag].pair
                 ));
          end
          if (collect_pairs) begin
            returned_pairs.push_back(aes_trk_side_final_key);
            returned_plains.push_back(side_expected[aes_trk_side_tag].plain);
            returned_ciphers.push_back(aes_trk_side_data);
          end
        end
        checks++;
        side_expected.delete(aes_trk_side_tag);
      end
    end
    foreach (side_expected[tag]) begin
      if (side_expected[tag].due <= cycle) begin
        fail($sformatf("side tag %0h missing", tag));
        late_side_tags.push_back(tag);
      end
    end
    while (late_side_tags.size() != 0) begin
      side_expected.delete(late_side_tags.pop_front());
    end
  endtask

  // Drive one data lane op for the coming edge. The op key is the cipher key
  // for encryption and round keys 13 and 14 for decryption.
  task automatic issue_data(bit decrypt, aes_key_t op_key, lane_blocks_t data, lane_blocks_t pre,
                            lane_blocks_t post, lane_blocks_t expected);
    trk_aes_valid = 1'b1;
    trk_aes_decrypt = decrypt;
    trk_aes_key = op_key;
    trk_aes_data = data;
    trk_aes_pre_xor = pre;
    trk_aes_tag = next_tag;
    if (rst_n) begin
      data_expected[next_tag] = '{due: cycle + longint'(AES_LATENCY), data: expected};
      post_table[next_tag] = post;
    end
    next_tag++;
  endtask

  task automatic issue_side(aes_key_t key, aes_block_t data, bit final_key);
    trk_aes_side_valid = 1'b1;
    trk_aes_side_key = key;
    trk_aes_side_data = data;
    trk_aes_side_final_key = final_key;
    trk_aes_side_tag = next_side_tag;
    if (rst_n) begin
      side_expected[next_side_tag] = '{
          due: cycle + longint'(AES_LATENCY),
          data: ref_encrypt(key, data),
          final_key: final_key,
          pair: final_key ? ref_final_pair(key) : '0,
          plain: data
      };
    end
    next_side_tag++;
  endtask

  // issue a random data lane op checked against OpenSSL
  task automatic issue_random_data(bit decrypt, bit whiten);
    aes_key_t key;
    lane_blocks_t data;
    lane_blocks_t pre;
    lane_blocks_t post;
    lane_blocks_t expected;
    key = random_key();
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      data[lane] = random_block();
      pre[lane] = whiten ? random_block() : '0;
      post[lane] = whiten ? random_block() : '0;
      expected[lane] = post[lane] ^ (decrypt ? ref_decrypt(key, data[lane] ^ pre[lane]) :
                                     ref_encrypt(key, data[lane] ^ pre[lane]));
    end
    issue_data(decrypt, decrypt ? ref_final_pair(key) : key, data, pre, post, expected);
  endtask

  task automatic idle_inputs();
    trk_aes_valid = 1'b0;
    trk_aes_decrypt = 1'bx;
    trk_aes_key = 'x;
    trk_aes_data = 'x;
    trk_aes_pre_xor = 'x;
    trk_aes_tag = 'x;
    trk_aes_side_valid = 1'b0;
    trk_aes_side_key = 'x;
    trk_aes_side_data = 'x;
    trk_aes_side_final_key = 1'bx;
    trk_aes_side_tag = 'x;
  endtask

  task automatic next_cycle();
    @(negedge clk);
    idle_inputs();
  endtask

  task automatic drain();
    repeat (AES_LATENCY + 2) next_cycle();
    if (data_expected.num() != 0 || side_expected.num() != 0) begin
      fail("results outstanding after drain");
    end
  endtask

  task automatic begin_test(string name, output int unsigned errors_before,
                            output int unsigned checks_before);
    $display("[aes] test %s", name);
    errors_before = errors;
    checks_before = checks;
  endtask

  task automatic end_test(string name, int unsigned errors_before, int unsigned checks_before);
    drain();
    count_test(name, errors_before, checks_before);
  endtask

  // run the FIPS 197 vector through every lane both ways
  task automatic test_fips_vector();
    int unsigned errors_before, checks_before;
    lane_blocks_t zero;
    lane_blocks_t plain;
    lane_blocks_t cipher;
    begin_test("fips197_c3", errors_before, checks_before);
    zero = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      plain[lane]  = FIPS_PLAIN;
      cipher[lane] = FIPS_CIPHER;
    end
    if (ref_encrypt(FIPS_KEY, FIPS_PLAIN) != FIPS_CIPHER) begin
      fail("OpenSSL disagrees with the FIPS 197 vector");
    end
    checks++;
    issue_data(1'b0, FIPS_KEY, plain, zero, zero, cipher);
    issue_side(FIPS_KEY, FIPS_PLAIN, 1'b1);
    side_expected[next_side_tag-1].data = FIPS_CIPHER;
    next_cycle();
    issue_data(1'b1, ref_final_pair(FIPS_KEY), cipher, zero, zero, plain);
    next_cycle();
    end_test("fips197_c3", errors_before, checks_before);
  endtask

  // issue back-to-back ops with a new key each cycle
  task automatic test_traffic(string name, int unsigned data_percent, int unsigned side_percent,
                              int unsigned decrypt_percent, int unsigned final_key_percent);
    int unsigned errors_before, checks_before;
    int unsigned data_ops, side_ops;
    begin_test(name, errors_before, checks_before);
    data_ops = 0;
    side_ops = 0;
    while (data_ops < TRAFFIC_OPS) begin
      if ($urandom_range(99) < data_percent) begin
        issue_random_data($urandom_range(99) < decrypt_percent, 1'b1);
        data_ops++;
      end
      if ($urandom_range(99) < side_percent) begin
        issue_side(random_key(), random_block(), $urandom_range(99) < final_key_percent);
        side_ops++;
      end
      next_cycle();
    end
    $display("[aes]   %0d data ops, %0d side ops", data_ops, side_ops);
    end_test(name, errors_before, checks_before);
  endtask

  // decrypt with the pair that the side lane returned
  task automatic test_side_key_round_trip();
    int unsigned errors_before, checks_before;
    lane_blocks_t zero;
    lane_blocks_t cipher;
    lane_blocks_t plain;
    int unsigned  trips;
    begin_test("side_key_round_trip", errors_before, checks_before);
    zero = '0;
    collect_pairs = 1'b1;
    trips = 0;
    for (int unsigned i = 0; i < 200; i++) begin
      issue_side(random_key(), random_block(), 1'b1);
      if (returned_pairs.size() != 0) begin
        for (int unsigned lane = 0; lane < LANES; lane++) begin
          cipher[lane] = returned_ciphers[0];
          plain[lane]  = returned_plains[0];
        end
        issue_data(1'b1, returned_pairs.pop_front(), cipher, zero, zero, plain);
        void'(returned_ciphers.pop_front());
        void'(returned_plains.pop_front());
        trips++;
      end
      next_cycle();
    end
    collect_pairs = 1'b0;
    repeat (AES_LATENCY + 1) begin
      next_cycle();
    end
    $display("[aes]   %0d round trips", trips);
    returned_pairs.delete();
    returned_ciphers.delete();
    returned_plains.delete();
    end_test("side_key_round_trip", errors_before, checks_before);
  endtask

  // compare the package helper with the OpenSSL key schedule
  task automatic test_final_key_pair();
    int unsigned errors_before, checks_before;
    aes_key_t key;
    begin_test("final_key_pair_function", errors_before, checks_before);
    for (int unsigned i = 0; i <= PAIR_CHECKS; i++) begin
      key = (i == 0) ? FIPS_KEY : random_key();
      if (final_key_pair(key) != ref_final_pair(key)) begin
        fail($sformatf("final_key_pair(%h) = %h", key, final_key_pair(key)));
      end
      checks++;
    end
    end_test("final_key_pair_function", errors_before, checks_before);
  endtask

  // Reset with both lanes full. Ops driven during reset must vanish, and an
  // op in the first cycle after reset must come out on time.
  task automatic test_reset_in_traffic();
    int unsigned errors_before, checks_before;
    begin_test("reset_in_traffic", errors_before, checks_before);
    for (int unsigned round = 0; round < 4; round++) begin
      repeat ($urandom_range(
          3, 12
      )) begin
        issue_random_data(1'($urandom_range(1)), 1'b1);
        issue_side(random_key(), random_block(), 1'($urandom_range(1)));
        next_cycle();
      end
      #2;
      rst_n = 1'b0;
      data_expected.delete();
      side_expected.delete();
      post_table.delete();
      repeat (3) begin
        @(negedge clk);
        issue_random_data(1'($urandom_range(1)), 1'b1);
        issue_side(random_key(), random_block(), 1'b1);
      end
      @(negedge clk);
      rst_n = 1'b1;
      issue_random_data(1'($urandom_range(1)), 1'b1);
      issue_side(random_key(), random_block(), 1'b1);
      next_cycle();
      repeat (20) begin
        issue_random_data(1'($urandom_range(1)), 1'b1);
        issue_side(random_key(), random_block(), 1'($urandom_range(1)));
        next_cycle();
      end
    end
    end_test("reset_in_traffic", errors_before, checks_before);
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    process::self().srandom(seed);
    $display("[aes] build with %0d data lanes, latency %0d, seed %0d", LANES, AES_LATENCY, seed);
    cycle = 0;
    errors = 0;
    checks = 0;
    passed = 0;
    failed = 0;
    next_tag = '0;
    next_side_tag = '0;
    collect_pairs = 1'b0;
    idle_inputs();
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    test_fips_vector();
    test_traffic("encrypt_full_rate", 100, 0, 0, 0);
    test_traffic("decrypt_full_rate", 100, 0, 100, 0);
    test_traffic("mixed_with_side_lane", 100, 100, 50, 50);
    test_traffic("random_gaps", 50, 50, 50, 50);
    test_side_key_round_trip();
    test_final_key_pair();
    test_reset_in_traffic();

    $display("[aes] %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
