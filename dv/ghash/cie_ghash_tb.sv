// GHASH unit testbench

module cie_ghash_tb;
  import cie_pkg::*;

  localparam int unsigned MULTS = GHASH_MULTS;
  localparam int unsigned LINE_BLOCKS = 4;
  localparam int unsigned OPS_PER_LINE = LINE_BLOCKS / MULTS;
  localparam int unsigned TOP_POWER = LINE_BLOCKS + 1;
  localparam int unsigned SIDE_QUEUE_MAX = 8;
  localparam int unsigned CHAINS_MAX = 4;
  localparam int unsigned DRAIN_LIMIT = 1000;

  // GCM unit element, x^0 in the first bit of byte 0
  localparam block_t GCM_ONE = 128'h8000_0000_0000_0000_0000_0000_0000_0000;
  localparam block_t ALL_ONES = '1;
  // length block of a 64-byte AAD and an empty ciphertext, bit counts
  localparam block_t LENGTH_BLOCK = {64'd512, 64'd0};

  // The Galois/Counter Mode of Operation (GCM), test case 2
  localparam block_t SPEC_H = 128'h66e94bd4ef8a2c3b884cfa59ca342b2e;
  localparam block_t SPEC_CIPHER = 128'h0388dace60b6a392f328c2b971b2fe78;
  localparam block_t SPEC_LENGTH = {64'd0, 64'd128};
  localparam block_t SPEC_GHASH = 128'hf38cbb1ad69223dcc3457ae5b6b0f885;

  typedef logic [LINE_BLOCKS-1:0][127:0] line_t;
  typedef logic [95:0] iv_t;

  typedef enum {
    KIND_SUM,
    KIND_POWER,
    KIND_LENGTH,
    KIND_LINE,
    KIND_DIRECT
  } kind_e;

  typedef struct {
    ghash_req_t req;
    kind_e kind;
    block_t hash;
    int unsigned subkey;
    int unsigned index;
    int unsigned line;
    bit side;
    longint unsigned due;
  } op_t;

  // one H, its powers as the unit computed them, and L*H
  typedef struct {
    key256_t key;
    bit from_key;
    block_t power[TOP_POWER+1];
    block_t length_h;
    bit powers_done;
    bit length_done;
  } subkey_t;

  typedef struct {
    block_t expected;
    block_t sum;
    int unsigned parts;
    bit from_openssl;
  } line_state_t;

  import "DPI-C" function int cie_ghash_ref_multiply(
    input  bit [127:0] x,
    input  bit [127:0] y,
    output bit [127:0] z
  );

  import "DPI-C" function int cie_ghash_ref_line(
    input  bit [127:0] h,
    input  bit [511:0] line,
    output bit [127:0] hash
  );

  import "DPI-C" function int cie_ghash_ref_hash_key(
    input  bit [255:0] key,
    output bit [127:0] h
  );

  import "DPI-C" function int cie_ghash_ref_gcm(
    input  bit [255:0] key,
    input  bit [ 95:0] iv,
    input  bit [511:0] line,
    output bit [127:0] hash
  );

  logic clk;
  logic rst_n;

  logic trk_ghash_valid;
  ghash_req_t trk_ghash_req;
  logic side_ghash_valid;
  logic ghash_side_ready;
  ghash_req_t side_ghash_req;
  logic ghash_client_valid;
  ghash_result_t ghash_client_result;

  cie_ghash u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .trk_ghash_valid_i(trk_ghash_valid),
      .trk_ghash_req_i(trk_ghash_req),
      .side_ghash_valid_i(side_ghash_valid),
      .ghash_side_ready_o(ghash_side_ready),
      .side_ghash_req_i(side_ghash_req),
      .ghash_client_valid_o(ghash_client_valid),
      .ghash_client_result_o(ghash_client_result)
  );

  longint unsigned cycle;
  int unsigned errors;
  int unsigned checks;
  int unsigned passed;
  int unsigned failed;
  logic [GHASH_TAG_W-1:0] next_tag;
  int unsigned next_line;
  bit edge_mode;

  op_t data_queue[$];
  op_t side_queue[$];
  op_t expected[$];
  subkey_t subkeys[$];
  line_state_t lines[int unsigned];
  block_t direct_results[logic [GHASH_TAG_W-1:0]];

  int unsigned line_checks;
  int unsigned starved_cycles;
  int unsigned side_grants;
  int unsigned data_ops;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // run control
  localparam string UNIT_NAME = "ghash";
  localparam int unsigned ERROR_LIMIT = 200;
  localparam int unsigned ERRORS_SHOWN = 10;
  localparam longint unsigned CYCLE_LIMIT = 2_000_000;

  `include "cie_unit_run.svh"

  // reference wrappers

  function automatic block_t ref_multiply(block_t x, block_t y);
    bit [127:0] z;
    void'(cie_ghash_ref_multiply(x, y, z));
    return z;
  endfunction

  function automatic block_t ref_line(block_t h, line_t line);
    bit [127:0] hash;
    void'(cie_ghash_ref_line(h, line, hash));
    return hash;
  endfunction

  function automatic block_t ref_hash_key(key256_t key);
    bit [127:0] h;
    if (cie_ghash_ref_hash_key(key, h) != 0) begin
      fail("OpenSSL AES-256-ECB failed");
    end
    return h;
  endfunction

  function automatic block_t ref_gcm(key256_t key, iv_t iv, line_t line);
    bit [127:0] hash;
    if (cie_ghash_ref_gcm(key, iv, line, hash) != 0) begin
      fail("OpenSSL AES-256-GCM failed");
    end
    return hash;
  endfunction

  // sum of products and addend by Algorithm 1
  function automatic block_t ref_request(ghash_req_t req);
    block_t sum;
    sum = req.addend;
    for (int unsigned mult = 0; mult < MULTS; mult++) begin
      sum ^= ref_multiply(req.pair[mult].block, req.pair[mult].power);
    end
    return sum;
  endfunction

  // random values, with edge values half the time in edge mode

  function automatic block_t random_block();
    block_t value;
    int unsigned pick;
    value = {$urandom(), $urandom(), $urandom(), $urandom()};
    if (edge_mode) begin
      pick = $urandom_range(7);
      case (pick)
        0: value = '0;
        1: value = ALL_ONES;
        2: value = GCM_ONE;
        3: value = 128'h1;
        default: ;
      endcase
    end
    return value;
  endfunction

  function automatic block_t random_words();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  function automatic key256_t random_key();
    return {random_words(), random_words()};
  endfunction

  // op builders

  function automatic op_t new_op(kind_e kind, bit side);
    op_t op;
    op.req = '0;
    op.req.tag = next_tag;
    op.kind = kind;
    op.side = side;
    op.subkey = 0;
    op.index = 0;
    op.line = 0;
    op.due = 0;
    next_tag++;
    return op;
  endfunction

  function automatic op_t random_sum_op(bit side);
    op_t op;
    op = new_op(KIND_SUM, side);
    for (int unsigned mult = 0; mult < MULTS; mult++) begin
      op.req.pair[mult].block = random_block();
      op.req.pair[mult].power = random_block();
    end
    op.req.addend = ($urandom_range(1) == 0) ? random_block() : '0;
    op.hash = ref_request(op.req);
    return op;
  endfunction

  // one product on the side port for a subkey's H powers or L*H
  function automatic op_t product_op(kind_e kind, int unsigned subkey, int unsigned index,
                                     block_t block);
    op_t op;
    op = new_op(kind, 1'b1);
    op.req.pair[0].block = block;
    op.req.pair[0].power = subkeys[subkey].power[1];
    op.subkey = subkey;
    op.index = index;
    op.hash = ref_request(op.req);
    return op;
  endfunction

  // Start a subkey and its H-power chain. H comes from a random key through
  // OpenSSL, or is given for the edge cases.
  function automatic void start_subkey(bit from_key, block_t h);
    subkey_t subkey;
    int unsigned index;
    subkey.key = random_key();
    subkey.from_key = from_key;
    for (int unsigned power = 0; power <= TOP_POWER; power++) begin
      subkey.power[power] = 'x;
    end
    subkey.power[1] = from_key ? ref_hash_key(subkey.key) : h;
    subkey.length_h = 'x;
    subkey.powers_done = 1'b0;
    subkey.length_done = 1'b0;
    subkeys.push_back(subkey);
    index = subkeys.size() - 1;
    side_queue.push_back(product_op(KIND_POWER, index, 2, subkey.power[1]));
    side_queue.push_back(product_op(KIND_LENGTH, index, 0, LENGTH_BLOCK));
  endfunction

  function automatic bit subkey_ready(int unsigned subkey);
    return subkeys[subkey].powers_done && subkeys[subkey].length_done;
  endfunction

  function automatic int unsigned chains_running();
    int unsigned running;
    running = 0;
    foreach (subkeys[subkey]) begin
      if (!subkey_ready(subkey)) begin
        running++;
      end
    end
    return running;
  endfunction

  // Queue one line as data port ops. Pair m of op j holds block j * MULTS + m
  // times H^(5 - block), and the first op carries L*H.
  function automatic void queue_line(int unsigned subkey);
    line_t line;
    iv_t iv;
    line_state_t state;
    op_t op;
    for (int unsigned block = 0; block < LINE_BLOCKS; block++) begin
      line[LINE_BLOCKS-1-block] = random_block();
    end
    iv = {$urandom(), $urandom(), $urandom()};
    state.from_openssl = subkeys[subkey].from_key;
    state.expected = state.from_openssl ? ref_gcm(subkeys[subkey].key, iv, line) :
        ref_line(subkeys[subkey].power[1], line);
    state.sum = '0;
    state.parts = 0;
    lines[next_line] = state;
    for (int unsigned part = 0; part < OPS_PER_LINE; part++) begin
      op = new_op(KIND_LINE, 1'b0);
      for (int unsigned mult = 0; mult < MULTS; mult++) begin
        op.req.pair[mult].block = line[LINE_BLOCKS-1-(part*MULTS+mult)];
        op.req.pair[mult].power = subkeys[subkey].power[TOP_POWER-(part*MULTS+mult)];
      end
      op.req.addend = (part == 0) ? subkeys[subkey].length_h : '0;
      op.hash = ref_request(op.req);
      op.subkey = subkey;
      op.line = next_line;
      data_queue.push_back(op);
    end
    next_line++;
  endfunction

  // queue a line for a random ready subkey, or a random sum without one
  function automatic void queue_data_work(int unsigned line_percent);
    int unsigned ready[$];
    foreach (subkeys[subkey]) begin
      if (subkey_ready(subkey)) begin
        ready.push_back(subkey);
      end
    end
    if (ready.size() != 0 && $urandom_range(99) < line_percent) begin
      queue_line(ready[$urandom_range(ready.size()-1)]);
    end else begin
      data_queue.push_back(random_sum_op(1'b0));
    end
  endfunction

  // The unit may refuse the side port in the first cycle out of reset.
  bit reset_seen_q = 1'b1;

  always @(posedge clk) begin
    reset_seen_q <= !rst_n;
  end

  // accept ops at the clock edge, in the unit's own order
  always @(posedge clk) begin
    if (rst_n) begin
      if (trk_ghash_valid && ghash_side_ready) begin
        fail("side port ready while the data port is valid");
      end
      if (side_ghash_valid && trk_ghash_valid) begin
        starved_cycles++;
      end
      if (trk_ghash_valid) begin
        accept(data_queue.pop_front());
        data_ops++;
      end else if (side_ghash_valid) begin
        if (ghash_side_ready) begin
          accept(side_queue.pop_front());
          side_grants++;
        end else if (!reset_seen_q) begin
          fail("side request refused in a cycle without a data op");
        end
      end
    end
  end

  function automatic void accept(op_t op);
    op.due = cycle + longint'(GHASH_LATENCY);
    expected.push_back(op);
  endfunction

  // check results at the falling edge

  always @(negedge clk) begin
    if (!rst_n) begin
      if (ghash_client_valid) begin
        fail("result valid in reset");
      end
    end else begin
      check_result();
    end
  end

  function automatic void check_result();
    op_t op;
    if (ghash_client_valid) begin
      if (expected.size() == 0) begin
        fail($sformatf("result with tag %0h and no op", ghash_client_result.tag));
        return;
      end
      op = expected.pop_front();
      if (op.due != cycle) begin
        fail($sformatf("tag %0h due in cycle %0d", op.req.tag, op.due));
      end
      if (ghash_client_result.tag !== op.req.tag || ghash_client_result.side !== op.side) begin
        fail($sformatf(
             "result tag %0h side %b, expected tag %0h side %b",
             ghash_client_result.tag,
             ghash_client_result.side,
             op.req.tag,
             op.side
             ));
      end
      if (ghash_client_result.hash !== op.hash) begin
        fail($sformatf("tag %0h: got %h, expected %h", op.req.tag, ghash_client_result.hash, op.hash
             ));
      end
      checks++;
      use_result(op, ghash_client_result.hash);
    end else if (expected.size() != 0 && expected[0].due <= cycle) begin
      fail($sformatf("tag %0h missing", expected[0].req.tag));
      void'(expected.pop_front());
    end
  endfunction

  // feed each user with the unit's own result
  function automatic void use_result(op_t op, block_t hash);
    case (op.kind)
      KIND_POWER: begin
        subkeys[op.subkey].power[op.index] = hash;
        if (op.index < TOP_POWER) begin
          side_queue.push_back(product_op(KIND_POWER, op.subkey, op.index + 1, hash));
        end else begin
          subkeys[op.subkey].powers_done = 1'b1;
        end
      end
      KIND_LENGTH: begin
        subkeys[op.subkey].length_h = hash;
        subkeys[op.subkey].length_done = 1'b1;
      end
      KIND_LINE: begin
        lines[op.line].sum = lines[op.line].sum ^ hash;
        lines[op.line].parts++;
        if (lines[op.line].parts == OPS_PER_LINE) begin
          if (lines[op.line].sum !== lines[op.line].expected) begin
            fail($sformatf(
                 "line %0d: GHASH %h, %s gives %h",
                 op.line,
                 lines[op.line].sum,
                 lines[op.line].from_openssl ? "OpenSSL" : "Algorithm 1",
                 lines[op.line].expected
                 ));
          end
          checks++;
          line_checks++;
          lines.delete(op.line);
        end
      end
      KIND_DIRECT: begin
        direct_results[op.req.tag] = hash;
      end
      default: ;
    endcase
  endfunction

  // drive both ports for the coming edge

  task automatic drive(bit data_busy);
    trk_ghash_valid = data_busy && data_queue.size() != 0;
    trk_ghash_req   = 'x;
    if (trk_ghash_valid) begin
      trk_ghash_req = data_queue[0].req;
    end
    side_ghash_valid = side_queue.size() != 0;
    side_ghash_req   = 'x;
    if (side_ghash_valid) begin
      side_ghash_req = side_queue[0].req;
    end
  endtask

  task automatic next_cycle(bit data_busy);
    drive(data_busy);
    @(negedge clk);
  endtask

  // run with the data port idle until every op, chain and line is done
  task automatic drain();
    int unsigned waited;
    waited = 0;
    while ((data_queue.size() != 0 || side_queue.size() != 0 || expected.size() != 0
            || chains_running() != 0) && waited < DRAIN_LIMIT) begin
      next_cycle(data_queue.size() != 0);
      waited++;
    end
    next_cycle(1'b0);
    if (waited == DRAIN_LIMIT) begin
      fail("ops outstanding after drain");
    end
    if (lines.num() != 0) begin
      fail($sformatf("%0d lines without every part", lines.num()));
      lines.delete();
    end
  endtask

  task automatic begin_test(string name, output int unsigned errors_before,
                            output int unsigned checks_before);
    $display("[ghash] test %s", name);
    errors_before = errors;
    checks_before = checks;
    line_checks = 0;
    starved_cycles = 0;
    side_grants = 0;
    data_ops = 0;
  endtask

  task automatic end_test(string name, int unsigned errors_before, int unsigned checks_before);
    drain();
    $display("[ghash]   %0d data ops, %0d side ops, %0d lines, %0d cycles with a side op waiting",
             data_ops, side_grants, line_checks, starved_cycles);
    count_test(name, errors_before, checks_before);
  endtask

  // Cross-check the two references on random keys, and Algorithm 1 on the
  // GCM test case and the unit element.
  task automatic test_reference_self_check();
    int unsigned errors_before, checks_before;
    key256_t key;
    block_t h;
    line_t line;
    block_t x;
    logic [1:0][127:0] unit_products;
    begin_test("reference_self_check", errors_before, checks_before);
    for (int unsigned trial = 0; trial < 200; trial++) begin
      key = random_key();
      h   = ref_hash_key(key);
      for (int unsigned block = 0; block < LINE_BLOCKS; block++) begin
        line[block] = random_block();
      end
      if (ref_gcm(key, {$urandom(), $urandom(), $urandom()}, line) !== ref_line(h, line)) begin
        fail($sformatf("Algorithm 1 and OpenSSL disagree for key %h", key));
      end
      checks++;
      x = random_block();
      unit_products = {ref_multiply(x, GCM_ONE), ref_multiply(GCM_ONE, x)};
      if (unit_products !== {x, x} || ref_multiply(x, '0) !== '0) begin
        fail($sformatf("Algorithm 1 unit or zero product wrong for %h", x));
      end
      checks++;
    end
    x = ref_multiply(ref_multiply(SPEC_CIPHER, SPEC_H), SPEC_H);
    if ((x ^ ref_multiply(SPEC_LENGTH, SPEC_H)) !== SPEC_GHASH) begin
      fail("Algorithm 1 disagrees with GCM test case 2");
    end
    checks++;
    end_test("reference_self_check", errors_before, checks_before);
  endtask

  // one op through either port, waiting for its result
  task automatic compute(bit side, ghash_req_t req, output block_t hash);
    op_t op;
    logic [GHASH_TAG_W-1:0] tag;
    op = new_op(KIND_DIRECT, side);
    tag = op.req.tag;
    op.req = req;
    op.req.tag = tag;
    op.hash = ref_request(op.req);
    if (side) begin
      side_queue.push_back(op);
    end else begin
      data_queue.push_back(op);
    end
    while (direct_results.num() == 0) begin
      next_cycle(!side);
    end
    hash = direct_results[tag];
    direct_results.delete(tag);
  endtask

  // GCM test case 2 with H^2 and L*H from the side port and the sum from the data port
  task automatic test_gcm_spec_vector();
    int unsigned errors_before, checks_before;
    ghash_req_t req;
    block_t h_squared;
    block_t length_h;
    block_t hash;
    begin_test("gcm_spec_vector", errors_before, checks_before);
    req = '0;
    req.pair[0] = '{block: SPEC_H, power: SPEC_H};
    compute(1'b1, req, h_squared);
    req.pair[0] = '{block: SPEC_LENGTH, power: SPEC_H};
    compute(1'b1, req, length_h);
    req.pair[0] = '{block: SPEC_CIPHER, power: h_squared};
    req.addend  = length_h;
    compute(1'b0, req, hash);
    if (hash !== SPEC_GHASH) begin
      fail($sformatf("GCM test case 2: GHASH %h, expected %h", hash, SPEC_GHASH));
    end
    checks++;
    end_test("gcm_spec_vector", errors_before, checks_before);
  endtask

  // Mixed traffic. The data port runs in busy bursts of up to burst_max
  // cycles and idle gaps of up to gap_max, and the side port gets random sums
  // and new H-power chains.
  task automatic run_traffic(int unsigned cycles, int unsigned burst_max, int unsigned gap_max,
                             int unsigned line_percent, int unsigned side_sum_percent,
                             int unsigned subkey_percent);
    int unsigned phase_left;
    bit data_busy;
    phase_left = 0;
    data_busy  = 1'b0;
    for (int unsigned step = 0; step < cycles; step++) begin
      if (phase_left == 0) begin
        data_busy  = gap_max == 0 || !data_busy;
        phase_left = data_busy ? $urandom_range(burst_max, 1) : $urandom_range(gap_max, 0);
      end
      if (phase_left != 0) begin
        phase_left--;
      end
      if (data_busy && data_queue.size() == 0) begin
        queue_data_work(line_percent);
      end
      if (side_queue.size() < SIDE_QUEUE_MAX && $urandom_range(99) < side_sum_percent) begin
        side_queue.push_back(random_sum_op(1'b1));
      end
      if (chains_running() < CHAINS_MAX && $urandom_range(99) < subkey_percent) begin
        start_subkey(1'b1, '0);
      end
      next_cycle(data_busy);
    end
  endtask

  // zero, all ones and the unit element as H, blocks and powers
  task automatic test_edge_values();
    int unsigned errors_before, checks_before;
    begin_test("edge_values", errors_before, checks_before);
    edge_mode = 1'b1;
    subkeys.delete();
    start_subkey(1'b0, GCM_ONE);
    start_subkey(1'b0, '0);
    start_subkey(1'b0, ALL_ONES);
    start_subkey(1'b0, 128'h1);
    start_subkey(1'b1, '0);
    drain();
    run_traffic(3000, 20, 3, 80, 30, 0);
    edge_mode = 1'b0;
    end_test("edge_values", errors_before, checks_before);
  endtask

  // random sums on the data port in every cycle
  task automatic test_full_rate_sums();
    int unsigned errors_before, checks_before;
    begin_test("full_rate_sums", errors_before, checks_before);
    subkeys.delete();
    run_traffic(3000, 1, 0, 0, 0, 0);
    end_test("full_rate_sums", errors_before, checks_before);
  endtask

  // powers computed by the unit, then back-to-back lines under those powers
  task automatic test_unit_powers_then_lines();
    int unsigned errors_before, checks_before;
    begin_test("unit_powers_then_lines", errors_before, checks_before);
    subkeys.delete();
    for (int unsigned subkey = 0; subkey < 8; subkey++) begin
      start_subkey(1'b1, '0);
    end
    drain();
    run_traffic(2000, 1, 0, 100, 0, 0);
    end_test("unit_powers_then_lines", errors_before, checks_before);
  endtask

  // Every user at once. Side ops wait through data bursts and must be taken
  // in the first idle cycle.
  task automatic test_interleaved_users(string name, int unsigned cycles, int unsigned burst_max,
                                        int unsigned gap_max);
    int unsigned errors_before, checks_before;
    begin_test(name, errors_before, checks_before);
    subkeys.delete();
    start_subkey(1'b1, '0);
    run_traffic(cycles, burst_max, gap_max, 70, 20, 5);
    end_test(name, errors_before, checks_before);
  endtask

  // Reset in full traffic. Ops in flight must vanish, and ops in the first
  // cycle after reset must come out on time.
  task automatic test_reset_in_traffic();
    int unsigned errors_before, checks_before;
    begin_test("reset_in_traffic", errors_before, checks_before);
    for (int unsigned round = 0; round < 4; round++) begin
      subkeys.delete();
      start_subkey(1'b1, '0);
      run_traffic($urandom_range(40, 5), 4, 2, 70, 50, 20);
      #2;
      rst_n = 1'b0;
      expected.delete();
      data_queue.delete();
      side_queue.delete();
      lines.delete();
      subkeys.delete();
      repeat (3) begin
        data_queue.push_back(random_sum_op(1'b0));
        side_queue.push_back(random_sum_op(1'b1));
        next_cycle(1'b1);
      end
      data_queue.delete();
      side_queue.delete();
      rst_n = 1'b1;
      start_subkey(1'b1, '0);
      run_traffic(200, 6, 2, 70, 50, 20);
    end
    end_test("reset_in_traffic", errors_before, checks_before);
  endtask

  initial begin
    int unsigned seed;
    string seed_name;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("seed_name=%s", seed_name)) begin
      seed_name = "unnamed";
    end
    process::self().srandom(seed);
    $display("[ghash] build with %0d multipliers, latency %0d, seed %s (%0d)", MULTS,
             GHASH_LATENCY, seed_name, seed);
    cycle = 0;
    errors = 0;
    checks = 0;
    passed = 0;
    failed = 0;
    next_tag = '0;
    next_line = 0;
    edge_mode = 1'b0;
    trk_ghash_valid = 1'b0;
    trk_ghash_req = 'x;
    side_ghash_valid = 1'b0;
    side_ghash_req = 'x;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    test_reference_self_check();
    test_gcm_spec_vector();
    test_edge_values();
    test_full_rate_sums();
    test_unit_powers_then_lines();
    test_interleaved_users("interleaved_long_bursts", 20000, 40, 4);
    test_interleaved_users("interleaved_short_bursts", 10000, 3, 2);
    test_reset_in_traffic();

    $display("[ghash] %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
