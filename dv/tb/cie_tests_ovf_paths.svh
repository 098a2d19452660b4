// Overflow failure paths and zeroize races

localparam int unsigned PATH_TRIGGER = 61;
localparam int unsigned PATH_KEY_WAIT_LIMIT = 120;
localparam int unsigned PATH_HOLD_DELAY = 200;
localparam int unsigned PATH_ZEROIZE_DELAY = 600;
localparam int unsigned PATH_PAIR_ROUNDS = 48;

// Raise the trigger line to minor 127 on a page written every stride lines
task path_page(addr_t page_base, int unsigned stride);
  addr_t raised[$];
  for (int line = 0; line < 64; line += stride) begin
    if (line != PATH_TRIGGER) ovf_rewrite(line_address(page_base, line), 1);
  end
  env.wait_idle();
  raised.push_back(line_address(page_base, PATH_TRIGGER));
  ovf_raise(raised);
endtask

task path_alarm_on(output longint unsigned rise_cycle);
  bit [31:0] data;
  cie_entropy::stuck_value = $urandom_range(1);
  cie_entropy::stuck = 1'b1;
  env.poll(REG_STATUS, STATUS_HEALTH_ALARM, STATUS_HEALTH_ALARM, "health alarm", 20_000, data);
  rise_cycle = now_cycle();
  cie_report::info($sformatf("health alarm seen at cycle %0d", rise_cycle));
endtask

task path_alarm_off();
  bit [31:0] data;
  cie_entropy::stuck = 1'b0;
  env.reg_write(REG_HEALTH_CTRL, 32'h1);
  env.reg_write(REG_IRQ_STATUS, IRQ_HEALTH | IRQ_FAULT_LOGGED);
  env.poll(REG_STATUS, 32'hC, 32'h8, "reseed after the alarm clear", 50_000, data);
endtask

// Memory writes to the page's lines other than the trigger line
function int unsigned path_page_writes(addr_t page_base);
  int unsigned total = 0;
  for (int index = 0; index < 64; index++) begin
    line_addr_t line = line_of(line_address(page_base, index));
    if (index != int'(PATH_TRIGGER) && dram.line_writes.exists(line))
      total += dram.line_writes[line];
  end
  return total;
endfunction

// Send reads, whole-line writes and partial writes on the page once the trigger's job has
// started. Lines 2 + 8k were written, 5 + 8k were not, and the trigger line is read last.
task path_hold(addr_t page_base, cie_axi_txn trigger, int unsigned round, bit fails,
               ref cie_axi_txn held[$]);
  addr_t trigger_address = line_address(page_base, PATH_TRIGGER);
  while (trigger.accept_cycle == 0) env.wait_cycles(1);
  env.wait_cycles(PATH_HOLD_DELAY);
  cie_report::info($sformatf("requests on the page %0d cycles after the trigger", PATH_HOLD_DELAY));
  for (int index = 0; index < 6; index++) begin
    addr_t read_address = line_address(page_base, 8 * index + 2);
    addr_t whole_address = line_address(page_base, 8 * index + 4);
    addr_t partial_address = line_address(page_base, 8 * index + 5);
    if (fails) begin
      ctr_line_fails[line_of(read_address)] = 1'b1;
      ctr_line_fails[line_of(whole_address)] = 1'b1;
      ctr_line_fails[line_of(partial_address)] = 1'b1;
    end
    held.push_back(ctr_read(AXI_ID_W'(8'hA0 + index), read_address));
    held.push_back(
        ctr_write_line(
        AXI_ID_W'(8'hA8 + index), whole_address, ctr_pattern(line_of(whole_address), round)));
    held.push_back(ovf_partial_write(AXI_ID_W'(8'hB0 + index), partial_address, round + 1));
    if (!fails) begin
      ovf_count_write(line_of(whole_address));
      ovf_count_write(line_of(partial_address));
    end
  end
  if (fails) ctr_line_fails[line_of(trigger_address)] = 1'b1;
  else ctr_line_fails.delete(line_of(trigger_address));
  held.push_back(ctr_read(AXI_ID_W'(8'hB8), trigger_address));
endtask

// Held requests answered only after the given cycle
function int unsigned path_served_after(const ref cie_axi_txn held[$],
                                        input longint unsigned cycle);
  int unsigned count = 0;
  foreach (held[index]) begin
    cie_report::check(held[index].done_cycle != 0, $sformatf(
                      "held request %s never answered", held[index].describe()));
    if (held[index].done_cycle > cycle) count++;
  end
  return count;
endfunction

