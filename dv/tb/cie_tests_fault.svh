// Fault log, interrupt, counter, tree initialization and key-wait tests

localparam bit [31:0] IRQ_HEALTH = 32'h01;
localparam bit [31:0] IRQ_FAULT_LOGGED = 32'h02;
localparam bit [31:0] IRQ_FAULT_LOST = 32'h04;
localparam bit [31:0] IRQ_FAULT_BITS = 32'h06;
localparam bit [31:0] STATUS_HEALTH_ALARM = 32'h04;
localparam int unsigned FAULT_LOG_ENTRIES = 16;
localparam int unsigned FAULT_SETTLE_CYCLES = 32;
localparam int unsigned TRAFFIC_COUNTERS = 6;
localparam int unsigned ALL_COUNTERS = 13;
localparam int unsigned COUNT_READ = 0;
localparam int unsigned COUNT_WRITE = 1;
localparam int unsigned COUNT_ERROR = 2;
localparam int unsigned COUNT_BYPASS = 3;
localparam int unsigned COUNT_KEY_MISSES = 11;
localparam int unsigned ERROR_RUN_BEATS = 64;

function string counter_name(int unsigned counter);
  case (counter)
    0: return "CNT_READ_LINES";
    1: return "CNT_WRITE_LINES";
    2: return "CNT_ERROR_LINES";
    3: return "CNT_BYPASS_LINES";
    4: return "CNT_XTS_LINES";
    5: return "CNT_CTR_LINES";
    6: return "CNT_CTR_HITS";
    7: return "CNT_CTR_MISSES";
    8: return "CNT_META_FETCHES";
    9: return "CNT_TAG_FETCHES";
    10: return "CNT_META_WRITES";
    11: return "CNT_KEY_MISSES";
    default: return "CNT_OVERFLOWS";
  endcase
endfunction

function bit [APB_ADDR_W-1:0] counter_address(int unsigned counter);
  return REG_COUNTER_BASE + APB_ADDR_W'(4 * counter);
endfunction

// Fault log helpers

// Leave the engine time to log a fault after the response of its line
task fault_settle();
  env.wait_cycles(FAULT_SETTLE_CYCLES);
endtask

task expect_fault_count(int unsigned entries, int unsigned lost);
  bit [31:0] data;
  env.reg_read(REG_FAULT_COUNT, data);
  cie_report::check(data == {16'(lost), 11'd0, 5'(entries)}, $sformatf(
                    "FAULT_COUNT %08h: %0d entries and %0d lost, expected %0d and %0d",
                    data,
                    data[4:0],
                    data[31:16],
                    entries,
                    lost
                    ));
endtask

function string fault_text(cie_reg_model::fault_t fault);
  return $sformatf(
      "line %09h ID %02h slot %0d write %0d type %0d",
      fault.line,
      fault.id,
      fault.slot,
      fault.write,
      fault.kind
  );
endfunction

task read_fault(output bit [31:0] data0, output bit [31:0] data1);
  env.reg_read(REG_FAULT_DATA0, data0);
  env.reg_read(REG_FAULT_DATA1, data1);
endtask

