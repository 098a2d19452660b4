// Register, write data and page-key cache tests

localparam int unsigned COV_RUN_QUEUE_DEPTH = 16;
localparam int unsigned COV_HELD_BURST_LINES = COV_RUN_QUEUE_DEPTH + 4;
localparam int unsigned COV_HELD_SINGLE_LINES = 4;
localparam int unsigned COV_W_HOLD_CYCLES = 400;
localparam bit [31:0] COV_SHORT_RESEED = 32'd256;
localparam int unsigned COV_TREE_SHARE = (PKC_ENTRIES >= 128) ? 16 : 8;
localparam int unsigned COV_CHURN_PAGES = PKC_ENTRIES - COV_TREE_SHARE + 8;
localparam int unsigned COV_CHURN_REREAD_PAGES = 16;

// Value a base register pair reads back after the model's base was written
function bit [31:0] cov_base_read(bit [ADDR_W-1:0] base, int unsigned size_log2, bit high);
  bit [ADDR_W-1:0] aligned = base & ~((ADDR_W'(1) << size_log2) - 1);
  if (high) return 32'(aligned[ADDR_W-1:32]);
  return {aligned[31:1], base[0]};
endfunction

// Key ID bits that exist in one half of a per-key-ID vector
function bit [31:0] cov_key_half_mask(bit high);
  int unsigned first = high ? 32 : 0;
  if (KEY_IDS <= first) return '0;
  if (KEY_IDS >= first + 32) return '1;
  return (32'd1 << (KEY_IDS - first)) - 1;
endfunction

function bit [31:0] cov_nonzero(bit [31:0] value, bit [31:0] mask);
  return ((value & mask) == 0) ? (value | 32'd1) : value;
endfunction

// Every readable register, read at reset, after writes with random values, and through a LOAD
task reg_read_every_register();
  bit [APB_ADDR_W-1:0] write_only[$] = '{REG_TREE_CMD, REG_KEY_CMD, REG_HEALTH_CTRL, REG_FAULT_POP};
  bit [APB_ADDR_W-1:0] region_last;
  bit [APB_ADDR_W-1:0] base_low[4] = '{
      REG_CTR_BASE_LO,
      REG_TAG_BASE_LO,
      REG_TREE_BASE_LO,
      REG_PROT_BASE_LO
  };
  int unsigned base_log2[4] = '{CTR_AREA_LOG2, TAG_AREA_LOG2, TREE_AREA_LOG2, PROT_WINDOW_LOG2};
  bit [31:0] value;
  bit [31:0] share0[8];
  bit [31:0] share1[8];
  key_t master;
  int unsigned slot = 1;

  region_last = REG_REGION_BASE + APB_ADDR_W'((REGIONS - 1) * REG_REGION_STRIDE);

  // reset values from the register table
  cie_report::info("reset value of every register");
  env.reg_expect(REG_DEFAULT_POLICY, 32'd0);
  env.reg_expect(REG_STATUS, 32'd0, 32'h0000_0037);
  env.reg_expect(REG_IRQ_STATUS, 32'd0);
  env.reg_expect(REG_IRQ_ENABLE, 32'd0);
  foreach (base_low[index]) begin
    env.reg_expect(base_low[index], 32'd0);
    env.reg_expect(base_low[index] + 4, 32'd0);
  end
  env.reg_expect(REG_KEY_WAIT_LIMIT, 32'd4096);
  env.reg_expect(REG_KEY_STATUS, 32'd0);
  for (int half = 0; half < 2; half++) begin
    bit [APB_ADDR_W-1:0] offset = APB_ADDR_W'(4 * half);
    env.reg_expect(REG_LOCKDOWN_EN_LO + offset, 32'd0);
    env.reg_expect(REG_KEY_VALID_LO + offset, 32'd0);
    env.reg_expect(REG_KEY_LOCKED_LO + offset, 32'd0);
    env.reg_expect(REG_KEY_BUSY_LO + offset, 32'd0);
    env.reg_expect(REG_KEY_CTR_VALID_LO + offset, 32'd0);
  end
  for (int word = 0; word < 8; word++) begin
    env.reg_expect(REG_KEY_SHARE0 + APB_ADDR_W'(4 * word), 32'd0);
    env.reg_expect(REG_KEY_SHARE1 + APB_ADDR_W'(4 * word), 32'd0);
  end
  env.reg_expect(REG_ENTROPY_CFG, 32'h0000_0808);
  env.reg_expect(REG_RCT_CUTOFF, 32'd41);
  env.reg_expect(REG_APT_CUTOFF, 32'd793);
  env.reg_expect(REG_RESEED_INTERVAL, 32'd1048576);
  env.reg_expect(REG_HEALTH_STATUS, 32'd0, 32'h0000_0003);
  env.reg_expect(REG_FAULT_COUNT, 32'd0);
  env.reg_expect(REG_FAULT_DATA0, 32'd0);
  env.reg_expect(REG_FAULT_DATA1, 32'd0);
  foreach (write_only[index]) env.reg_expect(write_only[index], 32'd0);
  for (int counter = 0; counter < 13; counter++) begin
    env.reg_expect(REG_COUNTER_BASE + APB_ADDR_W'(4 * counter), 32'd0);
  end
  for (int field = 0; field < 3; field++) begin
    env.reg_expect(REG_REGION_BASE + APB_ADDR_W'(4 * field), 32'd0);
    env.reg_expect(region_last + APB_ADDR_W'(4 * field), 32'd0);
  end

  // Keep every area disabled, so that the bypass traffic at the end meets no metadata area.
  cie_report::info("base registers read back aligned, with their enable");
  for (int round = 0; round < 4; round++) begin
    foreach (base_low[index]) begin
      env.reg_write(base_low[index] + 4, $urandom());
      env.reg_write(base_low[index], $urandom() & ~32'd1);
    end
    env.reg_expect(REG_CTR_BASE_LO, cov_base_read(env.regs.ctr_base, CTR_AREA_LOG2, 1'b0));
    env.reg_expect(REG_CTR_BASE_HI, cov_base_read(env.regs.ctr_base, CTR_AREA_LOG2, 1'b1));
    env.reg_expect(REG_TAG_BASE_LO, cov_base_read(env.regs.tag_base, TAG_AREA_LOG2, 1'b0));
    env.reg_expect(REG_TAG_BASE_HI, cov_base_read(env.regs.tag_base, TAG_AREA_LOG2, 1'b1));
    env.reg_expect(REG_TREE_BASE_LO, cov_base_read(env.regs.tree_base, TREE_AREA_LOG2, 1'b0));
    env.reg_expect(REG_TREE_BASE_HI, cov_base_read(env.regs.tree_base, TREE_AREA_LOG2, 1'b1));
    env.reg_expect(REG_PROT_BASE_LO, cov_base_read(env.regs.prot_base, PROT_WINDOW_LOG2, 1'b0));
    env.reg_expect(REG_PROT_BASE_HI, cov_base_read(env.regs.prot_base, PROT_WINDOW_LOG2, 1'b1));
  end
  foreach (base_low[index]) env.set_area(base_low[index], '0, 1'b0);
  foreach (base_low[index]) begin
    env.reg_expect(base_low[index], 32'd0);
    env.reg_expect(base_low[index] + 4, 32'd0);
  end

  cie_report::info("lockdown enables keep the bits of existing key IDs");
  for (int round = 0; round < 4; round++) begin
    bit [31:0] low = $urandom();
    bit [31:0] high = $urandom();
    env.reg_write(REG_LOCKDOWN_EN_LO, low);
    env.reg_write(REG_LOCKDOWN_EN_HI, high);
    env.reg_expect(REG_LOCKDOWN_EN_LO, low & cov_key_half_mask(1'b0));
    env.reg_expect(REG_LOCKDOWN_EN_HI, high & cov_key_half_mask(1'b1));
  end
  env.reg_write(REG_LOCKDOWN_EN_LO, 32'd0);
  env.reg_write(REG_LOCKDOWN_EN_HI, 32'd0);
  env.reg_expect(REG_LOCKDOWN_EN_LO, 32'd0);
  env.reg_expect(REG_LOCKDOWN_EN_HI, 32'd0);

  cie_report::info("other read-write registers keep their listed bits");
  for (int round = 0; round < 4; round++) begin
    bit [31:0] policy = ($urandom() & ~32'h0000_FF00) | (32'($urandom_range(KEY_IDS - 1)) << 8);
    bit [31:0] enable = $urandom();
    bit [31:0] limit = cov_nonzero($urandom(), '1);
    env.reg_write(REG_DEFAULT_POLICY, policy);
    env.reg_expect(REG_DEFAULT_POLICY, policy & 32'h0000_FF03);
    env.reg_write(REG_IRQ_ENABLE, enable);
    env.reg_expect(REG_IRQ_ENABLE, enable & 32'h0000_007F);
    env.reg_write(REG_KEY_WAIT_LIMIT, limit);
    env.reg_expect(REG_KEY_WAIT_LIMIT, limit);
  end
  env.reg_write(REG_DEFAULT_POLICY, 32'd0);
  env.reg_write(REG_IRQ_ENABLE, 32'd0);
  env.reg_write(REG_KEY_WAIT_LIMIT, 32'd4096);

  // Cutoffs stay at or above their reset values, so that no health test fails on a fair source.
  cie_report::info("health test settings keep their listed bits");
  for (int round = 0; round < 4; round++) begin
    bit [31:0] rct = ($urandom() & 32'hFFFF_0000) | 32'($urandom_range(16'hFFFF, 41));
    bit [31:0] apt = ($urandom() & 32'hFFFF_F800) | 32'($urandom_range(2047, 793));
    bit [31:0] reseed = 32'($urandom_range(32'hFFFF_FFFF, 1024));
    env.reg_write(REG_RCT_CUTOFF, rct);
    env.reg_expect(REG_RCT_CUTOFF, rct & 32'h0000_FFFF);
    env.reg_write(REG_APT_CUTOFF, apt);
    env.reg_expect(REG_APT_CUTOFF, apt & 32'h0000_07FF);
    env.reg_write(REG_RESEED_INTERVAL, reseed);
    env.reg_expect(REG_RESEED_INTERVAL, reseed);
  end
  env.reg_write(REG_ENTROPY_CFG, 32'h0000_1234, 1'b0, 4'b0001);
  env.reg_expect(REG_ENTROPY_CFG, 32'h0000_0834);
  env.reg_write(REG_ENTROPY_CFG, 32'h0000_2256, 1'b0, 4'b0010);
  env.reg_expect(REG_ENTROPY_CFG, 32'h0000_2234);
  env.reg_write(REG_ENTROPY_CFG, 32'h0000_0808);
  env.reg_write(REG_RCT_CUTOFF, 32'd41);
  env.reg_write(REG_APT_CUTOFF, 32'd793);
  env.reg_write(REG_RESEED_INTERVAL, 32'd1048576);

  // Share words are write-only, so every read returns zero. The LOAD then proves that the
  // reads left the shares as written: the unwritten XTS lines decrypt under the model's key.
  cie_report::info("key share words read as zero and still load their key");
  env.start_entropy();

  // A short reseed interval makes the DRBG reseed several times during the LOAD.
  env.reg_write(REG_RESEED_INTERVAL, COV_SHORT_RESEED);
  master = cie_env::random_key();
  for (int word = 0; word < 8; word++) begin
    share0[word] = $urandom();
    share1[word] = share0[word] ^ master[word*32+:32];
    env.reg_write(REG_KEY_SHARE0 + APB_ADDR_W'(4 * word), share0[word]);
    env.reg_write(REG_KEY_SHARE1 + APB_ADDR_W'(4 * word), share1[word]);
  end
  for (int word = 0; word < 8; word++) begin
    env.reg_expect(REG_KEY_SHARE0 + APB_ADDR_W'(4 * word), 32'd0);
    env.reg_expect(REG_KEY_SHARE1 + APB_ADDR_W'(4 * word), 32'd0);
  end
  masters[slot] = master;
  env.regs.set_key(slot, master);
  env.regs.key_state[slot] = cie_reg_model::KEY_EITHER;
  env.reg_write(REG_KEY_CMD, {22'd0, KEY_OP_LOAD, 8'(slot)});
  env.wait_key(slot);
  for (int word = 0; word < 8; word++) begin
    env.reg_expect(REG_KEY_SHARE0 + APB_ADDR_W'(4 * word), 32'd0);
    env.reg_expect(REG_KEY_SHARE1 + APB_ADDR_W'(4 * word), 32'd0);
  end
  env.reg_expect(REG_KEY_VALID_LO, (slot < 32) ? key_bit(slot) : 32'd0);
  env.reg_expect(REG_KEY_VALID_HI, (slot < 32) ? 32'd0 : key_bit(slot));
  env.reg_expect(REG_KEY_LOCKED_LO, 32'd0);
  env.reg_expect(REG_KEY_LOCKED_HI, 32'd0);

  env.reg_write(REG_RESEED_INTERVAL, 32'd1048576);
  env.reg_expect(REG_STATUS, 32'h0000_0008, 32'h0000_001C);

  cie_report::info("XTS lines under the loaded key");
  env.set_region(0, 32'(TEST_BASE >> PAGE_OFFSET_W), 32'(TEST_BASE >> PAGE_OFFSET_W), POLICY_XTS,
                 8'(slot));
  for (int field = 0; field < 3; field++) begin
    bit [31:0] expected[3] = '{
        32'(TEST_BASE >> PAGE_OFFSET_W),
        32'(TEST_BASE >> PAGE_OFFSET_W),
        cie_env::region_cfg(POLICY_XTS, 8'(slot), 1'b1)
    };
    env.reg_expect(REG_REGION_BASE + APB_ADDR_W'(4 * field), expected[field]);
  end
  read_lines(TEST_BASE, 8);
  fill_lines(TEST_BASE, 4);
  read_lines(TEST_BASE, 8);
  for (int line = 0; line < 4; line++) check_ciphertext(line_address(TEST_BASE, line), slot);
  env.reg_expect(REG_COUNTER_BASE + 12'd0, 32'd16);
  env.reg_expect(REG_COUNTER_BASE + 12'd4, 32'd4);
  env.reg_expect(REG_COUNTER_BASE + 12'd16, 32'd20);
  expect_counts(16, 4);
endtask

// AW runs pile up in the front end while the LLC holds W back
task write_data_held_back();
  addr_t burst_base = TEST_BASE;
  addr_t single_base = TEST_BASE + addr_t'(COV_HELD_BURST_LINES + 8) * LINE_BYTES;
  int unsigned writes = 0;
  longint unsigned accepted_before;

  for (int round = 0; round < 2; round++) begin
    cie_report::info($sformatf(
                     "round %0d: %0d-line burst and %0d single lines with W held",
                     round,
                     COV_HELD_BURST_LINES,
                     COV_HELD_SINGLE_LINES
                     ));
    llc.wvalid_pct = 0;
    void'(llc.write(random_id(16), burst_base, COV_HELD_BURST_LINES * BEATS));
    for (int line = 0; line < int'(COV_HELD_SINGLE_LINES); line++) begin
      void'(llc.write(random_id(16), line_address(single_base, line)));
    end
    writes += 1 + COV_HELD_SINGLE_LINES;
    accepted_before = llc.writes_done;
    env.wait_cycles(COV_W_HOLD_CYCLES);
    cie_report::check(llc.writes_done == accepted_before,
                      "a write completed before any of its W beats was sent");

    // Release W slowly in the second round, so that the queue drains beside new runs.
    llc.wvalid_pct = (round == 0) ? 100 : 30;
    env.wait_idle();
    llc.wvalid_pct = 100;
    read_lines(burst_base, COV_HELD_BURST_LINES);
    read_lines(single_base, COV_HELD_SINGLE_LINES);
  end
  expect_counts(2 * (COV_HELD_BURST_LINES + COV_HELD_SINGLE_LINES), writes);
endtask

// More counter-mode pages than the shared entries of the page-key cache hold
task ctr_page_key_churn();
  bit ready;
  bit [31:0] misses_before;
  bit [31:0] misses_after;
  env.cycle_budget = 1_500_000;
  ctr_bring_up(1, ready);
  if (!ready) return;
  env.reg_read(REG_COUNTER_BASE + 12'd44, misses_before);

  cie_report::info($sformatf("one line on each of %0d pages", COV_CHURN_PAGES));
  for (int page = 0; page < int'(COV_CHURN_PAGES); page++) begin
    addr_t address = ctr_region_base(0) + addr_t'(page) * PAGE_BYTES;
    void'(ctr_write_line(random_id(16), address, ctr_pattern(line_of(address), 0)));
    while (llc.aw_queue.size() > 8) env.wait_cycles(1);
  end
  env.wait_idle();

  // The first pages have lost their keys to the later ones.
  cie_report::info($sformatf(
                   "read back every page, then the first %0d again", COV_CHURN_REREAD_PAGES));
  for (int page = 0; page < int'(COV_CHURN_PAGES); page++) begin
    void'(ctr_read(random_id(16), ctr_region_base(0) + addr_t'(page) * PAGE_BYTES));
    while (llc.ar_queue.size() > 8) env.wait_cycles(1);
  end
  env.wait_idle();
  for (int page = 0; page < int'(COV_CHURN_REREAD_PAGES); page++) begin
    void'(ctr_read(random_id(16), ctr_region_base(0) + addr_t'(page) * PAGE_BYTES));
  end
  env.wait_idle();

  env.reg_read(REG_COUNTER_BASE + 12'd44, misses_after);
  cie_report::check(
      misses_after - misses_before >= COV_CHURN_PAGES, $sformatf(
      "CNT_KEY_MISSES grew by %0d over %0d new pages", misses_after - misses_before, COV_CHURN_PAGES
      ));
  ctr_finish();
  expect_counts(COV_CHURN_PAGES + COV_CHURN_REREAD_PAGES, COV_CHURN_PAGES);
endtask

// More dirty counter blocks in one set of the metadata cache than it has ways. The later
// writes push the earlier blocks out through write-back chains, and reading those pages
// again fetches their blocks and checks them against the tree.
localparam int unsigned COV_MDC_WAYS = 4;
localparam int unsigned COV_SET_PAGES = COV_MDC_WAYS + 2;
localparam longint unsigned COV_SET_STRIDE = 64'(MDC_LINES / COV_MDC_WAYS);

task meta_one_set_writeback();
  bit ready;
  bit [31:0] status;
  longint unsigned first = (splitmix64(64'h5E7_0000) % META_WINDOW_PAGES) & ~64'hFFF;
  int unsigned written_back = 0;
  env.cycle_budget = 1_000_000;
  env.stall_limit  = 20_000;
  meta_bring_up(ready);
  if (!ready) return;

  for (int round = 0; round < 2; round++) begin
    cie_report::info($sformatf(
                     "round %0d: one line on each of %0d pages %0d pages apart",
                     round,
                     COV_SET_PAGES,
                     COV_SET_STRIDE
                     ));
    for (int index = 0; index < int'(COV_SET_PAGES); index++) begin
      void'(meta_write(first + 64'(index) * COV_SET_STRIDE, round, round, AXI_ID_W'(index)));
      env.wait_idle();
    end

    // read the written line and one never written on every page, oldest first
    for (int index = 0; index < int'(COV_SET_PAGES); index++) begin
      void'(meta_read(first + 64'(index) * COV_SET_STRIDE, round, AXI_ID_W'(index)));
      void'(meta_read(first + 64'(index) * COV_SET_STRIDE, 40 + round, AXI_ID_W'(index + 8)));
      env.wait_idle();
    end
  end

  written_back = 0;
  for (int index = 0; index < int'(COV_SET_PAGES); index++) begin
    longint unsigned page = first + 64'(index) * COV_SET_STRIDE;
    written_back += (meta_writes(meta_line(0, page)) > 0);
    for (int round = 0; round < 2; round++) void'(ctr_check_image(0, meta_data_line(page, round)));
  end
  cie_report::info($sformatf("%0d of %0d counter blocks written back", written_back, COV_SET_PAGES
                   ));
  meta_read_status(status);
  cie_report::check(!status[1], $sformatf("STATUS %08h shows tree_failed", status));
  ctr_expect_log_empty("after the write-backs of one set");
  ctr_finish();
  expect_counts(4 * COV_SET_PAGES, 2 * COV_SET_PAGES);
endtask