// Pop one entry raised by the metadata engine or a job and check every field
task path_expect_internal_fault(line_addr_t line, bit [3:0] kind, int unsigned slot);
  bit [31:0] count;
  bit [31:0] data0;
  bit [31:0] data1;
  addr_t address = {line, 6'd0};
  bit [31:0] expected1 = {1'b1, 1'b1, 2'b00, kind, 1'b0, 7'(slot), 8'd0, address[39:32]};
  env.reg_read(REG_FAULT_COUNT, count);
  cie_report::check(count[4:0] != 0, $sformatf(
                    "fault log empty, expected an internal type %0d entry for %09h", kind, line));
  env.reg_read(REG_FAULT_DATA0, data0);
  env.reg_read(REG_FAULT_DATA1, data1);
  cie_report::check(data0 == {address[31:6], 6'd0}, $sformatf(
                    "FAULT_DATA0 %08h, expected %08h", data0, {address[31:6], 6'd0}));
  cie_report::check(data1 == expected1, $sformatf(
                    "FAULT_DATA1 %08h, expected %08h (internal, type %0d, slot %0d, ID 0, read)",
                    data1,
                    expected1,
                    kind,
                    slot
                    ));
  env.reg_write(REG_FAULT_POP, 32'h1);
endtask

// The job's new key cannot be derived through a health alarm, so the trigger reaches the
// key-wait limit and the requests held on the page then run under the old major
task ovf_abandon_key_wait_held();
  bit ready;
  addr_t page_base;
  addr_t trigger;
  cie_axi_txn write;
  cie_axi_txn held[$];
  line_t old_cipher;
  longint unsigned alarm_cycle;
  int unsigned late;
  env.cycle_budget = 2_000_000;
  env.stall_limit  = 20_000;
  ovf_bring_up(1, ready);
  if (!ready) return;
  page_base = ctr_region_base(0) + 26 * PAGE_BYTES;
  trigger   = line_address(page_base, PATH_TRIGGER);
  path_page(page_base, 2);
  env.reg_write(REG_KEY_WAIT_LIMIT, PATH_KEY_WAIT_LIMIT);

  cie_report::info("health alarm, then the write at minor 127 and requests on its page");
  path_alarm_on(alarm_cycle);
  old_cipher = dram.peek(line_of(trigger));
  ctr_line_fails[line_of(trigger)] = 1'b1;
  write = ctr_write_line(8'h5B, trigger, ctr_pattern(line_of(trigger), 40));
  path_hold(page_base, write, 41, 1'b0, held);
  env.wait_idle();
  ctr_line_fails.delete(line_of(trigger));

  cie_report::info("trigger refused, nothing committed, held requests served");
  cie_report::check(dram.peek(line_of(trigger)) == old_cipher,
                    "abandoned job's triggering line changed in DRAM");
  late = path_served_after(held, write.accept_cycle + PATH_KEY_WAIT_LIMIT);
  cie_report::info($sformatf(
                   "%0d of %0d held requests answered more than %0d cycles after the trigger",
                   late,
                   held.size(),
                   PATH_KEY_WAIT_LIMIT
                   ));
  cie_report::check(late > 0, "no request on the page waited behind the job");
  fault_settle();
  ctr_expect_fault(line_of(trigger), 8'h5B, 0, 1'b1, FAULT_KEY_WAIT);
  ctr_expect_log_empty("after the key-wait fault");
  ovf_expect_jobs("after the abandoned job", 0, 1'b1);
  ovf_expect_counter(line_of(trigger), 0, OVF_MINOR_MAX);
  ovf_expect_page(0, page_base);

  cie_report::info("alarm cleared, the write at minor 127 again");
  path_alarm_off();
  void'(ctr_write_line(8'h5B, trigger, ctr_pattern(line_of(trigger), 42)));
  ovf_count_write(line_of(trigger));
  env.wait_idle();
  ovf_expect_jobs("after the second trigger", 1, 1'b1);
  ovf_expect_page(0, page_base);
  ctr_read_back(page_base, 64);
  ctr_expect_log_empty("after the overflow");
  ctr_finish();
endtask

// A zeroize while the job waits for its new key through an alarm. The limit is set far
// above the test's length so that the job stays in its derivation step until the zeroize.
task ovf_abandon_zeroize_held();
  bit ready;
  addr_t page_base;
  addr_t other_base;
  addr_t trigger;
  cie_axi_txn write;
  cie_axi_txn held[$];
  line_t old_lines[64];
  longint unsigned alarm_cycle;
  int unsigned early = 0;
  env.cycle_budget = 2_000_000;
  env.stall_limit  = 20_000;
  ovf_bring_up(2, ready);
  if (!ready) return;
  page_base = ctr_region_base(0) + 28 * PAGE_BYTES;
  other_base = ctr_region_base(1) + 28 * PAGE_BYTES;
  trigger = line_address(page_base, PATH_TRIGGER);
  path_page(page_base, 2);
  ctr_fill(other_base, 16);
  env.reg_write(REG_KEY_WAIT_LIMIT, 32'd50_000_000);

  cie_report::info("health alarm, then the write at minor 127 and requests on its page");
  path_alarm_on(alarm_cycle);
  for (int index = 0; index < 64; index++)
    old_lines[index] = dram.peek(line_of(line_address(page_base, index)));
  ctr_line_fails[line_of(trigger)] = 1'b1;
  write = ctr_write_line(8'h5C, trigger, ctr_pattern(line_of(trigger), 50));
  path_hold(page_base, write, 51, 1'b1, held);
  for (int line = 0; line < 16; line++)
    void'(ctr_read(random_id(16), line_address(other_base, line)));
  env.wait_cycles(PATH_ZEROIZE_DELAY);
  foreach (held[index]) if (held[index].done_cycle != 0) early++;
  cie_report::check(write.done_cycle == 0 && early == 0, $sformatf(
                    "trigger done at cycle %0d and %0d held requests answered before the zeroize",
                    write.done_cycle,
                    early
                    ));

  cie_report::info("zeroize of the page's key ID");
  env.zeroize_key(0);
  ctr_key_refused[0] = 1'b1;
  env.wait_idle();
  expect_within(key_vector(REG_KEY_BUSY_LO, 0), 32'd0, key_bit(0), 10_000);
  void'(path_served_after(held, 0));
  for (int index = 0; index < 64; index++) begin
    line_addr_t line = line_of(line_address(page_base, index));
    cie_report::check(dram.peek(line) == old_lines[index], $sformatf(
                      "line %0d of the page changed in DRAM through the abandoned job", index));
  end
  ovf_expect_jobs("after the zeroize", 0, 1'b1);
  ctr_expect_log_empty("after the zeroize");

  cie_report::info("alarm cleared, key reloaded, the page is as it was");
  path_alarm_off();
  env.load_key(0, masters[0]);
  ctr_key_refused.delete(0);
  ctr_line_fails.delete();
  ovf_expect_counter(line_of(trigger), 0, OVF_MINOR_MAX);
  ovf_expect_page(0, page_base);
  ctr_read_back(page_base, 64);
  ctr_read_back(other_base, 16);

  cie_report::info("the write at minor 127 again");
  void'(ctr_write_line(8'h5C, trigger, ctr_pattern(line_of(trigger), 52)));
  ovf_count_write(line_of(trigger));
  env.wait_idle();
  ovf_expect_jobs("after the second trigger", 1, 1'b1);
  ovf_expect_page(0, page_base);
  ctr_read_back(page_base, 64);
  ctr_expect_log_empty("after the overflow");
  ctr_finish();
endtask

// A health alarm once the job has committed. The job completes, and the requests held behind
// it count no key-wait cycles, so a limit far below the alarm's length refuses none of them.
task ovf_alarm_after_commit_held();
  bit ready;
  addr_t page_base;
  addr_t trigger;
  cie_axi_txn write;
  cie_axi_txn held[$];
  longint unsigned alarm_cycle;
  longint unsigned deadline;
  int unsigned writes_before;
  int unsigned late;
  env.cycle_budget = 2_000_000;
  env.stall_limit  = 20_000;
  ovf_bring_up(1, ready);
  if (!ready) return;
  page_base = ctr_region_base(0) + 30 * PAGE_BYTES;
  trigger   = line_address(page_base, PATH_TRIGGER);
  path_page(page_base, 1);
  env.reg_write(REG_KEY_WAIT_LIMIT, PATH_KEY_WAIT_LIMIT);

  cie_report::info("write at minor 127 and requests on its page");
  writes_before = path_page_writes(page_base);
  write = ctr_write_line(8'h5D, trigger, ctr_pattern(line_of(trigger), 60));
  ovf_count_write(line_of(trigger));
  path_hold(page_base, write, 61, 1'b0, held);

  // the first job write to another line of the page comes after the commit
  deadline = now_cycle() + OVF_JOB_CYCLES;
  while (now_cycle() < deadline && path_page_writes(page_base) == writes_before) env.wait_cycles(1);
  cie_report::check(now_cycle() < deadline, "no re-encryption write seen, the job did not commit");
  cie_report::info($sformatf("first re-encryption write at cycle %0d, alarm now", now_cycle()));
  path_alarm_on(alarm_cycle);
  env.wait_idle();

  cie_report::info("job completed through the alarm, held requests served");
  late = path_served_after(held, alarm_cycle + PATH_KEY_WAIT_LIMIT);
  cie_report::info($sformatf(
                   "%0d of %0d held requests answered more than %0d cycles into the alarm",
                   late,
                   held.size(),
                   PATH_KEY_WAIT_LIMIT
                   ));
  cie_report::check(late > 0, "the job ended before the alarm had run past the key-wait limit");
  ovf_expect_jobs("after the alarm", 1, 1'b1);
  fault_settle();
  ctr_expect_log_empty("after the alarm");
  path_alarm_off();
  ovf_expect_page(0, page_base);
  ctr_read_back(page_base, 64);
  ctr_expect_log_empty("after the read-back");
  ctr_finish();
endtask

// A memory error on one of the page's tag lines while the job reads them
task ovf_tag_line_error();
  bit ready;
  addr_t page_base;
  addr_t trigger;
  line_addr_t tag_line;
  int unsigned reads_before;
  env.cycle_budget = 2_000_000;
  env.stall_limit  = 20_000;
  ovf_bring_up(1, ready);
  if (!ready) return;
  page_base = ctr_region_base(0) + 32 * PAGE_BYTES;
  trigger   = line_address(page_base, PATH_TRIGGER);
  tag_line  = line_of(ctr_tag_address(line_of(line_address(page_base, 8))));
  path_page(page_base, 2);

  cie_report::info(
      $sformatf(
      "tag line %09h of lines 8 to 15 answers SLVERR, then the write at minor 127", tag_line));
  reads_before = dram.line_reads.exists(tag_line) ? dram.line_reads[tag_line] : 0;
  dram.read_error[tag_line] = AXI_RESP_SLVERR;
  void'(ctr_write_line(8'h5E, trigger, ctr_pattern(line_of(trigger), 70)));
  ovf_count_write(line_of(trigger));
  env.wait_idle();
  ovf_expect_jobs("after the overflow", 1, 1'b1);
  cie_report::check(dram.line_reads.exists(tag_line) && dram.line_reads[tag_line] > reads_before,
                    "the job did not read the failing tag line from memory");
  fault_settle();
  path_expect_internal_fault(tag_line, FAULT_META_FETCH, KEY_IDS);
  ctr_expect_log_empty("after the tag line fault");
  dram.read_error.delete(tag_line);

  // lines never written need no tag, so the job still writes them as encrypted zeros
  cie_report::info("written lines 8 to 14 were left as they were and fail their tag check");
  for (int index = 8; index < 16; index++) begin
    line_addr_t line = line_of(line_address(page_base, index));
    if (index % 2 == 0) ctr_poisoned[line] = 1'b1;
    void'(ctr_read(AXI_ID_W'(8'h70 + index), {line, 6'd0}));
    env.wait_idle();
    fault_settle();
    if (index % 2 == 0) ctr_expect_fault(line, AXI_ID_W'(8'h70 + index), 0, 1'b0, FAULT_DATA_TAG);
  end
  ctr_expect_log_empty("after the reads of the skipped lines");

  cie_report::info("the rest of the page reads back under the new major");
  for (int index = 0; index < 64; index++) begin
    if (index < 8 || index >= 16) void'(ctr_read(random_id(16), line_address(page_base, index)));
  end
  env.wait_idle();

  cie_report::info("the skipped lines written again");
  for (int index = 8; index < 16; index++) begin
    addr_t address = line_address(page_base, index);
    void'(ctr_write_line(random_id(16), address, ctr_pattern(line_of(address), 71)));
    ovf_count_write(line_of(address));
  end
  env.wait_idle();
  ctr_read_back(page_base, 64);
  for (int index = 8; index < 16; index++) begin
    void'(ctr_check_image(0, line_of(line_address(page_base, index)), 1'b0));
  end
  ctr_expect_log_empty("after the rewrite");
  ctr_finish();
endtask

// Job entry for a line that fails during re-encryption

localparam addr_t JOB_LINE_A = 40'h40_0000_9000;
localparam addr_t JOB_LINE_B = 40'h40_0000_9500;
localparam int unsigned JOB_FLIP_BIT = 7 * 8 + 6;
localparam int unsigned JOB_KEY = 2;
localparam int unsigned JOB_REGION = 1;
localparam bit [31:0] JOB_REGION_BASE = 32'h0400_0000;
localparam bit [31:0] JOB_REGION_LIMIT = 32'h0400_00FF;

function addr_t job_tag_address(line_addr_t line);
  addr_t address = {line, 6'd0};
  return SECOND_TAG_AREA + ((address - SECOND_PROT_WINDOW) >> 3);
endfunction

// Second layout, tree, tree key, key IDs 0 to 2 and one counter-mode region under key ID 2
task job_bring_up(output bit ready);
  bit [31:0] status;
  ready = 1'b0;
  cie_report::info("second metadata layout and tree initialization");
  set_second_layout();
  env.start_entropy();
  env.reg_write(REG_TREE_CMD, 32'h1);
  env.poll(REG_STATUS, STATUS_TREE_READY | STATUS_TREE_INIT_BUSY, STATUS_TREE_READY,
           "tree initialization", CTR_TREE_TIMEOUT, status);
  if ((status & (STATUS_TREE_READY | STATUS_TREE_INIT_BUSY)) != STATUS_TREE_READY) return;

  // let the scoreboard hand the epoch over
  env.wait_cycles(2);
  if (cie_dpi_tree_epoch_known(ctr_epoch) == 0) begin
    cie_report::error("tree epoch not handed to the model");
    return;
  end

  cie_report::info("tree key and key IDs 0 to 2");
  ctr_tree_master = cie_env::random_key();
  env.load_key(KEY_IDS, ctr_tree_master, 1'b0);
  env.poll(REG_STATUS, STATUS_KEY_BUSY, 32'd0, "LOAD of the tree key", 100_000, status);
  env.reg_expect(REG_KEY_STATUS, {16'd0, 8'(KEY_IDS), 8'h01}, 32'h0000_FF05);
  for (int unsigned slot = 0; slot <= JOB_KEY; slot++) begin
    masters[slot] = cie_env::random_key();
    env.load_key(slot, masters[slot]);
    env.reg_expect(key_vector(REG_KEY_CTR_VALID_LO, slot), key_bit(slot), key_bit(slot));
  end
  env.set_region(JOB_REGION, JOB_REGION_BASE, JOB_REGION_LIMIT, POLICY_CTR, 8'(JOB_KEY));
  env.reg_expect(REG_REGION_BASE + APB_ADDR_W'(JOB_REGION * REG_REGION_STRIDE + 8), 32'h0000_0221);
  ovf_jobs_before = cie_dpi_ctr_jobs();
  env.reg_write(REG_IRQ_ENABLE, IRQ_REENC_DONE);
  ctr_start_watch();
  ready = 1'b1;
endtask

// Line A fails during the job of its page, by a flipped ciphertext bit or a memory error
task ovf_job_entry(bit read_error);
  bit ready;
  addr_t page_base = JOB_LINE_A & ~addr_t'(PAGE_BYTES - 1);
  line_addr_t line_a = line_of(JOB_LINE_A);
  line_addr_t line_b = line_of(JOB_LINE_B);
  bit [3:0] kind = read_error ? cie_reg_model::FAULT_DATA_MEMORY : FAULT_DATA_TAG;
  int unsigned reads_before[64];
  int unsigned writes_before[64];
  tag_t tags_before[64];
  line_t stored_a;
  line_t cipher;
  tag_t tag;
  tag_t tag_a;
  bit [1:0] resp;
  env.cycle_budget = 1_000_000;
  env.stall_limit  = 20_000;
  job_bring_up(ready);
  if (!ready) return;

  cie_report::info("line A written once and line B 127 times");
  ovf_rewrite(JOB_LINE_A, 1);
  ovf_rewrite(JOB_LINE_B, OVF_MINOR_MAX);
  env.wait_idle();
  ovf_expect_counter(line_a, 0, 1);
  ovf_expect_counter(line_b, 0, OVF_MINOR_MAX);
  ctr_seal(JOB_KEY, line_a, 0, 1, ctr_plain_line(line_a), cipher, tag_a);
  ctr_expect_log_empty("before the job");

  if (read_error) begin
    cie_report::info("the next memory read of line A answers SLVERR");
    dram.read_error_once[line_a] = AXI_RESP_SLVERR;
  end else begin
    cie_report::info($sformatf("flip bit %0d of line A in DRAM", JOB_FLIP_BIT));
    dram.flip_bit(line_a, JOB_FLIP_BIT);
  end
  stored_a = dram.peek(line_a);
  for (int index = 0; index < 64; index++) begin
    line_addr_t line = line_of(line_address(page_base, index));
    reads_before[index]  = meta_reads(line);
    writes_before[index] = meta_writes(line);
    tags_before[index]   = dram.tag_at(job_tag_address(line));
  end

  cie_report::info("line B written at minor 127, so the page's job starts");
  void'(ctr_write_line(8'h5B, JOB_LINE_B, ctr_pattern(line_b, 2 * OVF_MINOR_MAX)));
  ovf_count_write(line_b);
  env.wait_idle();
  ovf_expect_jobs("after the job", 1, 1'b1);

  cie_report::info("the job's entry for line A");
  fault_settle();
  expect_fault_count(1, 0);
  env.reg_expect(REG_IRQ_STATUS, IRQ_FAULT_LOGGED, IRQ_FAULT_LOGGED);
  path_expect_internal_fault(line_a, kind, JOB_KEY);
  ctr_expect_log_empty("after the job's entry");

  cie_report::info("the job read line A once, left it, and wrote every other line once");
  if (read_error) begin
    cie_report::check(!dram.read_error_once.exists(line_a),
                      "no memory read of line A took the SLVERR");
  end
  cie_report::check(dram.peek(line_a) == stored_a, "line A changed in DRAM during the job");
  for (int index = 0; index < 64; index++) begin
    line_addr_t line = line_of(line_address(page_base, index));
    int unsigned reads = meta_reads(line) - reads_before[index];
    int unsigned writes = meta_writes(line) - writes_before[index];
    tag_t stored = dram.tag_at(job_tag_address(line));
    if (line == line_a) begin
      cie_report::check(
          reads == 1 && writes == 0, $sformatf(
          "line A read %0d and written %0d times by the job, expected once and never", reads, writes
          ));
      cie_report::check(stored == tags_before[index] || stored == tag_a, $sformatf(
                        "tag of line A reads %016h in DRAM, expected %016h or its own %016h",
                        stored,
                        tags_before[index],
                        tag_a
                        ));
      continue;
    end
    cie_report::check(reads == 0 && writes == 1, $sformatf(
                      "line %0d of the page read %0d and written %0d times, expected 0 and 1",
                      index,
                      reads,
                      writes
                      ));
    ovf_expect_counter(line, 1, 0);
    ctr_seal(JOB_KEY, line, 1, 0, ctr_plain_line(line), cipher, tag);
    cie_report::check(dram.peek(line) == cipher, $sformatf(
                      "line %0d of the page does not hold its ciphertext at counter (1, 0)", index
                      ));
    cie_report::check(stored == tag || stored == tags_before[index], $sformatf(
                      "tag of line %0d reads %016h in DRAM, expected %016h or %016h",
                      index,
                      stored,
                      tag,
                      tags_before[index]
                      ));
  end

  cie_report::info("a later read of line A fails its tag check");
  ctr_poisoned[line_a] = 1'b1;
  ctr_attacked_read(line_a, 8'hA7, resp);
  cie_report::check(resp == AXI_RESP_SLVERR, $sformatf("line A read with %s", resp_name(resp)));
  fault_settle();
  ctr_expect_fault(line_a, 8'hA7, JOB_KEY, 1'b0, FAULT_DATA_TAG);
  ctr_expect_log_empty("after the read of line A");

  cie_report::info("the rest of the page reads back under the new major");
  ctr_read_back(page_base, 64, line_a);
  ctr_expect_log_empty("after the read-back");
  ctr_finish();
endtask

task ovf_job_fault_entry();
  ovf_job_entry(1'b0);
endtask

task ovf_job_read_error_entry();
  ovf_job_entry(1'b1);
endtask

// Resolve writes whose outcome was left open, from their own B
task path_resolve(const ref cie_axi_txn writes[$], const ref int unsigned rounds[$],
                  output int unsigned refused);
  refused = 0;
  foreach (writes[index]) begin
    line_addr_t line = line_of(writes[index].addr);
    int unsigned id = int'(writes[index].id);
    bit written = ctr_bresp_seen.exists(id) && ctr_bresp_seen[id] == AXI_RESP_OKAY;
    ctr_unknown.delete(line);
    ctr_line_open.delete(line);
    if (written) begin
      ctr_plain[line] = ctr_pattern(line, rounds[index]);
      ctr_write_runs++;
      ovf_count_write(line);
    end else begin
      refused++;
    end
  end
endtask

// Whole-line writes to one page on both sides of its overflow, and whole-line and partial
// writes to one line in a row
task ovf_whole_line_major_change();
  bit ready;
  addr_t page_base;
  addr_t second_base;
  addr_t trigger;
  cie_axi_txn open_writes[$];
  int unsigned open_rounds[$];
  int unsigned refused;
  longint unsigned alarm_cycle;
  bit [31:0] count;
  env.cycle_budget = 3_000_000;
  env.stall_limit  = 20_000;
  ovf_bring_up(2, ready);
  if (!ready) return;
  page_base = ctr_region_base(0) + 34 * PAGE_BYTES;
  second_base = ctr_region_base(0) + 35 * PAGE_BYTES;
  trigger = line_address(page_base, PATH_TRIGGER);
  path_page(page_base, 2);

  cie_report::info("whole-line writes before the overflow");
  for (int index = 0; index < 8; index++) begin
    addr_t address = line_address(page_base, 2 * index + 1);
    void'(ctr_write_line(AXI_ID_W'(8'h20 + index), address, ctr_pattern(line_of(address), 80)));
    ovf_count_write(line_of(address));
  end
  env.wait_idle();

  cie_report::info("the write at minor 127, then whole-line writes to the same lines");
  void'(ctr_write_line(8'h30, trigger, ctr_pattern(line_of(trigger), 81)));
  ovf_count_write(line_of(trigger));
  for (int index = 0; index < 8; index++) begin
    addr_t address = line_address(page_base, 2 * index + 1);
    void'(ctr_write_line(AXI_ID_W'(8'h20 + index), address, ctr_pattern(line_of(address), 82)));
  end

  cie_report::info("whole, partial, whole and partial writes to the trigger line in a row");
  void'(ovf_partial_write(8'h30, trigger, 83));
  void'(ctr_write_line(8'h31, trigger, ctr_pattern(line_of(trigger), 84)));
  void'(ovf_partial_write(8'h32, trigger, 85));
  for (int write_index = 0; write_index < 3; write_index++) ovf_count_write(line_of(trigger));
  env.wait_idle();

  // a write sent after the trigger may take its counter ahead of the job and be re-encrypted
  for (int index = 0; index < 8; index++) begin
    addr_t address = line_address(page_base, 2 * index + 1);
    longint unsigned major;
    int minor;
    void'(cie_dpi_ctr_counter(64'(line_of(address)), major, minor));
    ovf_expect_counter(line_of(address), 1, 1, 0);
    if (major == 1 && minor inside {0, 1}) ovf_minor[line_of(address)] = minor;
  end
  ovf_expect_counter(line_of(trigger), 1, 3);
  ovf_expect_jobs("after the first overflow", 1, 1'b1);
  ovf_expect_page(0, page_base);
  ctr_read_back(page_base, 64);

  cie_report::info("whole-line writes in a row on both sides of another page's overflow");
  path_page(second_base, 4);
  for (int index = 0; index < 4; index++) begin
    addr_t address = line_address(second_base, 4 * index);
    void'(ctr_write_line(AXI_ID_W'(8'h40 + index), address, ctr_pattern(line_of(address), 86)));
    ovf_count_write(line_of(address));
  end
  env.wait_idle();
  void'(ctr_write_line(
      8'h48,
      line_address(
          second_base, PATH_TRIGGER
      ),
      ctr_pattern(
          line_of(line_address(second_base, PATH_TRIGGER)), 87)
  ));
  ovf_count_write(line_of(line_address(second_base, PATH_TRIGGER)));
  env.wait_idle();
  ovf_expect_jobs("after the second overflow", 2, 1'b1);

  // Pages of the other key ID take more entries than the page-key cache holds, so the moved
  // page's new key is likely gone when its writes come during the alarm.
  cie_report::info($sformatf("one line on each of %0d pages of key ID 1", PKC_ENTRIES + 8));
  for (int index = 0; index < int'(PKC_ENTRIES) + 8; index++) begin
    addr_t address = ctr_region_base(1) + addr_t'(index) * PAGE_BYTES;
    void'(ctr_write_line(random_id(16), address, ctr_pattern(line_of(address), 90)));
    while (llc.aw_queue.size() + llc.writes_outstanding > 4) env.wait_cycles(1);
  end
  env.wait_idle();

  // A whole-line write can look up its key under the major it last saw for the page, which
  // the page has left, so through the alarm it may reach the limit or find the cached key.
  cie_report::info("health alarm, then whole-line writes to the page that moved on");
  env.reg_write(REG_KEY_WAIT_LIMIT, PATH_KEY_WAIT_LIMIT);
  path_alarm_on(alarm_cycle);
  for (int index = 0; index < 4; index++) begin
    addr_t address = line_address(second_base, 4 * index);
    ctr_line_open[line_of(address)] = 1'b1;
    ctr_clear_seen(32'h50 + index);
    open_writes.push_back(ctr_write_line(
                          AXI_ID_W'(8'h50 + index), address, ctr_pattern(line_of(address), 88)));
    open_rounds.push_back(88);
  end
  env.wait_idle();
  env.wait_cycles(2);
  path_resolve(open_writes, open_rounds, refused);
  cie_report::info($sformatf(
                   "%0d of %0d writes reached the key-wait limit", refused, open_writes.size()));
  fault_settle();
  foreach (open_writes[index]) begin
    int unsigned id = int'(open_writes[index].id);
    if (ctr_bresp_seen.exists(id) && ctr_bresp_seen[id] != AXI_RESP_OKAY)
      ctr_expect_fault(line_of(open_writes[index].addr), AXI_ID_W'(id), 0, 1'b1, FAULT_KEY_WAIT);
  end
  ctr_expect_log_empty("after the writes through the alarm");
  env.reg_read(counter_address(COUNT_OVERFLOWS), count);
  cie_report::check(count == 2, $sformatf("CNT_OVERFLOWS reads %0d, expected 2", count));
  path_alarm_off();
  ovf_expect_page(0, second_base);

  cie_report::info("the same lines written whole once more and read back");
  for (int index = 0; index < 4; index++) begin
    addr_t address = line_address(second_base, 4 * index);
    void'(ctr_write_line(AXI_ID_W'(8'h50 + index), address, ctr_pattern(line_of(address), 89)));
    ovf_count_write(line_of(address));
  end
  env.wait_idle();
  ovf_expect_page(0, second_base);
  ctr_read_back(second_base, 64);
  ctr_read_back(page_base, 64);
  ctr_expect_log_empty("after the read-back");
  ctr_finish();
endtask

// Every B response per ID, in order
bit [1:0] path_bresps[int unsigned][$];

task path_b_monitor();
  forever begin
    @(posedge env.sys.clk);
    if (llc.vif.bvalid && llc.vif.bready) path_bresps[int'(llc.vif.bid)].push_back(llc.vif.bresp);
  end
endtask

function line_t path_txn_line(cie_axi_txn txn);
  line_t value;
  for (int beat = 0; beat < BEATS; beat++) value[beat*DATA_W+:DATA_W] = txn.wdata[beat];
  return value;
endfunction

// Two XTS writes to one line meet a zeroize of their key ID. The delay sweeps the zeroize
// across the point where the older write starts its encryption.
task xts_zeroize_line_pair();
  addr_t base = TEST_BASE;
  bit [31:0] page = 32'(TEST_BASE >> PAGE_OFFSET_W);
  int unsigned outcomes[4];
  env.cycle_budget = 3_000_000;
  foreach (outcomes[index]) outcomes[index] = 0;
  xts_keys(1);
  env.set_region(0, page, page + 1, POLICY_XTS, 8'd0);
  fill_lines(base, 64);
  fork
    path_b_monitor();
  join_none

  for (int round = 0; round < int'(PATH_PAIR_ROUNDS); round++) begin
    addr_t address = line_address(base, round % 64);
    line_addr_t line = line_of(address);
    bit same_id = (round % 3 == 2);
    bit [AXI_ID_W-1:0] first_id = 8'h10;
    bit [AXI_ID_W-1:0] second_id = same_id ? 8'h10 : 8'h11;
    int unsigned delay = round / 2;
    line_t old_cipher = dram.peek(line);
    line_t first_cipher;
    line_t second_cipher;
    line_t expected;
    cie_axi_txn first;
    cie_axi_txn second;
    bit first_written;
    bit second_written;
    int unsigned outcome;
    bit [1:0] first_responses[$];
    bit [1:0] second_responses[$];
    int second_index;

    // warm the key pair, so that both writes start at once
    void'(llc.read(8'h20, line_address(base, (round + 32) % 64)));
    env.wait_idle();
    path_bresps.delete();
    first = llc.write(first_id, address);
    second = llc.write(second_id, address);
    first_cipher = xts_crypt(1'b1, env.regs.key1[0], env.regs.key2[0], line, path_txn_line(first));
    second_cipher =
        xts_crypt(1'b1, env.regs.key1[0], env.regs.key2[0], line, path_txn_line(second));
    while (second.accept_cycle == 0) env.wait_cycles(1);
    env.wait_cycles(delay);
    env.zeroize_key(0);
    env.wait_idle();
    expect_within(key_vector(REG_KEY_BUSY_LO, 0), 32'd0, key_bit(0), 10_000);

    // B responses of one ID come back in order, so the first is the older write's
    if (path_bresps.exists(32'(first_id))) first_responses = path_bresps[32'(first_id)];
    if (path_bresps.exists(32'(second_id))) second_responses = path_bresps[32'(second_id)];
    first_written = first_responses.size() > 0 && first_responses[0] == AXI_RESP_OKAY;
    second_index = same_id ? 1 : 0;
    second_written = second_responses.size() > second_index &&
        second_responses[second_index] == AXI_RESP_OKAY;
    outcome = {first_written, second_written};
    outcomes[outcome]++;
    expected = second_written ? second_cipher : first_written ? first_cipher : old_cipher;
    cie_report::info($sformatf(
                     "round %0d, zeroize %0d cycles after the second AW%s: first %s, second %s",
                     round,
                     delay,
                     same_id ? " (one ID)" : "",
                     first_written ? "written" : "refused",
                     second_written ? "written" : "refused"
                     ));
    cie_report::check(!(second_written && !first_written), $sformatf(
                      "round %0d: the younger write completed and the older one was refused", round
                      ));
    cie_report::check(dram.peek(line) == expected, $sformatf(
                      "round %0d: line %09h holds %0h in DRAM, expected %0h",
                      round,
                      line,
                      dram.peek(
                          line
                      ),
                      expected
                      ));

    cie_report::info("reload the key and read the line back");
    env.load_key(0, masters[0]);
    void'(llc.read(8'h21, address));
    env.wait_idle();
  end

  cie_report::info($sformatf(
                   "%0d rounds both refused, %0d only the older written, %0d both written, %0d only the younger written",
                   outcomes[0],
                   outcomes[2],
                   outcomes[3],
                   outcomes[1]
                   ));
  cie_report::check(outcomes[0] > 0 && outcomes[3] > 0,
                    "the sweep did not reach both a refused pair and a written pair");
  read_lines(base, 64);
endtask

// Pages of key ID 1 whose counter blocks share the cache set of the page under test, one set
// count apart. The cache takes a clean victim before a dirty one, so only writes to them push a
// dirty block out. They are few, so that their page keys and tag keys stay cached through a
// health alarm.
localparam int unsigned PATH_POOL_PAGES = 8;
localparam int unsigned PATH_POOL_STRIDE = MDC_LINES / 4;
localparam int unsigned PATH_POOL_REGION = 2;
localparam int unsigned PATH_SWEEPS = 8;

longint unsigned path_pool_first;
int unsigned path_sweeps;

function addr_t path_pool_address(int unsigned index, int unsigned line);
  return meta_page_address(path_pool_first + 64'(index) * PATH_POOL_STRIDE, line);
endfunction

task path_pool_region(longint unsigned page);
  bit [31:0] first;
  bit [31:0] last;
  path_pool_first = (64'd1 << (PAGES_LOG2 - 1)) + page % PATH_POOL_STRIDE;
  first = 32'(path_pool_address(0, 0) >> PAGE_OFFSET_W);
  last = 32'(path_pool_address(PATH_POOL_PAGES - 1, 0) >> PAGE_OFFSET_W);
  env.set_region(PATH_POOL_REGION, first, last, POLICY_CTR, 8'd1);
endtask

// Write one line of every pool page and wait for those writes only, because requests held
// behind a job may still be waiting
task path_sweep();
  cie_axi_txn writes[$];
  longint unsigned deadline;
  bit done;
  for (int index = 0; index < int'(PATH_POOL_PAGES); index++) begin
    addr_t address = path_pool_address(index, path_sweeps % 64);
    writes.push_back(ctr_write_line(
                     AXI_ID_W'(8'hC0 + index), address, ctr_pattern(line_of(address), path_sweeps)
                     ));
  end
  path_sweeps++;
  deadline = now_cycle() + cie_pkc_pkg::CTR_REQUEST_BOUND;
  do begin
    env.wait_cycles(1);
    done = 1'b1;
    foreach (writes[index]) if (writes[index].done_cycle == 0) done = 1'b0;
  end while (!done && now_cycle() < deadline);
  cie_report::check(done, $sformatf(
                    "pool writes still open after %0d cycles", cie_pkc_pkg::CTR_REQUEST_BOUND));
endtask

function bit path_pool_written();
  for (int index = 0; index < int'(PATH_POOL_PAGES); index++) begin
    longint unsigned page = path_pool_first + 64'(index) * PATH_POOL_STRIDE;
    if (meta_writes(meta_line(0, page)) == 0) return 1'b0;
  end
  return 1'b1;
endfunction

// Sweep until the metadata line has been written back once more
task path_evict(line_addr_t line, string step, output bit evicted);
  int unsigned writes_before = meta_writes(line);
  int unsigned sweeps = 0;
  evicted = 1'b0;
  while (sweeps < PATH_SWEEPS && !evicted) begin
    path_sweep();
    sweeps++;
    evicted = meta_writes(line) > writes_before;
  end
  cie_report::info($sformatf(
                   "%s: metadata line %09h %s after %0d sweeps",
                   step,
                   line,
                   evicted ? "written back" : "still held",
                   sweeps
                   ));
  cie_report::check(evicted, $sformatf(
                    "%s: metadata line %09h not written back after %0d sweeps of %0d pages in its set",
                    step,
                    line,
                    PATH_SWEEPS,
                    PATH_POOL_PAGES
                    ));
endtask

// Raise the trigger line, then write the page's counter block back once and bring it in again
// with a read, so that its tag key is derived and cached and a walk or write-back of the block
// during a health alarm needs no derivation
task path_commit_prepare(addr_t page_base, output line_addr_t block, output bit ready);
  int unsigned reads_before;
  longint unsigned page = (page_base - PROT_WINDOW) >> PAGE_OFFSET_W;
  block = meta_line(0, page);
  path_page(page_base, 2);
  path_pool_region(page);
  cie_report::info($sformatf("counter block %09h written back before the overflow", block));
  path_evict(block, "before the trigger", ready);
  if (!ready) return;

  // write back every pool block once, so that its tag key is cached too
  for (int sweep = 0; sweep < int'(PATH_SWEEPS) && !path_pool_written(); sweep++) path_sweep();
  ready = path_pool_written();
  cie_report::check(ready, "a pool block was never written back");
  if (!ready) return;

  reads_before = meta_reads(block);
  void'(ctr_read(8'h60, line_address(page_base, 0)));
  env.wait_idle();
  ready = meta_reads(block) > reads_before;
  cie_report::check(ready, "read on the page did not fetch its counter block again");
endtask

// The counter block leaves the cache while the job waits for its new key through an alarm, and
// the commit's walk then reads it back with a memory error
task ovf_commit_fetch_error();
  bit ready;
  addr_t page_base;
  addr_t trigger;
  line_addr_t block;
  cie_axi_txn write;
  cie_axi_txn held[$];
  line_t old_cipher;
  longint unsigned alarm_cycle;
  longint unsigned clear_cycle;
  int unsigned reads_before;
  int unsigned early = 0;
  int unsigned late;
  env.cycle_budget = 3_000_000;
  env.stall_limit  = 20_000;
  ovf_bring_up(2, ready);
  if (!ready) return;
  page_base = ctr_region_base(0) + 36 * PAGE_BYTES;
  trigger   = line_address(page_base, PATH_TRIGGER);
  path_commit_prepare(page_base, block, ready);
  if (!ready) return;

  cie_report::info("health alarm, then the write at minor 127 and requests on its page");
  env.reg_write(REG_KEY_WAIT_LIMIT, 32'd50_000_000);
  path_alarm_on(alarm_cycle);
  old_cipher = dram.peek(line_of(trigger));
  ctr_line_fails[line_of(trigger)] = 1'b1;
  write = ctr_write_line(8'h5F, trigger, ctr_pattern(line_of(trigger), 90));
  path_hold(page_base, write, 91, 1'b0, held);

  // An increment at minor 127 changes nothing, so the block is clean and leaves without a
  // write-back. The commit's own fetch below shows that it left.
  cie_report::info("pool writes push the block out while the job waits for its key");
  for (int sweep = 0; sweep < int'(PATH_SWEEPS); sweep++) path_sweep();
  foreach (held[index]) if (held[index].done_cycle != 0) early++;
  cie_report::check(write.done_cycle == 0 && early == 0, $sformatf(
                    "trigger done at cycle %0d and %0d held requests answered before the commit",
                    write.done_cycle,
                    early
                    ));

  cie_report::info("block read answers SLVERR once, alarm cleared");
  reads_before = meta_reads(block);
  dram.read_error_once[block] = AXI_RESP_SLVERR;
  clear_cycle = now_cycle();
  path_alarm_off();
  env.wait_idle();
  ctr_line_fails.delete(line_of(trigger));

  cie_report::info("commit failed, nothing changed, held requests served under the old major");
  cie_report::check(!dram.read_error_once.exists(block) && meta_reads(block) > reads_before,
                    "the commit did not read the counter block from memory");
  cie_report::check(dram.peek(line_of(trigger)) == old_cipher,
                    "abandoned job's triggering line changed in DRAM");
  late = path_served_after(held, clear_cycle);
  cie_report::check(late == held.size(), $sformatf(
                    "%0d of %0d held requests answered before the alarm was cleared",
                    held.size() - late,
                    held.size()
                    ));
  fault_settle();
  path_expect_internal_fault(block, FAULT_META_FETCH, KEY_IDS);
  ctr_expect_log_empty("after the failed commit");
  ovf_expect_jobs("after the failed commit", 0, 1'b1);
  ovf_expect_counter(line_of(trigger), 0, OVF_MINOR_MAX);
  ovf_expect_page(0, page_base);
  ctr_read_back(page_base, 64);

  cie_report::info("the write at minor 127 again");
  void'(ctr_write_line(8'h5F, trigger, ctr_pattern(line_of(trigger), 92)));
  ovf_count_write(line_of(trigger));
  env.wait_idle();
  ovf_expect_jobs("after the second trigger", 1, 1'b1);
  ovf_expect_page(0, page_base);
  ctr_read_back(page_base, 64);
  ctr_expect_log_empty("after the overflow");
  ctr_finish();
endtask

// A pool block's write-back answers SLVERR while the job waits for its new key through an
// alarm, so the tree fails before the commit
task ovf_commit_tree_failed();
  bit ready;
  bit evicted;
  bit [31:0] status;
  bit [31:0] data0;
  bit [31:0] data1;
  bit [31:0] expected1;
  addr_t page_base;
  addr_t trigger;
  addr_t failing_address;
  line_addr_t block;
  line_addr_t failing;
  cie_axi_txn write;
  cie_axi_txn held[$];
  line_t old_lines[64];
  longint unsigned alarm_cycle;
  env.cycle_budget = 3_000_000;
  env.stall_limit  = 20_000;
  ovf_bring_up(2, ready);
  if (!ready) return;
  page_base = ctr_region_base(0) + 38 * PAGE_BYTES;
  trigger   = line_address(page_base, PATH_TRIGGER);
  path_commit_prepare(page_base, block, ready);
  if (!ready) return;
  failing = meta_line(0, path_pool_first);
  failing_address = {failing, 6'd0};

  cie_report::info("health alarm, then the write at minor 127 and requests on its page");
  env.reg_write(REG_KEY_WAIT_LIMIT, 32'd50_000_000);
  path_alarm_on(alarm_cycle);
  for (int index = 0; index < 64; index++)
    old_lines[index] = dram.peek(line_of(line_address(page_base, index)));
  ctr_line_fails[line_of(trigger)] = 1'b1;
  write = ctr_write_line(8'h5E, trigger, ctr_pattern(line_of(trigger), 100));
  path_hold(page_base, write, 101, 1'b1, held);

  // pool reads in flight when the tree fails may go either way
  cie_report::info($sformatf(
                   "pool block %09h answers SLVERR on its write-back during the alarm", failing));
  dram.write_error[failing] = AXI_RESP_SLVERR;
  ctr_key_open[1] = 1'b1;
  path_evict(failing, "during the alarm", evicted);
  if (!evicted) return;
  env.poll(REG_STATUS, STATUS_TREE_FAILED, STATUS_TREE_FAILED, "STATUS.tree_failed", 20_000,
           status);
  dram.write_error.delete(failing);

  cie_report::info("alarm cleared, the trigger and every held request refused");
  path_alarm_off();
  env.wait_idle();
  ctr_key_open.delete(1);
  void'(path_served_after(held, 0));
  for (int index = 0; index < 64; index++) begin
    line_addr_t line = line_of(line_address(page_base, index));
    cie_report::check(dram.peek(line) == old_lines[index], $sformatf(
                      "line %0d of the page changed in DRAM with the tree failed", index));
  end

  // the key slot field of a type 5 entry is not fixed, so it is shown and not checked
  fault_settle();
  env.reg_read(REG_FAULT_DATA0, data0);
  env.reg_read(REG_FAULT_DATA1, data1);
  cie_report::info(
      $sformatf(
      "write-back fault: FAULT_DATA0 %08h FAULT_DATA1 %08h (slot %0d)", data0, data1, data1[22:16]
      ));
  expected1 = {1'b1, 1'b1, 2'b00, 4'd5, 1'b0, 7'd0, 8'd0, failing_address[39:32]};
  cie_report::check(
      data0 == {failing_address[31:6], 6'd0} && (data1 & 32'hFF80_FFFF) == expected1, $sformatf(
      "fault entry %08h %08h, expected internal type 5 for block %09h", data0, data1, failing));
  env.reg_write(REG_FAULT_POP, 32'h1);
  ctr_expect_log_empty("after the write-back fault");
  ovf_expect_jobs("with the tree failed", 0, 1'b1);

  cie_report::info("a new tree, then the page written and read back");
  meta_keys = 2;
  meta_reinit(ready);
  if (!ready) return;
  env.reg_expect(REG_STATUS, 32'd0, STATUS_TREE_FAILED);
  ovf_major.delete();
  ovf_minor.delete();
  ctr_fill(page_base, 64, 102);
  ctr_read_back(page_base, 64);
  ctr_expect_log_empty("after the new tree");
  ctr_finish();
endtask