// Check the oldest entry field by field, then pop it
task pop_fault(cie_reg_model::fault_t expected);
  bit [31:0] data0;
  bit [31:0] data1;
  read_fault(data0, data1);
  cie_report::check(data0 == cie_reg_model::fault_data0(expected
                    ) && data1 == cie_reg_model::fault_data1(expected), $sformatf(
                    "oldest fault reads DATA1 %08h DATA0 %08h, expected %08h %08h (%s)",
                    data1,
                    data0,
                    cie_reg_model::fault_data1(
                        expected
                    ),
                    cie_reg_model::fault_data0(
                        expected
                    ),
                    fault_text(
                        expected
                    )
                    ));
  env.reg_write(REG_FAULT_POP, 32'h1);
endtask

// Pop an entry that must be one of a set, each at most once
task pop_fault_from(ref cie_reg_model::fault_t expected[$]);
  bit [31:0] data0;
  bit [31:0] data1;
  int found = -1;
  read_fault(data0, data1);
  foreach (expected[index]) begin
    if (data0 == cie_reg_model::fault_data0(
            expected[index]
        ) && data1 == cie_reg_model::fault_data1(
            expected[index]
        )) begin
      found = index;
    end
  end
  cie_report::check(
      found >= 0, $sformatf(
      "fault entry DATA1 %08h DATA0 %08h is none of the %0d expected", data1, data0, expected.size()
      ));
  if (found >= 0) expected.delete(found);
  env.reg_write(REG_FAULT_POP, 32'h1);
endtask

task expect_empty_log(int unsigned lost);
  expect_fault_count(0, lost);
  env.reg_expect(REG_FAULT_DATA0, 32'd0);
  env.reg_expect(REG_FAULT_DATA1, 32'd0);
endtask

// IRQ_STATUS bits under the mask, and ime_irq_o against IRQ_STATUS and IRQ_ENABLE
task expect_irq(bit [31:0] expected, bit [31:0] mask);
  bit [31:0] status;
  bit [31:0] enable;
  bit level;
  env.reg_read(REG_IRQ_STATUS, status);
  env.reg_read(REG_IRQ_ENABLE, enable);
  cie_report::check((status & mask) == (expected & mask), $sformatf(
                    "IRQ_STATUS %08h, expected %08h under mask %08h", status, expected, mask));
  env.wait_cycles(2);
  level = (status & enable & 32'h7F) != 0;
  cie_report::check(
      cie_irq_line::level == level, $sformatf(
      "ime_irq_o %0d with IRQ_STATUS %08h and IRQ_ENABLE %08h", cie_irq_line::level, status, enable
      ));
endtask

// One memory error on one line, and its fault entry at the tail of the log
task memory_fault(string what, bit write, bit partial, addr_t address, bit [1:0] resp, bit [7:0] id,
                  ref cie_reg_model::fault_t expected[$], input int unsigned lost = 0);
  line_addr_t line = line_of(address);
  cie_axi_txn txn;
  cie_report::info($sformatf("%s %s on line %09h, ID %02h", what, resp_name(resp), line, id));
  if (write) begin
    // both errors, so that the read of a partial XTS write fails and the line stays unwritten
    dram.write_error[line] = resp;
    if (partial) dram.read_error[line] = resp;
    txn = llc.write(id, address);
    if (partial) txn.wstrb[0][0] = 1'b0;
  end else begin
    dram.read_error[line] = resp;
    txn = llc.read(id, address);
  end
  env.wait_idle();
  dram.read_error.delete(line);
  dram.write_error.delete(line);
  fault_settle();
  expected.push_back(env.regs.fault_entry(line, id, write, cie_reg_model::FAULT_DATA_MEMORY));
  expect_fault_count(expected.size(), lost);
endtask

// Tests

task fault_log_mem_errors();
  bit [31:0] page = 32'(TEST_BASE >> PAGE_OFFSET_W);
  addr_t bypass_base = TEST_BASE;
  addr_t xts_base = TEST_BASE + PAGE_BYTES;
  cie_reg_model::fault_t expected[$];

  cie_report::info("bypass page under key ID 0 and an XTS page under key 1");
  xts_keys(2);
  env.set_region(0, page + 1, page + 1, POLICY_XTS, 8'd1);
  fill_lines(xts_base, 8);
  expect_empty_log(0);
  env.reg_write(REG_IRQ_ENABLE, IRQ_FAULT_LOGGED);
  expect_irq(32'd0, IRQ_FAULT_BITS);

  memory_fault("bypass read", 1'b0, 1'b0, line_address(bypass_base, 0), AXI_RESP_SLVERR, 8'h11,
               expected);
  expect_irq(IRQ_FAULT_LOGGED, IRQ_FAULT_BITS);

  cie_report::info("interrupt line follows the enable");
  env.reg_write(REG_IRQ_ENABLE, IRQ_FAULT_LOST);
  expect_irq(IRQ_FAULT_LOGGED, IRQ_FAULT_BITS);
  env.reg_write(REG_IRQ_ENABLE, IRQ_FAULT_LOGGED | IRQ_FAULT_LOST);
  expect_irq(IRQ_FAULT_LOGGED, IRQ_FAULT_BITS);

  cie_report::info("fault logged bit cleared by writing one");
  env.reg_write(REG_IRQ_STATUS, IRQ_FAULT_LOST);
  expect_irq(IRQ_FAULT_LOGGED, IRQ_FAULT_BITS);
  env.reg_write(REG_IRQ_STATUS, IRQ_FAULT_LOGGED);
  expect_irq(32'd0, IRQ_FAULT_BITS);

  memory_fault("bypass read", 1'b0, 1'b0, line_address(bypass_base, 1), AXI_RESP_DECERR, 8'h22,
               expected);
  expect_irq(IRQ_FAULT_LOGGED, IRQ_FAULT_BITS);
  env.reg_write(REG_IRQ_STATUS, IRQ_FAULT_LOGGED);
  memory_fault("bypass write", 1'b1, 1'b0, line_address(bypass_base, 2), AXI_RESP_SLVERR, 8'h33,
               expected);
  memory_fault("bypass partial write", 1'b1, 1'b1, line_address(bypass_base, 3), AXI_RESP_DECERR,
               8'h44, expected);
  memory_fault("XTS read", 1'b0, 1'b0, line_address(xts_base, 0), AXI_RESP_DECERR, 8'h55, expected);
  memory_fault("XTS write", 1'b1, 1'b0, line_address(xts_base, 1), AXI_RESP_SLVERR, 8'h66,
               expected);
  memory_fault("XTS partial write", 1'b1, 1'b1, line_address(xts_base, 2), AXI_RESP_SLVERR, 8'h77,
               expected);
  memory_fault("XTS read", 1'b0, 1'b0, line_address(xts_base, 3), AXI_RESP_SLVERR, 8'hFE, expected);
  expect_irq(IRQ_FAULT_LOGGED, IRQ_FAULT_BITS);

  cie_report::info("entries pop oldest first");
  for (int index = 0; index < expected.size(); index++) begin
    pop_fault(expected[index]);
    expect_fault_count(expected.size() - index - 1, 0);
  end
  expect_empty_log(0);

  cie_report::info("pop of an empty log, and the logged bit stays until cleared");
  env.reg_write(REG_FAULT_POP, 32'h1);
  expect_empty_log(0);
  expect_irq(IRQ_FAULT_LOGGED, IRQ_FAULT_BITS);
  env.reg_write(REG_IRQ_STATUS, IRQ_FAULT_BITS);
  expect_irq(32'd0, IRQ_FAULT_BITS);

  cie_report::info("XTS lines without errors read back");
  read_lines(xts_base, 8);
  expect_empty_log(0);
endtask

task fault_log_overflow();
  int unsigned total = FAULT_LOG_ENTRIES + 4;
  int unsigned together = FAULT_LOG_ENTRIES + 8;
  cie_reg_model::fault_t expected[$];
  cie_reg_model::fault_t pending[$];
  addr_t base;

  env.reg_write(REG_IRQ_ENABLE, IRQ_FAULT_LOST);

  cie_report::info($sformatf("%0d read errors one after another", total));
  for (int index = 0; index < int'(total); index++) begin
    addr_t address = line_address(TEST_BASE, index);
    bit [7:0] id = random_id();
    dram.read_error[line_of(address)] = (index % 2) ? AXI_RESP_DECERR : AXI_RESP_SLVERR;
    void'(llc.read(id, address));
    env.wait_idle();
    fault_settle();
    expected.push_back(env.regs.fault_entry(
                       line_of(address), id, 1'b0, cie_reg_model::FAULT_DATA_MEMORY));
    if (index < int'(FAULT_LOG_ENTRIES)) expect_fault_count(index + 1, 0);
    else expect_fault_count(FAULT_LOG_ENTRIES, index + 1 - FAULT_LOG_ENTRIES);
    if (index == int'(FAULT_LOG_ENTRIES) - 1) expect_irq(IRQ_FAULT_LOGGED, IRQ_FAULT_BITS);
    if (index == int'(FAULT_LOG_ENTRIES)) expect_irq(IRQ_FAULT_BITS, IRQ_FAULT_BITS);
  end
  dram.read_error.delete();

  cie_report::info("the sixteen oldest are kept and the lost count stays after the pops");
  for (int index = 0; index < int'(FAULT_LOG_ENTRIES); index++) pop_fault(expected[index]);
  expect_empty_log(total - FAULT_LOG_ENTRIES);
  expect_irq(IRQ_FAULT_BITS, IRQ_FAULT_BITS);

  cie_report::info("lost count cleared through FAULT_POP bit 1");
  env.reg_write(REG_FAULT_POP, 32'h2);
  expect_empty_log(0);
  env.reg_write(REG_IRQ_STATUS, IRQ_FAULT_BITS);
  expect_irq(32'd0, IRQ_FAULT_BITS);

  cie_report::info($sformatf("%0d read errors in flight together", together));
  base = line_address(TEST_BASE, 64);
  for (int index = 0; index < int'(together); index++) begin
    addr_t address = line_address(base, index);
    bit [7:0] id = random_id(16);
    dram.read_error[line_of(address)] = AXI_RESP_SLVERR;
    void'(llc.read(id, address));
    pending.push_back(env.regs.fault_entry(
                      line_of(address), id, 1'b0, cie_reg_model::FAULT_DATA_MEMORY));
  end
  env.wait_idle();
  dram.read_error.delete();
  fault_settle();
  expect_fault_count(FAULT_LOG_ENTRIES, together - FAULT_LOG_ENTRIES);
  expect_irq(IRQ_FAULT_BITS, IRQ_FAULT_BITS);
  for (int index = 0; index < int'(FAULT_LOG_ENTRIES); index++) pop_fault_from(pending);
  expect_empty_log(together - FAULT_LOG_ENTRIES);

  cie_report::info("a fault after the log has room again is logged");
  env.reg_write(REG_IRQ_STATUS, IRQ_FAULT_BITS);
  expected.delete();
  memory_fault("bypass read", 1'b0, 1'b0, line_address(base, 0), AXI_RESP_DECERR, 8'h5A, expected,
               together - FAULT_LOG_ENTRIES);
  expect_irq(IRQ_FAULT_LOGGED, IRQ_FAULT_BITS);
  pop_fault(expected[0]);
  env.reg_write(REG_FAULT_POP, 32'h3);
  expect_empty_log(0);
endtask

// Counters a response adds, by the rules of line runs
function void count_response(cie_axi_txn txn, ref int unsigned counts[TRAFFIC_COUNTERS]);
  int unsigned direction = txn.write ? COUNT_WRITE : COUNT_READ;
  if (txn.illegal) begin
    int unsigned runs = (txn.beats() + ERROR_RUN_BEATS - 1) / ERROR_RUN_BEATS;
    counts[direction] += runs;
    counts[COUNT_ERROR] += runs;
    return;
  end
  foreach (txn.beat_addr[beat]) begin
    line_addr_t line = line_of(txn.beat_addr[beat]);
    bit failed;
    if (beat > 0 && line == line_of(txn.beat_addr[beat-1])) continue;
    failed = env.regs.refused(line) ||
        (txn.write ? dram.write_error.exists(line) : dram.read_error.exists(line));
    counts[direction]++;
    if (failed) counts[COUNT_ERROR]++;
    if (!env.regs.access_fault(line)) counts[COUNT_BYPASS+env.regs.policy(line)]++;
  end
endfunction

task expect_counters(const ref int unsigned counts[TRAFFIC_COUNTERS]);
  bit [31:0] data;
  for (int counter = 0; counter < int'(ALL_COUNTERS); counter++) begin
    env.reg_read(counter_address(counter), data);
    if (counter < int'(TRAFFIC_COUNTERS)) begin
      cie_report::check(data == counts[counter], $sformatf(
                        "%s reads %0d, expected %0d", counter_name(counter), data, counts[counter]
                        ));
    end else if (counter == int'(COUNT_KEY_MISSES)) begin
      cie_report::info($sformatf("%s reads %0d", counter_name(counter), data));
    end else begin
      cie_report::check(data == 0, $sformatf(
                        "%s reads %0d without counter-mode lines", counter_name(counter), data));
    end
  end
endtask

// One burst that breaks a rule, a metadata line, a WRAP that visits its first line twice, or a
// random legal burst
function void counter_burst(addr_t base, int unsigned lines);
  bit write = $urandom_range(1);
  bit [AXI_ID_W-1:0] id = random_id(16);
  addr_t line = line_address(base, $urandom_range(lines - 2));
  int unsigned kind = $urandom_range(11);
  int unsigned beats = $urandom_range(16, 1);
  int unsigned wrap_beats = bad_wrap_lengths[$urandom_range(4)];
  case (kind)
    0: void'(request(write, id, line, beats, BEAT_SIZE, AXI_BURST_FIXED));
    1: void'(request(write, id, line, wrap_beats, 2, AXI_BURST_WRAP));
    2: void'(request(write, id, line, 130 + beats, 7));
    3: void'(request(write, id, line_address(CTR_AREA, $urandom_range(63)), 2 * BEATS));
    4: void'(request(write, id, line + 32, 16, 3, AXI_BURST_WRAP));
    default: void'(random_burst(write, base, lines, 16));
  endcase
endfunction

task traffic_counters();
  bit [31:0] page = 32'(TEST_BASE >> PAGE_OFFSET_W);
  int unsigned pages = 9;
  int unsigned lines = pages * PAGE_BYTES / LINE_BYTES;
  int unsigned counts[TRAFFIC_COUNTERS];
  bit [31:0] data;

  foreach (counts[counter]) counts[counter] = 0;
  env.cycle_budget = 800_000;

  cie_report::info("bypass, XTS, reserved, keyless, counter-mode and metadata lines");
  xts_keys(2);
  env.set_region(0, page + 2, page + 3, POLICY_XTS, 8'd0);
  env.set_region(1, page + 4, page + 5, POLICY_XTS, 8'd1);
  env.set_region(2, page + 6, page + 6, POLICY_RESERVED, 8'd0);
  env.set_region(3, page + 7, page + 7, POLICY_XTS, 8'd5);
  env.set_region(4, page + 8, page + 8, POLICY_CTR, 8'd0);
  env.set_area(REG_CTR_BASE_LO, CTR_AREA, 1'b1);
  expect_counters(counts);
  llc.keep_finished = 1'b1;
  fill_lines(TEST_BASE + 2 * PAGE_BYTES, 2 * 64);

  // count the fill before any line has a memory error
  foreach (llc.finished[index]) count_response(llc.finished[index], counts);
  llc.finished.delete();

  cie_report::info("memory errors on bypass and XTS lines");
  for (int index = 0; index < 6; index++) begin
    line_addr_t line = line_of(line_address(TEST_BASE, $urandom_range(5 * 64 + 63)));
    bit [1:0] resp = $urandom_range(1) ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
    dram.read_error[line]  = resp;
    dram.write_error[line] = resp;
  end

  cie_report::info("random traffic with counters read on the way");
  backpressure_on();
  for (int count = 0; count < 400; count++) begin
    counter_burst(TEST_BASE, lines);
    while (llc.ar_queue.size() + llc.aw_queue.size() > 16) env.wait_cycles(1);
    if (count % 50 == 0) env.reg_read(counter_address($urandom_range(ALL_COUNTERS - 1)), data);
  end
  env.wait_idle();

  cie_report::info("every counter after the traffic");
  foreach (llc.finished[index]) count_response(llc.finished[index], counts);
  llc.finished.delete();
  llc.keep_finished = 1'b0;
  cie_report::info($sformatf(
                   "%0d read runs, %0d write runs, %0d errors, %0d bypass, %0d XTS",
                   counts[COUNT_READ],
                   counts[COUNT_WRITE],
                   counts[COUNT_ERROR],
                   counts[COUNT_BYPASS],
                   counts[COUNT_BYPASS+1]
                   ));
  expect_counters(counts);

  cie_report::info("the fault log holds the memory errors, popped to the end");
  env.reg_read(REG_FAULT_COUNT, data);
  cie_report::check(data[4:0] != 0, "no fault logged after memory errors");
  while (data[4:0] != 0) begin
    bit [31:0] data0;
    bit [31:0] data1;
    read_fault(data0, data1);
    cie_report::check(
        data1[31] && data1[27:24] == 4'd6 && dram.read_error.exists({data1[7:0], data0[31:6]}),
        $sformatf(
        "fault entry %08h %08h, expected a data memory error on an error line", data1, data0));
    env.reg_write(REG_FAULT_POP, 32'h3);
    env.reg_read(REG_FAULT_COUNT, data);
  end
  dram.read_error.delete();
  dram.write_error.delete();

  cie_report::info("reset clears every counter");
  env.reset();
  foreach (counts[counter]) counts[counter] = 0;
  expect_counters(counts);
  expect_empty_log(0);
endtask

// Tree initialization

task wait_status(bit [31:0] mask, bit [31:0] expected, string what, int unsigned cycles);
  bit [31:0] data;
  env.poll(REG_STATUS, mask, expected, what, cycles, data);
endtask

// Load the tree key and wait for it, KEY_VALID holds no bit for the tree slot
task load_tree_key();
  env.load_key(KEY_IDS, cie_env::random_key(), 1'b0);
  wait_status(STATUS_KEY_BUSY, 32'd0, "LOAD of the tree key", 20_000);
  env.reg_expect(REG_KEY_STATUS, {16'd0, 8'(KEY_IDS), 8'h01}, 32'h0000_FF05);
endtask

task expect_ctr_valid(bit [31:0] expected);
  env.reg_expect(REG_KEY_CTR_VALID_LO, expected);
  env.reg_expect(REG_KEY_CTR_VALID_HI, 32'd0);
endtask

task tree_init_control();
  bit [31:0] page = 32'(TEST_BASE >> PAGE_OFFSET_W);
  addr_t xts_base = TEST_BASE + PAGE_BYTES;
  bit [31:0] status;
  bit seen_busy;

  env.cycle_budget = 600_000;

  cie_report::info("TREE_CMD refused without the areas and before startup");
  env.reg_write(REG_TREE_CMD, 32'h1, 1'b1);
  env.set_area(REG_CTR_BASE_LO, CTR_AREA, 1'b1);
  env.set_area(REG_TAG_BASE_LO, TAG_AREA, 1'b1);
  env.set_area(REG_TREE_BASE_LO, TREE_AREA, 1'b0);
  env.set_area(REG_PROT_BASE_LO, PROT_WINDOW, 1'b1);
  env.reg_read(REG_STATUS, status);
  cie_report::check(!status[3], $sformatf("STATUS %08h: startup done right after reset", status));
  env.reg_write(REG_TREE_CMD, 32'h1, 1'b1);
  env.set_area(REG_TREE_BASE_LO, TREE_AREA, 1'b1);
  env.reg_write(REG_TREE_CMD, 32'h1, 1'b1);
  env.reg_write(REG_TREE_CMD, 32'h0);

  cie_report::info("data keys loaded before the tree is ready have no counter-mode key");
  xts_keys(2);
  env.reg_expect(REG_KEY_VALID_LO, 32'h3, 32'h3);
  expect_ctr_valid(32'd0);
  env.set_region(0, page + 1, page + 1, POLICY_XTS, 8'd0);
  env.set_region(1, page + 2, page + 2, POLICY_XTS, 8'd1);
  fill_lines(xts_base, 2 * 64);
  read_lines(xts_base, 2 * 64);

  cie_report::info("TREE_CMD sets tree_init_busy, then tree_ready");
  env.reg_write(REG_TREE_CMD, 32'h1);
  env.reg_read(REG_STATUS, status);
  seen_busy = status[5];
  cie_report::check(status[5] || status[0], $sformatf(
                    "STATUS %08h: neither tree_init_busy nor tree_ready after TREE_CMD", status));
  wait_status(STATUS_TREE_READY | STATUS_TREE_INIT_BUSY | STATUS_TREE_FAILED, STATUS_TREE_READY,
              "first tree initialization", 20_000);
  cie_report::info($sformatf(
                   "tree_init_busy %s seen on the first read", seen_busy ? "was" : "was not"));
  env.reg_write(REG_CTR_BASE_LO, {CTR_AREA[31:1], 1'b1}, 1'b1);
  env.reg_expect(REG_KEY_VALID_LO, 32'h3, 32'h3);
  expect_ctr_valid(32'd0);
  env.reg_expect(REG_KEY_STATUS, 32'd0, 32'h1);

  cie_report::info("tree key and a data key loaded on the ready tree");
  load_tree_key();
  env.load_key(1, masters[1]);
  expect_ctr_valid(32'h2);
  read_lines(xts_base, 2 * 64);

  cie_report::info(
      "health alarm, then a tree slot zeroize whose initialization waits for its epoch");
  cie_entropy::stuck_value = $urandom_range(1);
  cie_entropy::stuck = 1'b1;
  wait_status(STATUS_HEALTH_ALARM, STATUS_HEALTH_ALARM, "health alarm", 20_000);
  env.reg_write(REG_TREE_CMD, 32'h1, 1'b1);
  env.reg_write(REG_KEY_CMD, key_command(KEY_OP_ZEROIZE, KEY_IDS));
  wait_status(STATUS_TREE_INIT_BUSY, STATUS_TREE_INIT_BUSY, "tree_init_busy after the zeroize",
              2_000);

  cie_report::info("refusals and key state while the initialization runs");
  env.load_key(2, cie_env::random_key(), 1'b0, 1'b1);
  env.reg_write(REG_TREE_CMD, 32'h1, 1'b1);
  env.reg_expect(REG_KEY_VALID_LO, 32'h3, 32'h7);
  expect_ctr_valid(32'd0);
  env.reg_expect(REG_KEY_STATUS, 32'd0, 32'h1);
  env.reg_expect(REG_STATUS, STATUS_TREE_INIT_BUSY | STATUS_HEALTH_ALARM,
                 STATUS_TREE_INIT_BUSY | STATUS_KEY_BUSY | STATUS_HEALTH_ALARM);

  // No session key survives the new epoch, so XTS lines may wait through the alarm for their
  // pairs. The limit is raised so that they wait instead of failing.
  cie_report::info("bypass traffic through the initialization");
  random_phase(60, TEST_BASE + 8 * PAGE_BYTES, 64, 16);
  cie_report::info("XTS requests queued during the initialization");
  env.reg_write(REG_KEY_WAIT_LIMIT, 32'd1_000_000);
  for (int line = 0; line < 2 * 64; line += 3) begin
    void'(llc.read(random_id(16), line_address(xts_base, line)));
  end
  for (int line = 0; line < 2 * 64; line += 5) begin
    cie_axi_txn txn = llc.write(random_id(16), line_address(xts_base, line));
    line_t value = line_pattern(line_of(line_address(xts_base, line)));
    for (int beat = 0; beat < BEATS; beat++) txn.wdata[beat] = value[beat*DATA_W+:DATA_W];
  end
  env.wait_cycles(1_000);
  env.reg_expect(REG_STATUS, STATUS_TREE_INIT_BUSY, STATUS_TREE_INIT_BUSY);

  cie_report::info("alarm cleared, the initialization ends and the XTS requests complete");
  cie_entropy::stuck = 1'b0;
  env.reg_write(REG_HEALTH_CTRL, 32'h1);
  env.reg_write(REG_IRQ_STATUS, IRQ_HEALTH);
  wait_status(STATUS_HEALTH_ALARM | STATUS_STARTUP_DONE, STATUS_STARTUP_DONE,
              "reseed after the alarm clear", 50_000);
  wait_status(STATUS_TREE_READY | STATUS_TREE_INIT_BUSY | STATUS_TREE_FAILED, STATUS_TREE_READY,
              "tree initialization after the alarm", 20_000);
  env.wait_idle();
  expect_empty_log(0);

  cie_report::info("XTS data reads back across the initialization");
  read_lines(xts_base, 2 * 64);
  check_ciphertext(xts_base, 0);
  check_ciphertext(xts_base + PAGE_BYTES, 1);
  env.reg_expect(REG_KEY_VALID_LO, 32'h3, 32'h7);
  expect_ctr_valid(32'd0);
  env.reg_expect(REG_KEY_STATUS, 32'd0, 32'h1);

  cie_report::info("TREE_CMD refused while a LOAD runs");
  masters[2] = cie_env::random_key();
  env.load_key(2, masters[2], 1'b0);
  env.reg_write(REG_TREE_CMD, 32'h1, 1'b1);
  env.wait_key(2);
  expect_ctr_valid(32'h4);
  load_tree_key();
endtask

// The tree slot zeroize of tree_slot_zeroize_starts_init ends once the DRBG is seeded
task tree_slot_init_completes();
  cie_report::info("LOAD and TREE_CMD refused while the initialization waits");
  env.load_key(0, cie_env::random_key(), 1'b0, 1'b1);
  env.reg_write(REG_TREE_CMD, 32'h1, 1'b1);
  env.reg_expect(REG_STATUS, STATUS_TREE_INIT_BUSY, STATUS_TREE_INIT_BUSY | STATUS_TREE_READY);

  cie_report::info("the initialization ends once the DRBG is seeded");
  env.start_entropy();
  wait_status(STATUS_TREE_READY | STATUS_TREE_INIT_BUSY | STATUS_TREE_FAILED, STATUS_TREE_READY,
              "tree initialization after seeding", 20_000);
  expect_no_keys();
  load_tree_key();
endtask

// Counters of refused counter-mode runs

localparam int unsigned COUNT_CTR = 5;
localparam int unsigned REFUSAL_SETTLE_CYCLES = 4;
localparam int unsigned REFUSAL_ANSWER_CYCLES = 5_000;
localparam int unsigned REFUSAL_HOLD_CYCLES = 5_000;
localparam bit [3:0] FAULT_WRITE_BACK = 4'd5;

// second metadata layout, each area aligned to its own size in both builds
localparam addr_t SECOND_CTR_AREA = 40'h01_0000_0000;
localparam addr_t SECOND_TAG_AREA = 40'h02_0000_0000;
localparam addr_t SECOND_TREE_AREA = 40'h01_4000_0000;
localparam addr_t SECOND_PROT_WINDOW = 40'h40_0000_0000;

bit [31:0] refusal_start[ALL_COUNTERS];
int unsigned refusal_expected[TRAFFIC_COUNTERS];
cie_axi_txn refusal_runs[$];
int unsigned refusal_accesses[line_addr_t];

task set_second_layout();
  env.set_area(REG_CTR_BASE_LO, SECOND_CTR_AREA, 1'b1);
  env.set_area(REG_TAG_BASE_LO, SECOND_TAG_AREA, 1'b1);
  env.set_area(REG_TREE_BASE_LO, SECOND_TREE_AREA, 1'b1);
  env.set_area(REG_PROT_BASE_LO, SECOND_PROT_WINDOW, 1'b1);
endtask

// Take the counters at the start of a group of runs
task refusal_begin(string step);
  cie_report::info(step);
  for (int counter = 0; counter < int'(ALL_COUNTERS); counter++) begin
    env.reg_read(counter_address(counter), refusal_start[counter]);
  end
  foreach (refusal_expected[counter]) refusal_expected[counter] = 0;
  refusal_runs.delete();
  refusal_accesses.delete();
endtask

// Watch a memory line that a refused run must not reach
function void refusal_watch(line_addr_t line);
  refusal_accesses[line] = dram.accesses(line);
endfunction

// One-line read or whole-line write that the rules refuse, counted from the register shadow
function cie_axi_txn refusal_request(bit write, bit [AXI_ID_W-1:0] id, addr_t address);
  line_addr_t line = line_of(address);
  cie_axi_txn txn = request(write, id, address, BEATS);
  cie_report::check(env.regs.refused(line), $sformatf(
                    "line %09h is not refused by the register shadow", line));
  refusal_runs.push_back(txn);
  refusal_watch(line);
  count_response(txn, refusal_expected);
  return txn;
endfunction

// Watch the data line, its tag slot's line and its counter block in the standard layout
function cie_axi_txn refusal_ctr_request(bit write, bit [AXI_ID_W-1:0] id, addr_t address);
  longint unsigned page = (address - PROT_WINDOW) >> PAGE_OFFSET_W;
  refusal_watch(line_of(ctr_tag_address(line_of(address))));
  refusal_watch(meta_line(0, page));
  return refusal_request(write, id, address);
endfunction

// Wait for the group's answers, then compare every counter with the runs counted
task refusal_end(string step);
  longint unsigned deadline = now_cycle() + REFUSAL_ANSWER_CYCLES;
  bit answered;
  bit [31:0] value;
  bit [31:0] added;
  do begin
    answered = 1'b1;
    foreach (refusal_runs[index]) if (refusal_runs[index].done_cycle == 0) answered = 1'b0;
    if (!answered) env.wait_cycles(1);
  end while (!answered && now_cycle() < deadline);
  cie_report::check(answered, $sformatf(
                    "%s: %0d runs not answered within %0d cycles",
                    step,
                    refusal_runs.size(),
                    REFUSAL_ANSWER_CYCLES
                    ));
  env.wait_cycles(REFUSAL_SETTLE_CYCLES);

  foreach (refusal_accesses[line]) begin
    cie_report::check(dram.accesses(line) == refusal_accesses[line], $sformatf(
                      "%s: memory line %09h accessed %0d times by refused runs",
                      step,
                      line,
                      dram.accesses(
                          line
                      ) - refusal_accesses[line]
                      ));
  end

  for (int counter = 0; counter < int'(ALL_COUNTERS); counter++) begin
    env.reg_read(counter_address(counter), value);
    added = value - refusal_start[counter];
    if (counter < int'(TRAFFIC_COUNTERS)) begin
      cie_report::check(added == refusal_expected[counter], $sformatf(
                        "%s: %s rose by %0d, expected %0d",
                        step,
                        counter_name(
                            counter
                        ),
                        added,
                        refusal_expected[counter]
                        ));
    end else if (counter == int'(COUNT_OVERFLOWS)) begin
      cie_report::check(added == 0, $sformatf(
                        "%s: %s rose by %0d without a job", step, counter_name(counter), added));
    end else begin
      cie_report::info($sformatf("%s: %s rose by %0d", step, counter_name(counter), added));
    end
  end
endtask

task ctr_tree_refusal_counts();
  bit ready;
  bit evicted;
  bit [31:0] status;
  bit [31:0] data0;
  bit [31:0] data1;
  bit [31:0] value;
  bit [31:0] page = 32'(CTR_BASE_ADDR >> PAGE_OFFSET_W);
  addr_t keyless_base = ctr_region_base(2);
  addr_t held_address = ctr_region_base(0) + 4 * PAGE_BYTES;
  addr_t failing_address;
  line_addr_t held_line = line_of(held_address);
  line_addr_t failing;
  longint unsigned reads_before;
  longint unsigned writes_before;
  int unsigned held_writes;
  cie_axi_txn held;
  env.cycle_budget = 1_500_000;
  env.stall_limit  = 20_000;

  // Tree never initialized
  cie_report::info("areas and window enabled, counter mode by default, no TREE_CMD");
  set_second_layout();
  env.reg_write(REG_DEFAULT_POLICY, 32'h0000_0002);
  refusal_begin("read and write before the tree is initialized");
  for (int counter = 0; counter < int'(ALL_COUNTERS); counter++) begin
    cie_report::check(refusal_start[counter] == 0, $sformatf(
                      "%s reads %0d after reset", counter_name(counter), refusal_start[counter]));
  end
  reads_before  = dram.read_count;
  writes_before = dram.write_count;
  void'(refusal_request(1'b0, 8'h01, SECOND_PROT_WINDOW));
  void'(refusal_request(1'b1, 8'h01, SECOND_PROT_WINDOW + LINE_BYTES));
  refusal_end("tree not ready");
  cie_report::check(dram.read_count == reads_before && dram.write_count == writes_before, $sformatf(
                    "runs refused before the tree was initialized made %0d memory reads and %0d writes",
                    dram.read_count - reads_before,
                    dram.write_count - writes_before
                    ));
  for (int counter = COUNT_META_FETCHES; counter <= COUNT_META_WRITES; counter++) begin
    env.reg_read(counter_address(counter), value);
    cie_report::check(value == 0, $sformatf(
                      "%s reads %0d with no memory access", counter_name(counter), value));
  end

  // Standard layout with a ready tree
  env.reset();
  ctr_bring_up(2, ready);
  if (!ready) return;

  cie_report::info("key ID 3 never loaded, and a counter-mode region outside the window");
  env.reg_expect(key_vector(REG_KEY_CTR_VALID_LO, 3), 32'd0, key_bit(3));
  env.set_region(3, page + 2 * CTR_REGION_PAGES, page + 2 * CTR_REGION_PAGES, POLICY_CTR, 8'd3);
  env.set_region(4, 32'(TEST_BASE >> PAGE_OFFSET_W), 32'(TEST_BASE >> PAGE_OFFSET_W), POLICY_CTR,
                 8'd0);
  refusal_begin("runs without a counter-mode working key and outside the window");
  void'(refusal_ctr_request(1'b0, 8'h31, line_address(keyless_base, 3)));
  void'(refusal_ctr_request(1'b1, 8'h32, line_address(keyless_base, 4)));
  void'(refusal_request(1'b0, 8'h33, line_address(TEST_BASE, 5)));
  void'(refusal_request(1'b1, 8'h34, line_address(TEST_BASE, 6)));
  refusal_end("key and window refusals");

  // Initialization held open by a write whose memory B is held
  cie_report::info($sformatf("write to line %09h with its memory B held", held_line));
  held_writes = meta_writes(held_line);
  dram.hold_bresp[held_line] = 1'b1;
  held = ctr_write_line(8'h41, held_address, ctr_pattern(held_line, 1));
  for (int wait_count = 0; wait_count < int'(REFUSAL_HOLD_CYCLES); wait_count++) begin
    if (meta_writes(held_line) > held_writes) break;
    env.wait_cycles(1);
  end
  cie_report::check(meta_writes(held_line) > held_writes, $sformatf(
                    "held write to line %09h did not reach memory within %0d cycles",
                    held_line,
                    REFUSAL_HOLD_CYCLES
                    ));
  env.reg_write(REG_TREE_CMD, 32'h1);
  env.reg_expect(REG_STATUS, STATUS_TREE_INIT_BUSY, STATUS_TREE_INIT_BUSY);
  refusal_begin("read and write sent after the TREE_CMD write");
  void'(refusal_ctr_request(1'b0, 8'h42, line_address(ctr_region_base(0), 70)));
  void'(refusal_ctr_request(1'b1, 8'h43, line_address(ctr_region_base(1), 71)));
  refusal_end("initialization under way");
  env.reg_expect(REG_STATUS, STATUS_TREE_INIT_BUSY, STATUS_TREE_INIT_BUSY);
  cie_report::check(held.done_cycle == 0, "held write answered while its memory B was held");

  refusal_begin("memory B released, the held write completes");
  refusal_runs.push_back(held);
  refusal_expected[COUNT_WRITE]++;
  refusal_expected[COUNT_CTR]++;
  dram.hold_bresp.delete(held_line);
  refusal_end("held write");
  meta_keys = 2;
  meta_reload(ready);
  if (!ready) return;

  // Tree failed by a counter block write-back error
  path_pool_region(0);
  failing = meta_line(0, path_pool_first);
  failing_address = {failing, 6'd0};
  cie_report::info($sformatf("pool block %09h answers SLVERR on its write-back", failing));
  dram.write_error[failing] = AXI_RESP_SLVERR;
  ctr_key_open[1] = 1'b1;
  path_evict(failing, "tree failure", evicted);
  if (!evicted) return;
  env.poll(REG_STATUS, STATUS_TREE_FAILED, STATUS_TREE_FAILED, "STATUS.tree_failed", 20_000,
           status);
  env.wait_idle();
  dram.write_error.delete(failing);

  // the key slot field of a type 5 entry is not fixed, so it is shown and not checked
  fault_settle();
  read_fault(data0, data1);
  cie_report::info($sformatf("write-back fault: FAULT_DATA0 %08h FAULT_DATA1 %08h", data0, data1));
  cie_report::check(
      data0 == {failing_address[31:6], 6'd0} &&
      (data1 & 32'hFF80_FFFF) == {8'hC0 | 8'(FAULT_WRITE_BACK), 1'b0, 7'd0, 8'd0,
                                 failing_address[39:32]},
      $sformatf(
      "fault entry %08h %08h, expected internal type 5 for block %09h", data0, data1, failing));
  env.reg_write(REG_FAULT_POP, 32'h1);
  ctr_expect_log_empty("after the write-back fault");

  refusal_begin("read and write with the tree failed");
  void'(refusal_ctr_request(1'b0, 8'h51, line_address(ctr_region_base(0), 72)));
  void'(refusal_ctr_request(1'b1, 8'h52, line_address(ctr_region_base(1), 73)));
  refusal_end("tree failed");
  ctr_key_open.delete(1);
  ctr_expect_log_empty("after the refusals");
  ctr_finish();
endtask

// Key-wait limit

task key_wait_xts_alarm();
  bit [31:0] page = 32'(TEST_BASE >> PAGE_OFFSET_W);
  addr_t cached_base = TEST_BASE;
  addr_t waiting_base = TEST_BASE + PAGE_BYTES;
  int unsigned limit = 400;
  cie_axi_txn read_txn;
  cie_axi_txn write_txn;
  cie_reg_model::fault_t expected[$];
  bit [31:0] status;
  longint unsigned deadline;

  env.cycle_budget = 600_000;

  cie_report::info("key 0 in use, key 1 loaded next");
  env.start_entropy();
  masters[0] = cie_env::random_key();
  env.load_key(0, masters[0]);
  env.set_region(0, page, page, POLICY_XTS, 8'd0);
  env.set_region(1, page + 1, page + 1, POLICY_XTS, 8'd1);
  env.reg_write(REG_KEY_WAIT_LIMIT, limit);
  env.reg_write(REG_IRQ_ENABLE, IRQ_FAULT_LOGGED);
  fill_lines(cached_base, 16);

  // Raise the alarm within a few cycles of the LOAD's end with a cutoff of two, so that the
  // derivation of key 1's XTS pair cannot finish first.
  masters[1] = cie_env::random_key();
  env.load_key(1, masters[1], 1'b0);
  deadline = now_cycle() + 20_000;
  do env.reg_read(REG_STATUS, status); while (status[4] && now_cycle() < deadline);
  cie_report::check(!status[4], "LOAD of key 1 did not end");
  env.reg_write(REG_RCT_CUTOFF, 32'd2);
  cie_entropy::stuck_value = $urandom_range(1);
  cie_entropy::stuck = 1'b1;
  env.reg_expect(REG_KEY_VALID_LO, 32'h3, 32'h3);
  env.regs.key_state[1] = cie_reg_model::KEY_EITHER;
  wait_status(STATUS_HEALTH_ALARM, STATUS_HEALTH_ALARM, "health alarm", 2_000);
  env.wait_cycles(64);

  cie_report::info("key 1 requests wait for their pair through the alarm");
  llc.keep_finished = 1'b1;
  read_txn = llc.read(8'h5A, line_address(waiting_base, 0));
  write_txn = llc.write(8'hA5, line_address(waiting_base, 1));
  read_lines(cached_base, 16);
  env.wait_idle();
  llc.finished.delete();
  llc.keep_finished = 1'b0;
  cie_report::check(read_txn.done_cycle >= read_txn.accept_cycle + limit, $sformatf(
                    "key 1 read answered after %0d cycles, the limit is %0d",
                    read_txn.done_cycle - read_txn.accept_cycle,
                    limit
                    ));
  cie_report::check(write_txn.done_cycle >= write_txn.accept_cycle + limit, $sformatf(
                    "key 1 write answered after %0d cycles, the limit is %0d",
                    write_txn.done_cycle - write_txn.accept_cycle,
                    limit
                    ));
  cie_report::check(dram.accesses(line_of(line_address(waiting_base, 1))) == 0,
                    "key 1 write reached memory through the alarm");

  cie_report::info("two key-wait faults logged");
  fault_settle();
  expected.push_back(
      env.regs.fault_entry(
      line_of(line_address(waiting_base, 0)), 8'h5A, 1'b0, cie_reg_model::FAULT_KEY_WAIT));
  expected.push_back(
      env.regs.fault_entry(
      line_of(line_address(waiting_base, 1)), 8'hA5, 1'b1, cie_reg_model::FAULT_KEY_WAIT));
  expect_fault_count(2, 0);
  expect_irq(IRQ_FAULT_LOGGED, IRQ_FAULT_BITS);
  pop_fault_from(expected);
  pop_fault_from(expected);
  expect_empty_log(0);

  cie_report::info("alarm cleared and reseeded, key 1 works");
  cie_entropy::stuck = 1'b0;
  env.reg_write(REG_RCT_CUTOFF, 32'd41);
  env.reg_write(REG_HEALTH_CTRL, 32'h1);
  env.reg_write(REG_IRQ_STATUS, IRQ_HEALTH | IRQ_FAULT_LOGGED);
  wait_status(STATUS_HEALTH_ALARM | STATUS_STARTUP_DONE, STATUS_STARTUP_DONE,
              "reseed after the alarm clear", 50_000);
  env.regs.key_state[1] = cie_reg_model::KEY_READY;
  fill_lines(waiting_base, 16);
  read_lines(waiting_base, 16);
  check_ciphertext(waiting_base, 1);
  read_lines(cached_base, 16);
  expect_empty_log(0);
  expect_irq(32'd0, IRQ_FAULT_BITS);
endtask

// Register access rules of the fault log, interrupt and counter registers
task reg_access_fault_registers();
  bit [31:0] data;

  cie_report::info("fault log, interrupt and counter registers at reset");
  expect_empty_log(0);
  env.reg_expect(REG_FAULT_POP, 32'd0);
  env.reg_expect(REG_TREE_CMD, 32'd0);
  env.reg_expect(REG_HEALTH_CTRL, 32'd0);
  env.reg_expect(REG_IRQ_ENABLE, 32'd0);
  for (int counter = 0; counter < int'(ALL_COUNTERS); counter++) begin
    env.reg_expect(counter_address(counter), 32'd0);
  end

  cie_report::info("read-only fault and counter registers refuse writes");
  env.reg_write(REG_FAULT_COUNT, 32'hFFFF_FFFF, 1'b1);
  env.reg_write(REG_FAULT_DATA0, 32'hFFFF_FFFF, 1'b1);
  env.reg_write(REG_FAULT_DATA1, 32'hFFFF_FFFF, 1'b1);
  for (int counter = 0; counter < int'(ALL_COUNTERS); counter++) begin
    env.reg_write(counter_address(counter), 32'h1, 1'b1);
    env.reg_expect(counter_address(counter), 32'd0);
  end
  env.reg_read(REG_COUNTER_BASE + 2, data, 1'b1);
  expect_empty_log(0);

  cie_report::info("IRQ_ENABLE keeps seven bits, IRQ_STATUS clears by writing one");
  env.reg_write(REG_IRQ_ENABLE, 32'hFFFF_FFFF);
  env.reg_expect(REG_IRQ_ENABLE, 32'h7F);
  env.reg_write(REG_IRQ_ENABLE, 32'h0000_0015, 1'b0, 4'b0001);
  env.reg_expect(REG_IRQ_ENABLE, 32'h15);
  env.reg_write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
  expect_irq(32'd0, 32'h1E);
  env.reg_write(REG_IRQ_ENABLE, 32'd0);
  expect_irq(32'd0, 32'h1E);

  cie_report::info("FAULT_POP and TREE_CMD writes on an idle engine");
  env.reg_write(REG_FAULT_POP, 32'h3);
  env.reg_write(REG_FAULT_POP, 32'hFFFF_FFFF);
  expect_empty_log(0);
  env.reg_write(REG_TREE_CMD, 32'd0);
  env.reg_write(REG_TREE_CMD, 32'h1, 1'b1);
  env.reg_expect(REG_STATUS, 32'd0, STATUS_TREE_READY | STATUS_TREE_INIT_BUSY);
endtask
