// Overflow, fault handling under load, key events and counters

localparam int unsigned OVF_MINOR_MAX = 127;
localparam int unsigned OVF_JOB_CYCLES = 20_000;
localparam int unsigned OVF_ZEROIZE_DELAY = 150;
localparam bit [31:0] IRQ_REENC_DONE = 32'h40;
localparam bit [31:0] IRQ_KEY_DONE = 32'h08;
localparam bit [31:0] IRQ_LOCKDOWN = 32'h10;
localparam int unsigned COUNT_CTR_HITS = 6;
localparam int unsigned COUNT_CTR_MISSES = 7;
localparam int unsigned COUNT_META_FETCHES = 8;
localparam int unsigned COUNT_TAG_FETCHES = 9;
localparam int unsigned COUNT_META_WRITES = 10;
localparam int unsigned COUNT_OVERFLOWS = 12;
localparam int unsigned AREA_LOG2 = 36;

// Counter values the specification gives each line, kept beside the model's
longint unsigned ovf_major[line_addr_t];
int unsigned ovf_minor[line_addr_t];
int unsigned ovf_jobs;
longint unsigned ovf_jobs_before;

function line_addr_t ovf_page_of(line_addr_t line);
  return line & ~line_addr_t'(63);
endfunction

function int unsigned ovf_minor_of(line_addr_t line);
  return ovf_minor.exists(line) ? ovf_minor[line] : 0;
endfunction

function longint unsigned ovf_major_of(line_addr_t line);
  line_addr_t page = ovf_page_of(line);
  return ovf_major.exists(page) ? ovf_major[page] : 0;
endfunction

// Advance the expected counter of one written line, across an overflow
function void ovf_count_write(line_addr_t line);
  line_addr_t page = ovf_page_of(line);
  if (ovf_minor_of(line) < OVF_MINOR_MAX) begin
    ovf_minor[line] = ovf_minor_of(line) + 1;
    return;
  end
  ovf_major[page] = ovf_major_of(line) + 1;
  for (int index = 0; index < 64; index++) ovf_minor[page+line_addr_t'(index)] = 0;
  ovf_jobs++;
endfunction

task ovf_bring_up(int unsigned keys, output bit ready);
  ctr_bring_up(keys, ready);
  ovf_jobs_before = cie_dpi_ctr_jobs();
  env.reg_write(REG_IRQ_ENABLE, IRQ_REENC_DONE);
endtask

// Write one line whole, again and again, with its writes in order under one ID
task ovf_rewrite(addr_t address, int unsigned writes, int unsigned round = 0);
  line_addr_t line = line_of(address);
  bit [AXI_ID_W-1:0] id = AXI_ID_W'(line[5:0] + 8'h40);
  for (int count = 0; count < int'(writes); count++) begin
    void'(ctr_write_line(id, address, ctr_pattern(line, round * 256 + count)));
    ovf_count_write(line);
    while (llc.aw_queue.size() > 16) env.wait_cycles(1);
  end
endtask

// Bring lines to minor 127, several in flight together
task ovf_raise(const ref addr_t addresses[$]);
  int unsigned finished = 0;
  cie_report::info($sformatf("raise %0d lines to minor %0d", addresses.size(), OVF_MINOR_MAX));
  foreach (addresses[index]) begin
    int unsigned needed = OVF_MINOR_MAX - ovf_minor_of(line_of(addresses[index]));
    fork
      automatic addr_t address = addresses[index];
      automatic int unsigned writes = needed;
      begin
        ovf_rewrite(address, writes, 1);
        finished++;
      end
    join_none
  end

  // count the writers home, because a wait fork would also wait for the response monitors
  while (finished < addresses.size()) env.wait_cycles(1);
  env.wait_idle();
  foreach (addresses[index]) begin
    line_addr_t line = line_of(addresses[index]);
    ovf_expect_counter(line, ovf_major_of(line), OVF_MINOR_MAX);
  end
endtask

function void ovf_expect_counter(line_addr_t line, longint unsigned major, int minor,
                                 int other_minor = -1);
  longint unsigned model_major;
  int model_minor;
  void'(cie_dpi_ctr_counter(64'(line), model_major, model_minor));
  cie_report::check(model_major == major && (model_minor == minor || model_minor == other_minor),
                    $sformatf(
                    "line %09h at counter (%0d, %0d) in the model, expected (%0d, %0d)%s",
                    line,
                    model_major,
                    model_minor,
                    major,
                    minor,
                    (other_minor >= 0) ? $sformatf(
                        " or minor %0d", other_minor
                    ) : ""
                    ));
endfunction

// Every line of a page under its expected major, with DRAM holding the ciphertext
task ovf_expect_page(int unsigned slot, addr_t page_base, bit check_minors = 1'b1);
  for (int index = 0; index < 64; index++) begin
    line_addr_t line = line_of(line_address(page_base, index));
    longint unsigned major;
    int minor;
    if (check_minors) ovf_expect_counter(line, ovf_major_of(line), ovf_minor_of(line));

    // a line never written since the tree was initialized still holds its initial contents
    if (cie_dpi_ctr_counter(64'(line), major, minor) == 0) continue;
    void'(ctr_check_image(slot, line, 1'b0));
  end
endtask

// Wait for the job to end, then compare CNT_OVERFLOWS and IRQ bit 6 with the expected jobs
task ovf_expect_jobs(string step, int unsigned jobs, bit ended);
  bit [31:0] count;
  bit [31:0] status;
  longint unsigned model_jobs;
  env.wait_cycles(OVF_JOB_CYCLES / 4);
  model_jobs = cie_dpi_ctr_jobs() - ovf_jobs_before;
  env.reg_read(counter_address(COUNT_OVERFLOWS), count);
  cie_report::check(count == jobs, $sformatf(
                    "CNT_OVERFLOWS reads %0d %s, expected %0d", count, step, jobs));
  cie_report::check(model_jobs == jobs, $sformatf(
                    "model saw %0d re-encryption jobs %s, expected %0d", model_jobs, step, jobs));
  env.reg_read(REG_IRQ_STATUS, status);
  cie_report::check(
      status[6] == ended, $sformatf(
      "IRQ_STATUS %08h %s: re-encryption done bit %0d, expected %0d", status, step, status[6], ended
      ));
  env.wait_cycles(2);
  cie_report::check(
      cie_irq_line::level == ended, $sformatf(
      "ime_irq_o %0d %s with the re-encryption done bit enabled", cie_irq_line::level, step));
  if (ended) begin
    env.reg_write(REG_IRQ_STATUS, IRQ_REENC_DONE);
    env.reg_expect(REG_IRQ_STATUS, 32'd0, IRQ_REENC_DONE);
  end
endtask

function cie_axi_txn ovf_partial_write(bit [AXI_ID_W-1:0] id, addr_t address, int unsigned round);
  cie_axi_txn txn = ctr_write_line(id, address, ctr_pattern(line_of(address), round));
  random_strobes(txn, 50);
  txn.wstrb[0][0] = 1'b0;
  return txn;
endfunction

// Overflow tests

// A minor overflow while reads and writes on its page and on another page are in flight
task ctr_overflow_under_traffic();
  bit ready;
  addr_t page_base;
  addr_t other_base;
  addr_t trigger;
  addr_t raised[$];
  env.cycle_budget = 2_000_000;
  env.stall_limit  = 20_000;
  ovf_bring_up(1, ready);
  if (!ready) return;
  page_base = ctr_region_base(0) + 4 * PAGE_BYTES;
  other_base = ctr_region_base(0) + 5 * PAGE_BYTES;
  trigger = line_address(page_base, 21);

  cie_report::info("both pages written, every other line of the overflow page left unwritten");
  for (int line = 0; line < 64; line += 2) begin
    if (line != 21) ovf_rewrite(line_address(page_base, line), 1);
  end
  for (int line = 0; line < 64; line++) ovf_rewrite(line_address(other_base, line), 1);
  env.wait_idle();
  raised.push_back(trigger);
  ovf_raise(raised);

  cie_report::info("the 128th write with traffic on both pages in flight");
  backpressure_on();
  for (int count = 0; count < 24; count++) begin
    int unsigned line = $urandom_range(63);
    void'(ctr_read(random_id(16), line_address(page_base, line)));
    void'(ctr_read(random_id(16), line_address(other_base, $urandom_range(63))));
    if (count == 8) begin
      void'(ctr_write_line(8'h80, trigger, ctr_pattern(line_of(trigger), 900)));
      ovf_count_write(line_of(trigger));
    end
    if (count % 3 == 0 && line != 21) begin
      void'(ctr_write_line(
          random_id(
              16
          ),
          line_address(
              page_base, line
          ),
          ctr_pattern(
              line_of(line_address(page_base, line)), 901 + count)
      ));
    end
    void'(ctr_write_line(
        random_id(
            16
        ),
        line_address(
            other_base, count
        ),
        ctr_pattern(
            line_of(line_address(other_base, count)), 901 + count)
    ));
  end
  env.wait_idle();
  llc.set_backpressure(100, 100);
  dram.set_backpressure(100, 100);
  ovf_expect_jobs("after the overflow", 1, 1'b1);

  // lines written around the job may take their counter before or after it
  cie_report::info("the page moved to major 1 and DRAM holds its ciphertext");
  ovf_expect_counter(line_of(trigger), 1, 0);
  ovf_expect_page(0, page_base, 1'b0);
  for (int line = 0; line < 64; line++) begin
    longint unsigned major;
    int minor;
    void'(cie_dpi_ctr_counter(64'(line_of(line_address(page_base, line))), major, minor));
    cie_report::check(major == 1, $sformatf("line %0d of the page at major %0d", line, major));
  end
  ovf_expect_page(0, other_base, 1'b0);
  ctr_read_back(page_base, 64);
  ctr_read_back(other_base, 64);
  ctr_expect_log_empty("after the overflow");
  ctr_finish();
endtask

// Two writes at minor 127 on one page. The second waits for the job and takes minor 1.
task ovf_pair(bit partial, bit with_reads, addr_t first, addr_t second, bit [AXI_ID_W-1:0] first_id,
              bit [AXI_ID_W-1:0] second_id, int unsigned round);
  line_addr_t first_line = line_of(first);
  line_addr_t second_line = line_of(second);
  if (partial) begin
    void'(ovf_partial_write(first_id, first, round));
    void'(ovf_partial_write(second_id, second, round + 1));
  end else begin
    void'(ctr_write_line(first_id, first, ctr_pattern(first_line, round)));
    void'(ctr_write_line(second_id, second, ctr_pattern(second_line, round + 1)));
  end
  if (with_reads) begin
    void'(ctr_read(first_id, second));
    void'(ctr_read(random_id(16), first));
  end
  ovf_count_write(first_line);
  ovf_count_write(second_line);
  env.wait_idle();
endtask

// Either write may find the job first, so the pair ends at minors 0 and 1 in either order
function void ovf_expect_pair(addr_t first, addr_t second, longint unsigned major);
  longint unsigned first_major;
  int first_minor;
  void'(cie_dpi_ctr_counter(64'(line_of(first)), first_major, first_minor));
  ovf_expect_counter(line_of(first), major, 0, 1);
  ovf_expect_counter(line_of(second), major, (first_minor == 0) ? 1 : 0);

  // follow the order the engine chose, so that the next raise ends at minor 127
  if (first_major == major && first_minor inside {0, 1}) begin
    ovf_minor[line_of(first)]  = first_minor;
    ovf_minor[line_of(second)] = 1 - first_minor;
  end
endfunction

task ovf_pair_test(bit partial, bit with_reads);
  bit ready;
  addr_t page_base;
  addr_t first;
  addr_t second;
  addr_t raised[$];
  env.cycle_budget = 2_000_000;
  env.stall_limit  = 20_000;
  ovf_bring_up(1, ready);
  if (!ready) return;
  page_base = ctr_region_base(0) + 7 * PAGE_BYTES;
  first = line_address(page_base, 3);
  second = line_address(page_base, 40);
  for (int line = 0; line < 64; line += 5) ovf_rewrite(line_address(page_base, line), 1);
  raised.push_back(first);
  raised.push_back(second);
  ovf_raise(raised);

  cie_report::info($sformatf(
                   "two %s writes at minor 127 on one page%s",
                   partial ? "partial" : "whole",
                   with_reads ? ", with reads in flight" : ""
                   ));
  ovf_pair(partial, with_reads, first, second, 8'h11, 8'h22, 700);
  ovf_expect_jobs("after two writes at minor 127", 1, 1'b1);
  ovf_expect_pair(first, second, 1);
  ovf_expect_page(0, page_base, 1'b0);
  ctr_read_back(page_base, 64);
  ctr_expect_log_empty("after the overflow");
  ctr_finish();
endtask

task ctr_overflow_two_writes();
  ovf_pair_test(1'b0, 1'b1);
endtask

task ctr_overflow_two_partial_writes();
  ovf_pair_test(1'b1, 1'b0);
endtask

// Partial writes to lines 0 and 1 at minor 127, each line first in turn, then with a read of
// line 1 behind the write to line 0 in ID order
task murphi_overflow_partial_pair();
  bit ready;
  addr_t page_base;
  addr_t line0;
  addr_t line1;
  addr_t raised[$];
  env.cycle_budget = 3_000_000;
  env.stall_limit  = 20_000;
  ovf_bring_up(1, ready);
  if (!ready) return;
  page_base = ctr_region_base(0) + 9 * PAGE_BYTES;
  line0 = line_address(page_base, 0);
  line1 = line_address(page_base, 1);
  raised.push_back(line0);
  raised.push_back(line1);

  for (int round = 0; round < 3; round++) begin
    bit [AXI_ID_W-1:0] id = 8'h01;
    ovf_raise(raised);
    cie_report::info($sformatf("round %0d: partial writes to lines 0 and 1 under ID 1", round));
    if (round == 1) begin
      void'(ovf_partial_write(id, line1, 800 + round));
      void'(ovf_partial_write(id, line0, 810 + round));
    end else begin
      void'(ovf_partial_write(id, line0, 800 + round));
      void'(ovf_partial_write(id, line1, 810 + round));
    end
    if (round == 2) void'(ctr_read(id, line1));
    ovf_count_write(line_of(line0));
    ovf_count_write(line_of(line1));
    env.wait_idle();
    ovf_expect_jobs($sformatf("after round %0d", round), round + 1, 1'b1);
    ovf_expect_pair(line0, line1, round + 1);
    ctr_read_back(page_base, 2);
  end
  ovf_expect_page(0, page_base, 1'b0);
  ctr_expect_log_empty("after three overflows");
  ctr_finish();
endtask

// A merged partial write to B finds minor 127 while the job started by A runs
task murphi_overflow_second_write();
  bit ready;
  addr_t page_base;
  addr_t line_a;
  addr_t line_b;
  addr_t raised[$];
  int unsigned reads_before;
  longint unsigned deadline;
  env.cycle_budget = 2_000_000;
  env.stall_limit  = 20_000;
  ovf_bring_up(1, ready);
  if (!ready) return;
  page_base = ctr_region_base(0) + 11 * PAGE_BYTES;
  line_a = line_address(page_base, 10);
  line_b = line_address(page_base, 50);
  raised.push_back(line_a);
  raised.push_back(line_b);
  ovf_raise(raised);

  cie_report::info("partial write to B, then to A once B has read its line");
  reads_before = dram.line_reads.exists(line_of(line_b)) ? dram.line_reads[line_of(line_b)] : 0;
  void'(ovf_partial_write(8'h01, line_b, 820));
  deadline = now_cycle() + 2_000;
  while (now_cycle() < deadline && (!dram.line_reads.exists(
      line_of(line_b)
  ) || dram.line_reads[line_of(
      line_b
  )] == reads_before)) begin
    env.wait_cycles(1);
  end
  cie_report::check(now_cycle() < deadline, "partial write to B made no memory read");
  void'(ovf_partial_write(8'h01, line_a, 821));
  ovf_count_write(line_of(line_a));
  ovf_count_write(line_of(line_b));
  env.wait_idle();
  ovf_expect_jobs("after the two partial writes", 1, 1'b1);
  ovf_expect_pair(line_a, line_b, 1);
  ovf_expect_page(0, page_base, 1'b0);
  ctr_read_back(page_base, 64);
  ctr_expect_log_empty("after the overflow");
  ctr_finish();
endtask

// The nonce set across many overflows of several pages
task ctr_overflow_many_pages();
  bit ready;
  addr_t bases[3];
  addr_t raised[$];
  addr_t hot;
  env.cycle_budget = 4_000_000;
  env.stall_limit  = 20_000;
  ovf_bring_up(1, ready);
  if (!ready) return;
  foreach (bases[index]) bases[index] = ctr_region_base(0) + addr_t'(13 + index) * PAGE_BYTES;
  hot = line_address(bases[0], 33);
  for (int index = 0; index < 3; index++) begin
    for (int line = index; line < 64; line += 4) ovf_rewrite(line_address(bases[index], line), 1);
  end
  env.wait_idle();

  cie_report::info("one line written 260 times, so its page overflows twice");
  fork
    ovf_rewrite(hot, 260, 2);
    begin
      // the other pages overflow while the hot page's jobs may run
      raised.push_back(line_address(bases[1], 5));
      raised.push_back(line_address(bases[2], 62));
      ovf_raise(raised);
      ovf_rewrite(line_address(bases[1], 5), 3, 3);
      ovf_rewrite(line_address(bases[2], 62), 1, 3);
    end
  join
  env.wait_idle();
  ovf_expect_jobs("after four overflows", 4, 1'b1);
  ovf_expect_counter(line_of(hot), 2, 4);
  ovf_expect_counter(line_of(line_address(bases[1], 5)), 1, 2);
  ovf_expect_counter(line_of(line_address(bases[2], 62)), 1, 0);
  foreach (bases[index]) ovf_expect_page(0, bases[index]);
  foreach (bases[index]) ctr_read_back(bases[index], 64);
  ctr_expect_log_empty("after the overflows");
  ctr_finish();
endtask

// A health alarm stops the derivation of the job's new key. The triggering write reaches the
// key-wait limit, the job is abandoned, and after the reseed the write overflows normally.
task alarm_during_overflow();
  bit ready;
  addr_t page_base;
  addr_t cached_base;
  addr_t trigger;
  addr_t raised[$];
  bit [31:0] data;
  int unsigned limit = 300;
  bit [AXI_ID_W-1:0] id = 8'hB3;
  line_t old_cipher;
  env.cycle_budget = 2_000_000;
  env.stall_limit  = 20_000;
  ovf_bring_up(1, ready);
  if (!ready) return;
  page_base = ctr_region_base(0) + 17 * PAGE_BYTES;
  cached_base = ctr_region_base(0) + 18 * PAGE_BYTES;
  trigger = line_address(page_base, 7);
  for (int line = 0; line < 64; line += 3) ovf_rewrite(line_address(page_base, line), 1);
  ctr_fill(cached_base, 64);
  raised.push_back(trigger);
  ovf_raise(raised);
  env.reg_write(REG_KEY_WAIT_LIMIT, limit);

  cie_report::info("health alarm, then the write at minor 127");
  cie_entropy::stuck_value = $urandom_range(1);
  cie_entropy::stuck = 1'b1;
  env.poll(REG_STATUS, STATUS_HEALTH_ALARM, STATUS_HEALTH_ALARM, "health alarm", 20_000, data);
  old_cipher = dram.peek(line_of(trigger));
  ctr_line_fails[line_of(trigger)] = 1'b1;
  ctr_clear_seen(int'(id));
  void'(ctr_write_line(id, trigger, ctr_pattern(line_of(trigger), 950)));
  for (int line = 0; line < 64; line += 2) begin
    void'(ctr_read(random_id(16), line_address(cached_base, line)));
  end
  env.wait_idle();
  env.wait_cycles(2);
  ctr_line_fails.delete(line_of(trigger));
  cie_report::check(ctr_bresp_seen.exists(int'(id)) && ctr_bresp_seen[int'(id)] == AXI_RESP_SLVERR,
                    "write at minor 127 not refused through the alarm");
  cie_report::check(dram.peek(line_of(trigger)) == old_cipher,
                    "abandoned job's triggering line changed in DRAM");
  fault_settle();
  ctr_expect_fault(line_of(trigger), id, 0, 1'b1, FAULT_KEY_WAIT);
  ctr_expect_log_empty("after the key-wait fault");
  ovf_expect_jobs("after the abandoned job", 0, 1'b1);
  ovf_expect_counter(line_of(trigger), 0, OVF_MINOR_MAX);
  ovf_expect_page(0, page_base);

  cie_report::info("clear the alarm and reseed, the write overflows the page");
  cie_entropy::stuck = 1'b0;
  env.reg_write(REG_HEALTH_CTRL, 32'h1);
  env.reg_write(REG_IRQ_STATUS, IRQ_HEALTH | IRQ_FAULT_LOGGED);
  env.poll(REG_STATUS, 32'hC, 32'h8, "reseed after the alarm clear", 50_000, data);
  void'(ctr_write_line(id, trigger, ctr_pattern(line_of(trigger), 951)));
  ovf_count_write(line_of(trigger));
  env.wait_idle();
  ovf_expect_jobs("after the reseed", 1, 1'b1);
  ovf_expect_page(0, page_base);
  ctr_read_back(page_base, 64);
  ctr_read_back(cached_base, 64);
  ctr_expect_log_empty("after the overflow");
  ctr_finish();
endtask

// Zeroize while a job runs: once before it can commit and once after it has committed
task zeroize_during_overflow();
  bit ready;
  addr_t page_base;
  addr_t other_base;
  addr_t raised[$];
  int unsigned committed = 0;
  env.cycle_budget = 3_000_000;
  env.stall_limit  = 20_000;
  ovf_bring_up(2, ready);
  if (!ready) return;
  page_base  = ctr_region_base(0) + 20 * PAGE_BYTES;
  other_base = ctr_region_base(1);
  for (int line = 0; line < 64; line += 2) ovf_rewrite(line_address(page_base, line), 1);
  ctr_fill(other_base, 64);

  for (int round = 0; round < 2; round++) begin
    addr_t trigger = line_address(page_base, 16 + round);
    line_addr_t written_line = line_of(line_address(page_base, 32 + 2 * round));
    int unsigned writes_before;
    int unsigned committed_before = committed;
    bit trigger_written;
    longint unsigned deadline;
    cie_axi_txn write;
    raised.delete();
    raised.push_back(trigger);
    ovf_raise(raised);

    cie_report::info($sformatf(
                     "round %0d: write at minor 127, zeroize %s the job commits",
                     round,
                     round == 0 ? "before" : "after"
                     ));
    writes_before   = dram.line_writes.exists(written_line) ? dram.line_writes[written_line] : 0;
    ctr_key_open[0] = 1'b1;
    ctr_clear_seen(32'h90);
    write = ctr_write_line(8'h90, trigger, ctr_pattern(line_of(trigger), 960 + round));
    for (int line = 0; line < 8; line++) begin
      void'(ctr_read(random_id(16), line_address(page_base, line * 8 + 1)));
      void'(ctr_read(random_id(16), line_address(other_base, line)));
    end

    // Let the write reach its overflow before the zeroize, which would otherwise refuse it
    // ahead of its increment. The new page key then takes far longer than this to derive.
    if (round == 0) begin
      while (write.accept_cycle == 0) env.wait_cycles(1);
      env.wait_cycles(OVF_ZEROIZE_DELAY);
      cie_report::info($sformatf(
                       "zeroize %0d cycles after the write was accepted", OVF_ZEROIZE_DELAY));
    end

    // after the commit the job rewrites every other line, so a new write there shows it
    if (round == 1) begin
      deadline = now_cycle() + OVF_JOB_CYCLES;
      while (now_cycle() < deadline && (!dram.line_writes.exists(
          written_line
      ) || dram.line_writes[written_line] == writes_before)) begin
        env.wait_cycles(1);
      end
      cie_report::check(
          now_cycle() < deadline, $sformatf(
          "re-encryption of line %09h not seen within %0d cycles", written_line, OVF_JOB_CYCLES));
    end
    env.zeroize_key(0);
    ctr_key_open.delete(0);
    ctr_key_refused[0] = 1'b1;
    env.wait_idle();
    expect_within(key_vector(REG_KEY_BUSY_LO, 0), 32'd0, key_bit(0), 10_000);
    env.wait_cycles(OVF_JOB_CYCLES / 4);
    if (cie_dpi_ctr_jobs() - ovf_jobs_before > committed) begin
      committed++;
      ovf_count_write(line_of(trigger));
    end
    cie_report::check(round == 0 || committed == committed_before + 1,
                      "job committed before the zeroize was lost");

    // A committed job's triggering write holds minor 0 of the new major and completes, and an
    // abandoned job's write is refused, so its B fixes what the line holds.
    trigger_written = ctr_bresp_seen.exists(32'h90) && ctr_bresp_seen[32'h90] == AXI_RESP_OKAY;
    cie_report::check(trigger_written == (committed > committed_before), $sformatf(
                      "round %0d: triggering write answered %s with the job %s",
                      round,
                      trigger_written ? "OKAY" : "SLVERR",
                      (committed > committed_before) ? "committed" : "abandoned"
                      ));
    if (trigger_written) begin
      ctr_plain[line_of(trigger)] = ctr_pattern(line_of(trigger), 960 + round);
      ctr_write_runs++;
    end
    ctr_unknown.delete(line_of(trigger));
    ovf_expect_jobs($sformatf("after zeroize round %0d", round), committed, 1'b1);

    cie_report::info("reload the key and use the same pages");
    env.load_key(0, masters[0]);
    ctr_key_refused.delete(0);
    if (committed > 0) ovf_expect_page(0, page_base, 1'b0);
    ctr_read_back(page_base, 64);
    ctr_read_back(other_base, 64);
    void'(ctr_write_line(8'h91, trigger, ctr_pattern(line_of(trigger), 970 + round)));
    env.wait_idle();
    ctr_read_back(page_base, 64);
    if (committed == committed_before) begin
      // the write above overflowed the page itself
      committed++;
      ovf_count_write(line_of(trigger));
      ovf_expect_jobs("after the reload", committed, 1'b1);
    end else begin
      ovf_count_write(line_of(trigger));
    end
  end
  ctr_finish();
endtask

// Counter-mode write load on two keys, one zeroized mid-stream and reloaded, three rounds
task zeroize_under_write_load();
  bit ready;
  addr_t base;
  addr_t other_base;
  int unsigned lines = 256;
  env.cycle_budget = 2_000_000;
  env.stall_limit  = 20_000;
  ovf_bring_up(2, ready);
  if (!ready) return;
  base = ctr_region_base(0) + 24 * PAGE_BYTES;
  other_base = ctr_region_base(1) + 24 * PAGE_BYTES;
  ctr_fill(base, lines);
  ctr_fill(other_base, 64);
  backpressure_on();

  for (int round = 0; round < 3; round++) begin
    int unsigned zeroize_at = $urandom_range(20, 120);
    cie_report::info($sformatf("round %0d: writes in flight, zeroize after %0d", round, zeroize_at
                     ));
    ctr_key_open[0] = 1'b1;
    for (int count = 0; count < 160; count++) begin
      addr_t address = line_address(base, $urandom_range(lines - 1));
      if (count % 4 == 3) void'(ovf_partial_write(random_id(64), address, 1000 + count));
      else
        void'(ctr_write_line(random_id(64), address, ctr_pattern(line_of(address), 1000 + count)));
      if (count % 8 == 0)
        void'(ctr_write_line(
            random_id(
                64
            ),
            line_address(
                other_base, count / 8
            ),
            ctr_pattern(
                line_of(other_base) + count, round)
        ));
      if (count == int'(zeroize_at)) begin
        env.zeroize_key(0);
        ctr_key_open.delete(0);
        ctr_key_refused[0] = 1'b1;
      end
      while (llc.aw_queue.size() > 24) env.wait_cycles(1);
    end
    env.wait_idle();
    expect_within(key_vector(REG_KEY_BUSY_LO, 0), 32'd0, key_bit(0), 10_000);

    cie_report::info("reload, refused writes left their lines unchanged");
    env.load_key(0, masters[0]);
    ctr_key_refused.delete(0);
    ctr_read_back(base, lines);
    ctr_read_back(other_base, 64);
    for (int line = 0; line < int'(lines); line += 17) begin
      line_addr_t target = line_of(line_address(base, line));
      if (!ctr_unknown.exists(target) || ctr_unknown[target] == '0)
        void'(ctr_check_image(0, target, 1'b0));
    end
  end
  ctr_expect_log_empty("after the zeroize rounds");
  ctr_finish();
endtask

// Fault handling under load

// A health alarm while page keys are being derived, with requests waiting to the key-wait limit
task health_alarm_during_derivation();
  bit ready;
  addr_t cached_base;
  addr_t fresh_base;
  bit [31:0] data;
  int unsigned limit = 400;
  int unsigned fresh_pages = 6;
  line_addr_t certain[$];
  line_addr_t possible[$];
  cie_axi_txn waiting[$];
  int unsigned entries;
  env.cycle_budget = 1_500_000;
  env.stall_limit  = 20_000;
  ovf_bring_up(1, ready);
  if (!ready) return;
  cached_base = ctr_region_base(0);
  fresh_base  = ctr_region_base(0) + 40 * PAGE_BYTES;
  ctr_fill(cached_base, 64);
  env.reg_write(REG_KEY_WAIT_LIMIT, limit);
  env.reg_write(REG_IRQ_ENABLE, IRQ_HEALTH | IRQ_FAULT_LOGGED);

  // Requests to fresh pages start derivations, then the alarm stops them. A derivation that
  // ended first serves its page, so the early requests may go either way.
  cie_report::info("requests to pages without session keys, then a health alarm");
  env.reg_write(REG_RCT_CUTOFF, 32'd2);
  for (int page = 0; page < int'(fresh_pages); page++) begin
    addr_t address = fresh_base + addr_t'(page) * PAGE_BYTES + 40'h80;
    ctr_line_open[line_of(address)] = 1'b1;
    if (page % 2 == 0)
      waiting.push_back(ctr_write_line(
                        AXI_ID_W'(8'hD0 + page), address, ctr_pattern(line_of(address), 5)));
    else waiting.push_back(ctr_read(AXI_ID_W'(8'hD0 + page), address));
    possible.push_back(line_of(address));
  end
  cie_entropy::stuck_value = $urandom_range(1);
  cie_entropy::stuck = 1'b1;
  env.poll(REG_STATUS, STATUS_HEALTH_ALARM, STATUS_HEALTH_ALARM, "health alarm", 20_000, data);

  // never-written lines may read as zeros without their page key, so only writes must fail
  cie_report::info("writes after the alarm wait to the limit, cached pages keep working");
  for (int page = 0; page < 4; page++) begin
    addr_t address = fresh_base + addr_t'(fresh_pages + page) * PAGE_BYTES;
    ctr_line_fails[line_of(address)] = 1'b1;
    waiting.push_back(ctr_write_line(
                      AXI_ID_W'(8'hE0 + page), address, ctr_pattern(line_of(address), 6)));
    certain.push_back(line_of(address));
  end
  for (int line = 0; line < 64; line++) begin
    if (line % 2) void'(ctr_read(random_id(16), line_address(cached_base, line)));
    else
      void'(ctr_write_line(
          random_id(
              16
          ),
          line_address(
              cached_base, line
          ),
          ctr_pattern(
              line_of(line_address(cached_base, line)), 7)
      ));
  end
  env.wait_idle();
  foreach (certain[index]) begin
    cie_report::check(dram.accesses(certain[index]) == 0, $sformatf(
                      "line %09h reached memory through the alarm", certain[index]));
  end
  for (int index = fresh_pages; index < waiting.size(); index++) begin
    cie_report::check(waiting[index].done_cycle >= waiting[index].accept_cycle + limit, $sformatf(
                      "request on line %09h answered after %0d cycles, the limit is %0d",
                      line_of(
                          waiting[index].addr
                      ),
                      waiting[index].done_cycle - waiting[index].accept_cycle,
                      limit
                      ));
  end

  cie_report::info("key-wait faults in the log");
  fault_settle();
  env.reg_read(REG_FAULT_COUNT, data);
  entries = data[4:0];
  cie_report::check(entries >= certain.size() && entries <= certain.size() + possible.size(),
                    $sformatf(
                    "%0d fault entries, expected %0d to %0d",
                    entries,
                    certain.size(),
                    certain.size() + possible.size()
                    ));
  for (int entry = 0; entry < int'(entries); entry++) begin
    bit [31:0] data0;
    bit [31:0] data1;
    bit known = 1'b0;
    read_fault(data0, data1);
    foreach (waiting[index]) begin
      cie_reg_model::fault_t fault = env.regs.fault_entry(
          line_of(
              waiting[index].addr
          ),
          8'(waiting[index].id),
          waiting[index].write,
          cie_reg_model::FAULT_KEY_WAIT
      );
      if (data0 == cie_reg_model::fault_data0(fault) && data1 == cie_reg_model::fault_data1(fault))
        known = 1'b1;
    end
    cie_report::check(
        known, $sformatf(
        "fault entry %08h %08h is not a key-wait fault of a waiting request", data1, data0));
    env.reg_write(REG_FAULT_POP, 32'h1);
  end
  ctr_expect_log_empty("after the key-wait faults");
  expect_irq(IRQ_HEALTH | IRQ_FAULT_LOGGED, IRQ_HEALTH | IRQ_FAULT_LOGGED);

  cie_report::info("clear and reseed, derivation resumes");
  cie_entropy::stuck = 1'b0;
  env.reg_write(REG_RCT_CUTOFF, 32'd41);
  env.reg_write(REG_HEALTH_CTRL, 32'h1);
  env.reg_write(REG_IRQ_STATUS, IRQ_HEALTH | IRQ_FAULT_LOGGED);
  env.poll(REG_STATUS, 32'hC, 32'h8, "reseed after the alarm clear", 50_000, data);
  expect_irq(32'd0, IRQ_HEALTH | IRQ_FAULT_LOGGED);
  ctr_line_open.delete();
  ctr_line_fails.delete();
  ctr_unknown.delete();
  for (int page = 0; page < int'(fresh_pages) + 4; page++) begin
    addr_t address = fresh_base + addr_t'(page) * PAGE_BYTES + ((page < int'(fresh_pages)) ? 40'h80 : 0);
    void'(ctr_write_line(random_id(16), address, ctr_pattern(line_of(address), 8)));
  end
  env.wait_idle();
  for (int page = 0; page < int'(fresh_pages) + 4; page++) begin
    addr_t address = fresh_base + addr_t'(page) * PAGE_BYTES + ((page < int'(fresh_pages)) ? 40'h80 : 0);
    void'(ctr_read(random_id(16), address));
    void'(ctr_check_image(0, line_of(address), 1'b0));
  end
  ctr_read_back(cached_base, 64);
  ctr_expect_log_empty("after the reseed");
  ctr_finish();
endtask

// A read whose walk waits for a tree key through a health alarm

localparam addr_t WALK_WAIT_CTR_AREA = 40'h01_0000_0000;
localparam addr_t WALK_WAIT_TAG_AREA = 40'h02_0000_0000;
localparam addr_t WALK_WAIT_TREE_AREA = 40'h01_4000_0000;
localparam addr_t WALK_WAIT_WINDOW = 40'h40_0000_0000;
localparam bit [31:0] WALK_WAIT_REGION_BASE = 32'h0400_0000;
localparam bit [31:0] WALK_WAIT_REGION_LIMIT = 32'h0403_FFFF;
localparam int unsigned WALK_WAIT_KEY_ID = 2;
localparam longint unsigned WALK_WAIT_STRIDE = 4096;
localparam int unsigned WALK_WAIT_LINE = 5;
localparam int unsigned WALK_WAIT_LAST_PAGE = 59;
localparam int unsigned WALK_WAIT_OUTSTANDING = 6;
localparam int unsigned WALK_WAIT_LIMIT = 500;
localparam int unsigned WALK_WAIT_ALARM_CYCLES = 6000;
localparam int unsigned WALK_WAIT_IDLE_TIMEOUT = 100_000;
localparam bit [AXI_ID_W-1:0] WALK_WAIT_ID = 8'h07;

// No latency from the limit to the answer is specified. Allow the limit plus one full memory
// access (423 cycles on the small build, 261 on the large) for every line of a path, fetched
// one after another before the walk waits, which is at most 3,038 cycles, and round up.
localparam int unsigned WALK_WAIT_ANSWER_CYCLES = 4000;

longint unsigned walk_wait_block_reads[$];
longint unsigned walk_wait_block_writes[$];

function addr_t walk_wait_address(longint unsigned page);
  return WALK_WAIT_WINDOW + (addr_t'(page) << PAGE_OFFSET_W) + addr_t'(WALK_WAIT_LINE) * LINE_BYTES;
endfunction

// Areas, window, tree, tree key, key IDs 0 to 2 and region 1 over the window under key ID 2
task walk_wait_bring_up(output bit ready, input bit [31:0] region_limit = WALK_WAIT_REGION_LIMIT);
  bit [31:0] status;
  ready = 1'b0;
  cie_report::info("metadata areas and protected window");
  env.set_area(REG_CTR_BASE_LO, WALK_WAIT_CTR_AREA, 1'b1);
  env.set_area(REG_TAG_BASE_LO, WALK_WAIT_TAG_AREA, 1'b1);
  env.set_area(REG_TREE_BASE_LO, WALK_WAIT_TREE_AREA, 1'b1);
  env.set_area(REG_PROT_BASE_LO, WALK_WAIT_WINDOW, 1'b1);
  env.start_entropy();

  cie_report::info("tree initialization");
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
  for (int unsigned slot = 0; slot <= WALK_WAIT_KEY_ID; slot++) begin
    masters[slot] = cie_env::random_key();
    env.load_key(slot, masters[slot]);
    env.reg_expect(key_vector(REG_KEY_CTR_VALID_LO, slot), key_bit(slot), key_bit(slot));
  end

  cie_report::info("region 1 over the whole window in counter mode");
  env.set_region(1, WALK_WAIT_REGION_BASE, region_limit, POLICY_CTR, 8'(WALK_WAIT_KEY_ID));
  env.reg_expect(REG_REGION_BASE + REG_REGION_STRIDE + 8, 32'h0000_0221);
  ctr_start_watch();
  ready = 1'b1;
endtask

// Record the metadata-class reads and writes of one line at the memory port
task walk_wait_watch(line_addr_t line);
  forever begin
    @(posedge env.sys.clk);
    if (dram.vif.arvalid && dram.vif.arready && line_of(
            dram.vif.araddr
        ) == line && dram.vif.arid[MEM_ID_W-1-:2] == MEM_CLASS_META)
      walk_wait_block_reads.push_back(now_cycle());
    if (dram.vif.awvalid && dram.vif.awready && line_of(
            dram.vif.awaddr
        ) == line && dram.vif.awid[MEM_ID_W-1-:2] == MEM_CLASS_META)
      walk_wait_block_writes.push_back(now_cycle());
  end
endtask

function int unsigned walk_wait_count(const ref longint unsigned cycles[$],
                                      input longint unsigned from, longint unsigned to);
  int unsigned count = 0;
  foreach (cycles[index]) if (cycles[index] >= from && cycles[index] <= to) count++;
  return count;
endfunction

// Wait until nothing is outstanding at the LLC port or the memory port
task walk_wait_ports_idle();
  longint unsigned start;
  bit idle = 1'b0;
  env.wait_idle();
  start = now_cycle();
  while (!idle && now_cycle() < start + WALK_WAIT_IDLE_TIMEOUT) begin
    env.wait_cycles(1);
    idle = llc.pending() == 0 && dram.idle() && !dram.vif.arvalid && !dram.vif.awvalid &&
        !dram.vif.wvalid;
  end
  cie_report::check(
      idle, $sformatf(
      "memory port still busy %0d cycles after the last response", WALK_WAIT_IDLE_TIMEOUT));
  cie_report::info($sformatf("both ports idle after %0d cycles", now_cycle() - start));
endtask

// Write-back chains that retry their tag ops through the alarm must not keep the read's walk
// from its key-wait limit
task health_alarm_walk_key_wait();
  bit ready;
  addr_t target = walk_wait_address(WALK_WAIT_STRIDE);
  addr_t other = walk_wait_address(2 * WALK_WAIT_STRIDE);
  addr_t block_address = WALK_WAIT_CTR_AREA + addr_t'(WALK_WAIT_STRIDE) * LINE_BYTES;
  line_addr_t block = line_of(block_address);
  cie_axi_txn read;
  longint unsigned alarm_cycle;
  longint unsigned clear_cycle;
  longint unsigned answered;
  longint unsigned latency;
  int unsigned write_backs;
  int unsigned fetches;
  bit [31:0] count;
  env.cycle_budget = 1_000_000;
  env.stall_limit  = 20_000;
  walk_wait_bring_up(ready);
  if (!ready) return;
  fork
    walk_wait_watch(block);
  join_none

  cie_report::info($sformatf(
                   "whole-line writes of line %0d of pages %0d to %0d x %0d, %0d outstanding",
                   WALK_WAIT_LINE,
                   WALK_WAIT_STRIDE,
                   WALK_WAIT_LAST_PAGE,
                   WALK_WAIT_STRIDE,
                   WALK_WAIT_OUTSTANDING
                   ));
  void'(ctr_write_line(random_id(16), target, ctr_pattern(line_of(target), 1)));
  for (int unsigned k = 2; k <= WALK_WAIT_LAST_PAGE; k++) begin
    addr_t address = walk_wait_address(64'(k) * WALK_WAIT_STRIDE);
    while (llc.pending() >= WALK_WAIT_OUTSTANDING) env.wait_cycles(1);
    void'(ctr_write_line(random_id(16), address, ctr_pattern(line_of(address), 1)));
  end
  walk_wait_ports_idle();
  write_backs = walk_wait_block_writes.size();
  cie_report::info($sformatf(
                   "counter block %010h written back %0d times", block_address, write_backs));
  cie_report::check(write_backs > 0, $sformatf(
                    "counter block %010h of page %0d never written back, so no walk will fetch it",
                    block_address,
                    WALK_WAIT_STRIDE
                    ));

  cie_report::info($sformatf("KEY_WAIT_LIMIT %0d, then a stuck raw bit", WALK_WAIT_LIMIT));
  env.reg_write(REG_KEY_WAIT_LIMIT, WALK_WAIT_LIMIT);
  path_alarm_on(alarm_cycle);

  cie_report::info($sformatf("read of %010h with ARID %0h", target, WALK_WAIT_ID));
  ctr_line_fails[line_of(target)] = 1'b1;
  ctr_clear_seen(int'(WALK_WAIT_ID));
  read = ctr_read(WALK_WAIT_ID, target);
  while (now_cycle() < alarm_cycle + WALK_WAIT_ALARM_CYCLES) env.wait_cycles(1);
  answered = read.done_cycle;

  cie_report::info($sformatf("alarm held %0d cycles, then cleared", now_cycle() - alarm_cycle));
  clear_cycle = now_cycle();
  path_alarm_off();
  env.wait_idle();
  env.wait_cycles(2);
  ctr_line_fails.delete(line_of(target));

  cie_report::info("walk fetch, response and its timing");
  latency = read.done_cycle - read.accept_cycle;
  fetches = walk_wait_count(walk_wait_block_reads, read.accept_cycle, read.done_cycle);
  cie_report::info($sformatf(
                   "read accepted at cycle %0d, answered %s at cycle %0d (%0d cycles), block fetched %0d times",
                   read.accept_cycle,
                   resp_name(
                       ctr_rresp_seen.exists(
                           int'(WALK_WAIT_ID)) ? ctr_rresp_seen[int'(WALK_WAIT_ID)] : AXI_RESP_OKAY
                   ),
                   read.done_cycle,
                   latency,
                   fetches
                   ));
  cie_report::check(walk_wait_count(walk_wait_block_writes, 0, read.accept_cycle) > 0,
                    "counter block not written back before the read");
  cie_report::check(fetches > 0, $sformatf(
                    "read's walk did not fetch counter block %010h", block_address));
  cie_report::check(ctr_rresp_seen.exists(int'(WALK_WAIT_ID)
                    ) && ctr_rresp_seen[int'(WALK_WAIT_ID)] == AXI_RESP_SLVERR,
                    "read waiting through the alarm not answered SLVERR");
  cie_report::check(answered != 0 && answered < clear_cycle, $sformatf(
                    "read not answered during the alarm (answered at cycle %0d, cleared at %0d)",
                    read.done_cycle,
                    clear_cycle
                    ));
  cie_report::check(latency >= WALK_WAIT_LIMIT && latency <= WALK_WAIT_ANSWER_CYCLES, $sformatf(
                    "read answered %0d cycles after acceptance, expected %0d to %0d",
                    latency,
                    WALK_WAIT_LIMIT,
                    WALK_WAIT_ANSWER_CYCLES
                    ));
  if (fetches > 0 && answered != 0 && answered < clear_cycle)
    cie_report::info("case reached: the read's walk fetched the block and waited in the alarm");

  cie_report::info("one key-wait fault for the read");
  fault_settle();
  env.reg_read(REG_FAULT_COUNT, count);
  cie_report::check(count[4:0] == 1, $sformatf(
                    "fault log holds %0d entries, expected the read's key-wait entry", count[4:0]));
  ctr_expect_fault(line_of(target), WALK_WAIT_ID, WALK_WAIT_KEY_ID, 1'b0, FAULT_KEY_WAIT);
  ctr_expect_log_empty("after the key-wait fault");

  cie_report::info($sformatf("ARID %0h again after the clear", WALK_WAIT_ID));
  ctr_clear_seen(int'(WALK_WAIT_ID));
  void'(ctr_read(WALK_WAIT_ID, other));
  void'(ctr_read(WALK_WAIT_ID, target));
  env.wait_idle();
  env.wait_cycles(2);
  cie_report::check(ctr_rresp_seen.exists(int'(WALK_WAIT_ID)
                    ) && ctr_rresp_seen[int'(WALK_WAIT_ID)] == AXI_RESP_OKAY, $sformatf(
                    "reads with ARID %0h after the clear not answered OKAY", WALK_WAIT_ID));
  ctr_expect_log_empty("after the reads");
  ctr_finish();
endtask

// Page-key cache under a health alarm

localparam int unsigned PKC_ALARM_WAIT_LIMIT = 300;
localparam int unsigned PKC_ALARM_RAISED_LIMIT = 200_000;
localparam int unsigned PKC_ALARM_CYCLES = 40_000;
localparam int unsigned PKC_ALARM_RAISED_CYCLES = 3_000;
localparam int unsigned PKC_ALARM_CLEAR_CYCLES = 8_000;
localparam int unsigned PKC_ALARM_LAST_STRIDE_PAGE = (BEATS == 1) ? 39 : 59;
localparam int unsigned PKC_ALARM_READ_PAGES = 54;
localparam int unsigned PKC_ALARM_READS = 24;
localparam longint unsigned PKC_ALARM_RUN_PAGE = 200;
localparam int unsigned PKC_ALARM_IDS = 64;
localparam int unsigned PKC_ALARM_LOG_HOLD = FAULT_LOG_ENTRIES / 2;
localparam int unsigned PKC_ALARM_POLL_CYCLES = 16;
localparam int unsigned PKC_ALARM_REPORT_CYCLES = 10_000;

// No test may hold a counter-mode request to less than R, so the budget gives one R each to the
// fill, the traffic, the drain and the read-back
localparam longint unsigned PKC_ALARM_BUDGET = 4 * longint'(cie_pkc_pkg::CTR_REQUEST_BOUND);

// Traffic pool, requests in flight with the plaintext their line held before them, and the
// requests that may still log a key-wait entry
addr_t pkc_alarm_pool[$];
cie_axi_txn pkc_alarm_in_flight[$];
line_t pkc_alarm_before[line_addr_t];
cie_axi_txn pkc_alarm_open[$];
cie_axi_txn pkc_alarm_logged[$];
bit pkc_alarm_running;
bit pkc_alarm_stopped;
bit pkc_alarm_either;
int unsigned pkc_alarm_fill;
int unsigned pkc_alarm_lost;
int unsigned pkc_alarm_issued;
int unsigned pkc_alarm_answered;
int unsigned pkc_alarm_refused;
int unsigned pkc_alarm_checked;
longint unsigned pkc_alarm_next_report;

function addr_t pkc_alarm_page_base(longint unsigned page);
  return WALK_WAIT_WINDOW + (addr_t'(page) << PAGE_OFFSET_W);
endfunction

// Line 5 of pages k x 4,096, then a run of consecutive pages from page 200
function void pkc_alarm_footprint(int unsigned run_pages, ref addr_t lines[$]);
  for (int unsigned k = 1; k <= PKC_ALARM_LAST_STRIDE_PAGE; k++) begin
    lines.push_back(walk_wait_address(64'(k) * WALK_WAIT_STRIDE));
  end
  for (int unsigned page = 0; page < run_pages; page++) begin
    lines.push_back(walk_wait_address(PKC_ALARM_RUN_PAGE + page));
  end
endfunction

// Bring up with region 1 over the whole window, write the footprint and let both ports go idle
task pkc_alarm_prepare(const ref addr_t lines[$], output bit ready);
  walk_wait_bring_up(ready, WALK_WAIT_REGION_BASE + 32'((64'd1 << PAGES_LOG2) - 1));
  if (!ready) return;
  cie_report::info($sformatf(
                   "whole-line writes of line %0d of %0d pages, %0d outstanding",
                   WALK_WAIT_LINE,
                   lines.size(),
                   WALK_WAIT_OUTSTANDING
                   ));
  foreach (lines[index]) begin
    while (llc.pending() >= WALK_WAIT_OUTSTANDING) env.wait_cycles(1);
    void'(ctr_write_line(random_id(16), lines[index], ctr_pattern(line_of(lines[index]), 1)));
  end
  walk_wait_ports_idle();
endtask

// Drop a request answered OKAY from the requests that may log an entry
function void pkc_alarm_forget(cie_axi_txn txn);
  foreach (pkc_alarm_open[index]) begin
    if (pkc_alarm_open[index] == txn) begin
      pkc_alarm_open.delete(index);
      return;
    end
  end
endfunction

// Settle answered requests. A write answered SLVERR was not written, so its line keeps the
// plaintext it held before.
function void pkc_alarm_retire();
  for (int index = pkc_alarm_in_flight.size() - 1; index >= 0; index--) begin
    cie_axi_txn txn = pkc_alarm_in_flight[index];
    line_addr_t line = line_of(txn.addr);
    if (txn.done_cycle == 0) continue;
    pkc_alarm_answered++;
    if (!txn.either) pkc_alarm_checked++;
    if (txn.resp != AXI_RESP_OKAY) begin
      pkc_alarm_refused++;
      if (txn.write) begin
        ctr_plain[line] = pkc_alarm_before[line];
        ctr_write_runs--;
      end
    end else begin
      pkc_alarm_forget(txn);
    end
    pkc_alarm_before.delete(line);
    pkc_alarm_in_flight.delete(index);
  end
endfunction

// Keep requests outstanding on lines of the pool, one at a time per line, so that every
// outcome is fixed by its own response. New requests wait while the fault log fills up.
task pkc_alarm_traffic(bit writes, int unsigned outstanding);
  int unsigned next_id = 0;
  while (pkc_alarm_running || pkc_alarm_in_flight.size() > 0) begin
    pkc_alarm_retire();
    while (pkc_alarm_running && pkc_alarm_in_flight.size() < outstanding &&
           pkc_alarm_fill < PKC_ALARM_LOG_HOLD) begin
      addr_t address = pkc_alarm_pool[$urandom_range(pkc_alarm_pool.size()-1)];
      line_addr_t line = line_of(address);
      bit [AXI_ID_W-1:0] id = AXI_ID_W'(next_id % PKC_ALARM_IDS);
      cie_axi_txn txn;
      if (pkc_alarm_before.exists(line)) break;
      pkc_alarm_before[line] = ctr_plain_line(line);
      if (writes && $urandom_range(1)) txn = ctr_write_line(id, address, random_line());
      else txn = ctr_read(id, address);
      txn.either = pkc_alarm_either;
      if (pkc_alarm_either) pkc_alarm_open.push_back(txn);
      pkc_alarm_in_flight.push_back(txn);
      pkc_alarm_issued++;
      next_id++;
    end
    env.wait_cycles(1);
  end
  pkc_alarm_stopped = 1'b1;
endtask

// Take one entry for a request that waited through the alarm, preferring one already
// answered SLVERR, because an entry can come before or after its response
function void pkc_alarm_match(bit [31:0] data0, bit [31:0] data1);
  int found = -1;
  int rank = -1;
  foreach (pkc_alarm_open[index]) begin
    cie_axi_txn txn = pkc_alarm_open[index];
    cie_reg_model::fault_t fault = env.regs.fault_entry(
        line_of(txn.addr), 8'(txn.id), txn.write, FAULT_KEY_WAIT
    );
    int candidate_rank = (txn.done_cycle == 0) ? 1 : (txn.resp == AXI_RESP_SLVERR) ? 2 : 0;
    if (data0 != cie_reg_model::fault_data0(fault) || data1 != cie_reg_model::fault_data1(fault))
      continue;
    if (candidate_rank > rank) begin
      found = index;
      rank  = candidate_rank;
    end
  end
  cie_report::check(found >= 0, $sformatf(
                    "fault entry DATA1 %08h DATA0 %08h is not a key-wait entry of a request that waited through the alarm",
                    data1,
                    data0
                    ));
  if (found < 0) return;
  pkc_alarm_logged.push_back(pkc_alarm_open[found]);
  pkc_alarm_open.delete(found);
endfunction

// Pop every entry in the log and match it to a request
task pkc_alarm_pop();
  bit [31:0] count;
  env.reg_read(REG_FAULT_COUNT, count);
  pkc_alarm_fill = count[4:0];
  pkc_alarm_lost = count[31:16];
  for (int entry = 0; entry < int'(count[4:0]); entry++) begin
    bit [31:0] data0;
    bit [31:0] data1;
    read_fault(data0, data1);
    pkc_alarm_match(data0, data1);
    env.reg_write(REG_FAULT_POP, 32'h1);
  end
endtask

task pkc_alarm_pop_until(longint unsigned end_cycle);
  while (now_cycle() < end_cycle) begin
    pkc_alarm_pop();
    env.wait_cycles(PKC_ALARM_POLL_CYCLES);
    if (now_cycle() < pkc_alarm_next_report) continue;
    cie_report::info($sformatf(
                     "%0d requests issued, %0d answered, %0d SLVERR, %0d key-wait entries",
                     pkc_alarm_issued,
                     pkc_alarm_answered,
                     pkc_alarm_refused,
                     pkc_alarm_logged.size()
                     ));
    pkc_alarm_next_report = now_cycle() + PKC_ALARM_REPORT_CYCLES;
  end
endtask

// Traffic through a health alarm with KEY_WAIT_LIMIT at 300, then under a limit the alarm
// cannot reach, then after the clear until a tracker's worth of later requests is answered.
// Only requests issued before the limit is raised may time out, and every later one must be
// answered OKAY.
task pkc_alarm_run(bit writes, int unsigned outstanding);
  longint unsigned alarm_cycle;
  int unsigned alarm_refused;
  string kinds = writes ? "reads and whole-line writes" : "reads";
  pkc_alarm_running = 1'b1;
  pkc_alarm_stopped = 1'b0;
  pkc_alarm_either  = 1'b1;
  cie_report::info($sformatf("KEY_WAIT_LIMIT %0d, then a stuck raw bit", PKC_ALARM_WAIT_LIMIT));
  env.reg_write(REG_KEY_WAIT_LIMIT, PKC_ALARM_WAIT_LIMIT);
  path_alarm_on(alarm_cycle);
  pkc_alarm_next_report = alarm_cycle + PKC_ALARM_REPORT_CYCLES;

  cie_report::info($sformatf(
                   "%0d %s outstanding over %0d lines for %0d cycles of the alarm",
                   outstanding,
                   kinds,
                   pkc_alarm_pool.size(),
                   PKC_ALARM_CYCLES
                   ));
  fork
    pkc_alarm_traffic(writes, outstanding);
  join_none
  pkc_alarm_pop_until(alarm_cycle + PKC_ALARM_CYCLES);

  cie_report::info($sformatf(
                   "KEY_WAIT_LIMIT %0d for the last %0d cycles of the alarm",
                   PKC_ALARM_RAISED_LIMIT,
                   PKC_ALARM_RAISED_CYCLES
                   ));
  env.reg_write(REG_KEY_WAIT_LIMIT, PKC_ALARM_RAISED_LIMIT);
  pkc_alarm_either = 1'b0;
  pkc_alarm_pop_until(now_cycle() + PKC_ALARM_RAISED_CYCLES);
  alarm_refused = pkc_alarm_refused;

  cie_report::info("alarm cleared, traffic goes on");
  path_alarm_off();
  pkc_alarm_pop_until(now_cycle() + PKC_ALARM_CLEAR_CYCLES);
  while (pkc_alarm_checked < outstanding) pkc_alarm_pop_until(now_cycle() + PKC_ALARM_POLL_CYCLES);

  cie_report::info("traffic stopped, waiting for every response");
  pkc_alarm_running = 1'b0;
  while (!pkc_alarm_stopped) pkc_alarm_pop_until(now_cycle() + PKC_ALARM_POLL_CYCLES);
  env.wait_idle();
  fault_settle();
  pkc_alarm_pop();

  cie_report::info($sformatf(
                   "%0d requests answered, %0d SLVERR, %0d key-wait entries, %0d entries lost, %0d issued after the limit was raised",
                   pkc_alarm_answered,
                   pkc_alarm_refused,
                   pkc_alarm_logged.size(),
                   pkc_alarm_lost,
                   pkc_alarm_checked
                   ));
  cie_report::check(pkc_alarm_answered == pkc_alarm_issued, $sformatf(
                    "%0d of %0d requests answered", pkc_alarm_answered, pkc_alarm_issued));
  cie_report::check(alarm_refused > 0, $sformatf(
                    "no request reached KEY_WAIT_LIMIT %0d in %0d cycles of the alarm",
                    PKC_ALARM_WAIT_LIMIT,
                    PKC_ALARM_CYCLES
                    ));
  foreach (pkc_alarm_logged[index]) begin
    cie_report::check(pkc_alarm_logged[index].resp == AXI_RESP_SLVERR, $sformatf(
                      "%s answered %s has a key-wait entry",
                      pkc_alarm_logged[index].describe(),
                      resp_name(
                          pkc_alarm_logged[index].resp
                      )
                      ));
  end
  cie_report::check(pkc_alarm_open.size() == pkc_alarm_lost, $sformatf(
                    "%0d requests answered SLVERR without a key-wait entry, %0d entries lost",
                    pkc_alarm_open.size(),
                    pkc_alarm_lost
                    ));
  ctr_expect_log_empty("after the traffic");
endtask

// Read back every line given and compare DRAM with the ciphertext of the expected plaintext.
// Only a few reads are kept outstanding, because the pages k x 4,096 share their metadata cache
// sets and many walks at once keep evicting each other's lines.
task pkc_alarm_read_back(const ref addr_t lines[$]);
  cie_report::info($sformatf(
                   "read-back of %0d lines, %0d outstanding", lines.size(), WALK_WAIT_OUTSTANDING));
  foreach (lines[index]) begin
    while (llc.pending() >= WALK_WAIT_OUTSTANDING) env.wait_cycles(1);
    void'(ctr_read(random_id(16), lines[index]));
    if (index % 32 == 31)
      cie_report::info($sformatf("%0d reads of the read-back issued", index + 1));
  end
  env.wait_idle();
  foreach (lines[index]) void'(ctr_check_image(WALK_WAIT_KEY_ID, line_of(lines[index]), 1'b0));
endtask

// Reads whose walks need tree keys wait through a health alarm, many of them to the key-wait
// limit, while the page-key cache has no room for all their keys
task pkc_alarm_walk_reads();
  bit ready;
  addr_t written[$];
  env.cycle_budget = PKC_ALARM_BUDGET;
  env.stall_limit  = 20_000;
  pkc_alarm_footprint(64, written);
  pkc_alarm_prepare(written, ready);
  if (!ready) return;
  for (int unsigned k = 1; k <= PKC_ALARM_READ_PAGES; k++) begin
    addr_t page_base = pkc_alarm_page_base(64'(k) * WALK_WAIT_STRIDE);
    for (int line = 0; line < 64; line++) pkc_alarm_pool.push_back(line_address(page_base, line));
  end
  pkc_alarm_run(1'b0, PKC_ALARM_READS);
  pkc_alarm_read_back(written);
  ctr_expect_log_empty("after the read-back");
  ctr_finish();
endtask

// Reads and whole-line writes over more counter blocks than the metadata cache holds, so that
// write-back chains and walks wait for tree keys through a health alarm
task pkc_alarm_writeback();
  bit ready;
  env.cycle_budget = PKC_ALARM_BUDGET;
  env.stall_limit  = 20_000;
  pkc_alarm_footprint(MDC_LINES, pkc_alarm_pool);
  pkc_alarm_prepare(pkc_alarm_pool, ready);
  if (!ready) return;
  pkc_alarm_run(1'b1, TRACKERS);
  pkc_alarm_read_back(pkc_alarm_pool);
  ctr_expect_log_empty("after the read-back");
  ctr_finish();
endtask

// Walks and writes held behind one metadata cache set through a health alarm

localparam bit HELD_SET_LARGE = (BEATS == 1);
localparam int unsigned HELD_SET_GROUPS = 4;
localparam int unsigned HELD_SET_GROUP_PAGES = 8;
localparam int unsigned HELD_SET_FIRST_PAGE = HELD_SET_LARGE ? 40 : 8;
localparam int unsigned HELD_SET_GROUP_STRIDE = HELD_SET_LARGE ? 512 : 128;
localparam int unsigned HELD_SET_NODE_PAGE = HELD_SET_LARGE ? 70 : 18;
localparam int unsigned HELD_SET_WALK_PAGE = HELD_SET_LARGE ? 69 : 17;
localparam int unsigned HELD_SET_PRISTINE_PAGE = 2;
localparam int unsigned HELD_SET_PRISTINE_LINE = 9;
localparam int unsigned HELD_SET_KEY_WAIT_LIMIT = 2000;
localparam int unsigned HELD_SET_WRITE_GAP = 200;
localparam int unsigned HELD_SET_WALK_READ_DELAY = 400;
localparam int unsigned HELD_SET_PRISTINE_READ_DELAY = 1000;
localparam int unsigned HELD_SET_ALARM_CYCLES = 20_000;
localparam int unsigned HELD_SET_ANSWER_CYCLES = 256;
localparam bit [AXI_ID_W-1:0] HELD_SET_WRITE_ID = 8'h20;
localparam bit [AXI_ID_W-1:0] HELD_SET_WALK_ID = 8'h30;
localparam bit [AXI_ID_W-1:0] HELD_SET_PRISTINE_ID = 8'h31;

// One memory access A for each line of the path, fetched in turn before the walk counts
localparam int unsigned HELD_SET_WALK_ALLOWANCE =
    cie_pkc_pkg::PATH_LINES * cie_pkc_pkg::MEM_ACCESS_CYCLES;
localparam int unsigned HELD_SET_LATEST_ANSWER =
    HELD_SET_KEY_WAIT_LIMIT + HELD_SET_ANSWER_CYCLES + HELD_SET_WALK_ALLOWANCE;

// Requests issued through the alarm, with their names, reports and fault entries
cie_axi_txn held_set_requests[$];
string held_set_names[$];
bit held_set_reported[$];
bit held_set_logged[$];

// Pages whose first writes come during the alarm, their counter blocks in the set of each
// group's first block
function int unsigned held_set_late_page(int unsigned index);
  int unsigned small_pages[4] = '{24, 40, 56, 152};
  int unsigned large_pages[4] = '{104, 168, 232, 296};
  return HELD_SET_LARGE ? large_pages[index] : small_pages[index];
endfunction

// Record a request and wait for its address handshake
task held_set_track(string name, cie_axi_txn txn);
  held_set_requests.push_back(txn);
  held_set_names.push_back(name);
  held_set_reported.push_back(1'b0);
  held_set_logged.push_back(1'b0);
  while (txn.accept_cycle == 0) env.wait_cycles(1);
  cie_report::info($sformatf("%s, %s, accepted at cycle %0d", name, txn.describe(), txn.accept_cycle
                   ));
endtask

function void held_set_report_answers();
  foreach (held_set_requests[index]) begin
    cie_axi_txn txn = held_set_requests[index];
    if (txn.done_cycle == 0 || held_set_reported[index]) continue;
    held_set_reported[index] = 1'b1;
    cie_report::info($sformatf(
                     "%s answered %s at cycle %0d, %0d cycles after acceptance",
                     held_set_names[index],
                     resp_name(
                         txn.resp
                     ),
                     txn.done_cycle,
                     txn.done_cycle - txn.accept_cycle
                     ));
  end
endfunction

task held_set_wait_until(longint unsigned stop);
  while (now_cycle() < stop) begin
    env.wait_cycles(1);
    held_set_report_answers();
  end
endtask

// Check an answer during the alarm, and the timing of a SLVERR
function void held_set_check_answer(int unsigned index, longint unsigned clear_cycle,
                                    bit must_refuse);
  cie_axi_txn txn = held_set_requests[index];
  string name = held_set_names[index];
  longint unsigned latency = txn.done_cycle - txn.accept_cycle;
  bit answered = txn.done_cycle != 0 && txn.done_cycle < clear_cycle;
  string state = (txn.done_cycle == 0) ? "still waiting" : $sformatf(
      "answered at cycle %0d", txn.done_cycle
  );
  cie_report::check(answered, $sformatf(
                    "%s not answered during the alarm (accepted at cycle %0d, alarm cleared at cycle %0d, %s)",
                    name,
                    txn.accept_cycle,
                    clear_cycle,
                    state
                    ));
  if (!answered) return;
  if (must_refuse)
    cie_report::check(
        txn.resp == AXI_RESP_SLVERR, $sformatf(
        "%s answered %s, expected SLVERR at the key-wait limit", name, resp_name(txn.resp)));
  if (txn.resp != AXI_RESP_SLVERR) return;
  cie_report::check(latency >= HELD_SET_KEY_WAIT_LIMIT && latency <= HELD_SET_LATEST_ANSWER,
                    $sformatf(
                    "%s answered SLVERR %0d cycles after acceptance, expected %0d to %0d",
                    name,
                    latency,
                    HELD_SET_KEY_WAIT_LIMIT,
                    HELD_SET_LATEST_ANSWER
                    ));
endfunction

// Pop every entry and match it to a request answered SLVERR, then look for one that has none
task held_set_pop_faults();
  bit [31:0] count;
  env.reg_read(REG_FAULT_COUNT, count);
  cie_report::info($sformatf("fault log holds %0d entries, %0d lost", count[4:0], count[31:16]));
  cie_report::check(count[31:16] == 0, $sformatf(
                    "%0d fault entries lost with at most %0d requests to log",
                    count[31:16],
                    held_set_requests.size()
                    ));
  repeat (count[4:0]) begin
    bit [31:0] data0;
    bit [31:0] data1;
    int found = -1;
    read_fault(data0, data1);
    foreach (held_set_requests[index]) begin
      cie_axi_txn txn = held_set_requests[index];
      cie_reg_model::fault_t fault = env.regs.fault_entry(
          line_of(txn.addr), 8'(txn.id), txn.write, FAULT_KEY_WAIT
      );
      if (held_set_logged[index] || txn.resp != AXI_RESP_SLVERR) continue;
      if (data0 == cie_reg_model::fault_data0(fault) && data1 == cie_reg_model::fault_data1(fault))
        found = index;
    end
    cie_report::check(found >= 0, $sformatf(
                      "fault entry DATA1 %08h DATA0 %08h (type %0d, ID %02h) is not the type 8 entry of a request answered SLVERR",
                      data1,
                      data0,
                      data1[27:24],
                      data1[15:8]
                      ));
    if (found >= 0) begin
      held_set_logged[found] = 1'b1;
      cie_report::info($sformatf("type 8 entry of %s", held_set_names[found]));
    end
    env.reg_write(REG_FAULT_POP, 32'h1);
  end
  foreach (held_set_requests[index]) begin
    if (held_set_requests[index].resp != AXI_RESP_SLVERR) continue;
    cie_report::check(held_set_logged[index], $sformatf(
                      "%s answered SLVERR without a type 8 entry of its own", held_set_names[index]
                      ));
  end
endtask

// Write-back chains of one metadata cache set wait for tree keys through a health alarm.
// Writes to new pages of the set reach the key-wait limit, and reads behind them must still be
// answered while the alarm lasts, the read on a pristine path with OKAY.
task meta_alarm_held_set();
  bit ready;
  bit [31:0] status;
  addr_t written[$];
  addr_t untouched[$];
  addr_t walk_address = walk_wait_address(HELD_SET_WALK_PAGE);
  addr_t pristine_address = line_address(
      pkc_alarm_page_base(HELD_SET_PRISTINE_PAGE), HELD_SET_PRISTINE_LINE
  );
  cie_axi_txn write;
  cie_axi_txn walk_read;
  cie_axi_txn pristine_read;
  longint unsigned alarm_cycle;
  longint unsigned clear_cycle;
  env.cycle_budget = PKC_ALARM_BUDGET;
  env.stall_limit  = 2 * HELD_SET_ALARM_CYCLES;
  walk_wait_bring_up(ready, WALK_WAIT_REGION_BASE + 32'((64'd1 << PAGES_LOG2) - 1));
  if (!ready) return;

  // Fill four groups whose level-1 nodes share a set
  for (int unsigned group = 0; group < HELD_SET_GROUPS; group++) begin
    int unsigned first = HELD_SET_FIRST_PAGE + group * HELD_SET_GROUP_STRIDE;
    for (int unsigned page = first; page < first + HELD_SET_GROUP_PAGES; page++) begin
      written.push_back(walk_wait_address(page));
    end
  end
  cie_report::info($sformatf(
                   "whole-line writes to pages %0d + %0d k to %0d + %0d k for k = 0 to %0d",
                   HELD_SET_FIRST_PAGE,
                   HELD_SET_GROUP_STRIDE,
                   HELD_SET_FIRST_PAGE + HELD_SET_GROUP_PAGES - 1,
                   HELD_SET_GROUP_STRIDE,
                   HELD_SET_GROUPS - 1
                   ));
  foreach (written[index]) begin
    while (llc.pending() >= WALK_WAIT_OUTSTANDING) env.wait_cycles(1);
    void'(ctr_write_line(random_id(16), written[index], ctr_pattern(line_of(written[index]), 1)));
  end
  env.wait_idle();

  // Write beside the page read later, then let the chains finish
  cie_report::info($sformatf("whole-line write to page %0d", HELD_SET_NODE_PAGE));
  written.push_back(walk_wait_address(HELD_SET_NODE_PAGE));
  void'(ctr_write_line(random_id(16), written[$], ctr_pattern(line_of(written[$]), 1)));
  walk_wait_ports_idle();
  pkc_wait_quiet();
  expect_fault_count(0, 0);

  // Raise the alarm
  cie_report::info($sformatf("KEY_WAIT_LIMIT %0d, then a stuck raw bit", HELD_SET_KEY_WAIT_LIMIT));
  env.reg_write(REG_KEY_WAIT_LIMIT, HELD_SET_KEY_WAIT_LIMIT);
  path_alarm_on(alarm_cycle);

  // Write new pages of the set
  for (int unsigned index = 0; index < HELD_SET_GROUPS; index++) begin
    addr_t address = walk_wait_address(held_set_late_page(index));
    untouched.push_back(address);
    ctr_line_fails[line_of(address)] = 1'b1;
    if (index > 0) held_set_wait_until(write.accept_cycle + HELD_SET_WRITE_GAP);
    write = ctr_write_line(HELD_SET_WRITE_ID + AXI_ID_W'(index), address,
                           ctr_pattern(line_of(address), 2));
    held_set_track($sformatf("write of page %0d", held_set_late_page(index)), write);
  end

  // Read a fresh line under the held node, then one on a pristine path
  held_set_wait_until(write.accept_cycle + HELD_SET_WALK_READ_DELAY);
  ctr_line_open[line_of(walk_address)] = 1'b1;
  walk_read = ctr_read(HELD_SET_WALK_ID, walk_address);
  held_set_track($sformatf("read of page %0d", HELD_SET_WALK_PAGE), walk_read);
  held_set_wait_until(walk_read.accept_cycle + HELD_SET_PRISTINE_READ_DELAY);
  pristine_read = ctr_read(HELD_SET_PRISTINE_ID, pristine_address);
  held_set_track($sformatf(
                 "read of line %0d of page %0d", HELD_SET_PRISTINE_LINE, HELD_SET_PRISTINE_PAGE),
                 pristine_read);

  // Hold the alarm
  cie_report::info($sformatf("alarm held for %0d cycles", HELD_SET_ALARM_CYCLES));
  held_set_wait_until(pristine_read.accept_cycle + HELD_SET_ALARM_CYCLES);
  env.reg_read(REG_STATUS, status);
  clear_cycle = now_cycle();
  held_set_report_answers();
  cie_report::check((status & STATUS_HEALTH_ALARM) != 0, $sformatf(
                    "STATUS %08h shows no health alarm before the clear", status));

  // Check the answers given during the alarm
  cie_report::info(
      $sformatf(
      "answers by cycle %0d, %0d cycles into the alarm", clear_cycle, clear_cycle - alarm_cycle));
  for (int unsigned index = 0; index < HELD_SET_GROUPS; index++) begin
    held_set_check_answer(index, clear_cycle, 1'b1);
  end
  held_set_check_answer(HELD_SET_GROUPS, clear_cycle, 1'b0);
  held_set_check_answer(HELD_SET_GROUPS + 1, clear_cycle, 1'b0);
  if (pristine_read.done_cycle != 0 && pristine_read.done_cycle < clear_cycle)
    cie_report::check(pristine_read.resp == AXI_RESP_OKAY, $sformatf(
                      "%s answered %s, expected OKAY because its path needs no new key",
                      held_set_names[HELD_SET_GROUPS+1],
                      resp_name(
                          pristine_read.resp
                      )
                      ));

  // Clear the alarm and drain
  cie_report::info("alarm cleared");
  path_alarm_off();
  cie_report::info($sformatf(
                   "DRBG seeded again %0d cycles after the clear", now_cycle() - clear_cycle));
  while (llc.pending() > 0) held_set_wait_until(now_cycle() + 1);
  fault_settle();
  held_set_report_answers();
  held_set_pop_faults();

  // Read back every line
  foreach (untouched[index]) ctr_line_fails.delete(line_of(untouched[index]));
  ctr_line_open.delete(line_of(walk_address));
  pkc_alarm_read_back(written);
  untouched.push_back(walk_address);
  untouched.push_back(pristine_address);
  cie_report::info($sformatf("read-back of %0d lines never written", untouched.size()));
  foreach (untouched[index]) void'(ctr_read(random_id(16), untouched[index]));
  env.wait_idle();

  // the chains released after the clear can still be writing back
  pkc_wait_quiet();
  fault_settle();
  ctr_expect_log_empty("after the read-back");
  ctr_finish();
endtask

// Zeroize under counter-mode load, during a page-key derivation and during an activation
task ctr_zeroize_under_load();
  bit ready;
  addr_t base;
  addr_t other_base;
  bit [31:0] status;
  env.cycle_budget = 2_500_000;
  env.stall_limit  = 20_000;
  ovf_bring_up(2, ready);
  if (!ready) return;
  base = ctr_region_base(0);
  other_base = ctr_region_base(1);
  ctr_fill(base, 128);
  ctr_fill(other_base, 64);
  backpressure_on();

  cie_report::info("zeroize under mixed counter-mode load");
  ctr_key_open[0] = 1'b1;
  for (int count = 0; count < 200; count++) begin
    bit write = $urandom_range(1);
    void'(ctr_random_burst(write, base, 128, 64, 8));
    if (count % 5 == 0) void'(ctr_random_burst(write, other_base, 64, 64, 8));
    if (count == 90) begin
      env.zeroize_key(0);
      ctr_key_open.delete(0);
      ctr_key_refused[0] = 1'b1;
    end
    while (llc.ar_queue.size() + llc.aw_queue.size() > 16) env.wait_cycles(1);
  end
  env.wait_idle();
  expect_within(key_vector(REG_KEY_BUSY_LO, 0), 32'd0, key_bit(0), 10_000);
  env.load_key(0, masters[0]);
  ctr_key_refused.delete(0);
  ctr_read_back(base, 128);

  cie_report::info("zeroize while fresh pages derive their session keys");
  ctr_key_open[0] = 1'b1;
  for (int page = 0; page < 8; page++) begin
    addr_t address = base + addr_t'(60 + page) * PAGE_BYTES;
    void'(ctr_write_line(random_id(16), address, ctr_pattern(line_of(address), 20)));
    void'(ctr_read(random_id(16), address + 40'h40));
  end
  env.wait_cycles(4);
  env.zeroize_key(0);
  ctr_key_open.delete(0);
  ctr_key_refused[0] = 1'b1;
  env.wait_idle();
  expect_within(key_vector(REG_KEY_BUSY_LO, 0), 32'd0, key_bit(0), 10_000);

  cie_report::info("a never-written line of the zeroized key ID is refused");
  begin
    line_addr_t fresh = line_of(base + 100 * PAGE_BYTES);
    bit [1:0] resp;
    ctr_attacked_read(fresh, 8'h6B, resp);
    cie_report::check(
        resp == AXI_RESP_SLVERR, $sformatf(
        "never-written line %09h of zeroized key ID 0 read with %s", fresh, resp_name(resp)));
  end

  cie_report::info("zeroize while the reload activates");
  masters[0] = cie_env::random_key();
  env.load_key(0, masters[0], 1'b0);
  env.wait_cycles(20);
  env.zeroize_key(0);
  env.poll(REG_STATUS, STATUS_KEY_BUSY, 32'd0, "aborted LOAD", 20_000, status);
  env.reg_expect(REG_KEY_STATUS, {16'd0, 8'd0, 8'h04}, 32'h0000_FF04);
  env.reg_expect(key_vector(REG_KEY_CTR_VALID_LO, 0), 32'd0, key_bit(0));
  for (int line = 0; line < 4; line++) void'(ctr_read(random_id(16), line_address(base, line)));
  env.wait_idle();

  // a new master key makes the old ciphertext fail its tags, so the pages start afresh
  cie_report::info("reload with a new key and use the same pages");
  env.reg_write(REG_IRQ_STATUS, IRQ_KEY_DONE);
  env.load_key(0, masters[0]);
  ctr_key_refused.delete(0);
  for (int line = 0; line < 128; line++) begin
    ctr_poisoned[line_of(line_address(base, line))] = 1'b1;
  end
  ctr_fill(base, 128, 30);
  for (int page = 0; page < 8; page++) begin
    addr_t address = base + addr_t'(60 + page) * PAGE_BYTES;
    void'(ctr_write_line(random_id(16), address, ctr_pattern(line_of(address), 31)));
    void'(ctr_write_line(random_id(16), address + 40'h40, ctr_pattern(line_of(address) + 1, 31)));
  end
  env.wait_idle();
  ctr_read_back(base, 128);
  for (int line = 0; line < 128; line += 9) begin
    void'(ctr_check_image(0, line_of(line_address(base, line)), 1'b0));
  end
  ctr_read_back(other_base, 64);
  ctr_expect_log_empty("after the reload");
  ctr_finish();
endtask

// Counters

function int unsigned ovf_area_count(bit writes, addr_t base);
  int unsigned total = 0;
  if (writes) begin
    foreach (dram.line_writes[line]) begin
      if (addr_t'({line, 6'd0}) >> AREA_LOG2 == base >> AREA_LOG2) total += dram.line_writes[line];
    end
  end else begin
    foreach (dram.line_reads[line]) begin
      if (addr_t'({line, 6'd0}) >> AREA_LOG2 == base >> AREA_LOG2) total += dram.line_reads[line];
    end
  end
  return total;
endfunction

task counters_after_random();
  bit ready;
  int unsigned keys = (KEY_IDS < 4) ? KEY_IDS : 4;
  addr_t xts_base = TEST_BASE;
  addr_t bypass_base = TEST_BASE + 8 * PAGE_BYTES;
  bit [31:0] xts_page = 32'(xts_base >> PAGE_OFFSET_W);
  int unsigned counts[TRAFFIC_COUNTERS];
  int unsigned ctr_reads_ok = 0;
  bit ctr_pages[line_addr_t];
  bit xts_keys_used[int unsigned];
  bit [31:0] value[ALL_COUNTERS];
  int unsigned expected;
  env.cycle_budget = 1_500_000;
  foreach (counts[counter]) counts[counter] = 0;
  ovf_bring_up(2, ready);
  if (!ready) return;

  cie_report::info("XTS keys 2 and 3 and a bypass region");
  for (int unsigned slot = 2; slot < keys; slot++) begin
    masters[slot] = cie_env::random_key();
    env.load_key(slot, masters[slot]);
  end
  env.set_region(2, xts_page, xts_page + 3, POLICY_XTS, 8'd2);
  env.set_region(3, xts_page + 4, xts_page + 7, POLICY_XTS, 8'(keys - 1));
  env.set_region(4, xts_page + 8, xts_page + 11, POLICY_BYPASS, 8'd0);

  cie_report::info("random bursts over counter mode, XTS and bypass, with error bursts");
  for (int counter = 0; counter < int'(ALL_COUNTERS); counter++) begin
    env.reg_read(counter_address(counter), value[counter]);
  end
  for (int counter = 0; counter < int'(ALL_COUNTERS); counter++) begin
    if (counter < int'(TRAFFIC_COUNTERS) || counter == int'(COUNT_OVERFLOWS)) begin
      cie_report::check(value[counter] == 0, $sformatf(
                        "%s reads %0d before any traffic", counter_name(counter), value[counter]));
    end
  end
  llc.keep_finished = 1'b1;
  backpressure_on();
  for (int count = 0; count < 900; count++) begin
    int unsigned kind = $urandom_range(9);
    bit write = ($urandom_range(99) < 50);
    if (kind < 3) void'(ctr_random_burst(write, ctr_region_base(0), 256, 256, 32));
    else if (kind < 5)
      void'(ctr_random_burst(write, ctr_region_base(1) + 3 * PAGE_BYTES, 128, 256, 32));
    else if (kind < 6) void'(random_burst(write, xts_base, 512, 256, 32));
    else if (kind < 8) void'(random_burst(write, bypass_base, 256, 256, 32));
    else if (kind < 9)
      void'(request(
          write, random_id(16), line_address(bypass_base, 3), 4, BEAT_SIZE, AXI_BURST_FIXED
      ));
    else void'(request(write, random_id(16), line_address(CTR_AREA, $urandom_range(63)), BEATS));
    while (llc.ar_queue.size() + llc.aw_queue.size() > 16) env.wait_cycles(1);
    if (count % 100 == 50)
      env.reg_read(counter_address($urandom_range(ALL_COUNTERS - 1)), value[0]);
  end
  env.wait_idle();
  llc.set_backpressure(100, 100);
  dram.set_backpressure(100, 100);
  env.wait_cycles(500);

  foreach (llc.finished[index]) begin
    cie_axi_txn txn = llc.finished[index];
    if (txn.illegal) begin
      count_response(txn, counts);
      continue;
    end
    foreach (txn.beat_addr[beat]) begin
      line_addr_t line = line_of(txn.beat_addr[beat]);
      bit counter_mode;
      if (beat > 0 && line == line_of(txn.beat_addr[beat-1])) continue;
      counter_mode = env.regs.policy(line) == POLICY_CTR && !env.regs.access_fault(line);
      counts[txn.write?COUNT_WRITE : COUNT_READ]++;
      if (counter_mode ? ctr_fails(line) : env.regs.refused(line)) counts[COUNT_ERROR]++;
      if (!env.regs.access_fault(line)) counts[COUNT_BYPASS+env.regs.policy(line)]++;
      // Every counter-mode read looks up its counter. A whole-line write to a
      // page of known major may not, so writes give no lower bound.
      if (counter_mode) begin
        if (!txn.write) ctr_reads_ok++;
        ctr_pages[ovf_page_of(line)] = 1'b1;
      end
      if (env.regs.policy(line) == POLICY_XTS) xts_keys_used[int'(env.regs.key_id(line))] = 1'b1;
    end
  end
  llc.finished.delete();
  llc.keep_finished = 1'b0;

  // The traffic counters are exact against the testbench's own count of line runs, and the
  // memory counters against the DRAM model, which sees every access the engine issues.
  cie_report::info("every counter after the traffic");
  for (int counter = 0; counter < int'(ALL_COUNTERS); counter++) begin
    env.reg_read(counter_address(counter), value[counter]);
  end
  for (int counter = 0; counter < int'(TRAFFIC_COUNTERS); counter++) begin
    cie_report::check(
        value[counter] == counts[counter], $sformatf(
        "%s reads %0d, expected %0d", counter_name(counter), value[counter], counts[counter]));
  end
  expected = ovf_area_count(1'b0, CTR_AREA) + ovf_area_count(1'b0, TREE_AREA);
  cie_report::check(value[COUNT_META_FETCHES] == expected, $sformatf(
                    "CNT_META_FETCHES reads %0d, DRAM saw %0d counter block and node reads",
                    value[COUNT_META_FETCHES],
                    expected
                    ));
  expected = ovf_area_count(1'b0, TAG_AREA);
  cie_report::check(
      value[COUNT_TAG_FETCHES] == expected, $sformatf(
      "CNT_TAG_FETCHES reads %0d, DRAM saw %0d tag line reads", value[COUNT_TAG_FETCHES], expected
      ));
  expected = ovf_area_count(1'b1, CTR_AREA) + ovf_area_count(1'b1, TREE_AREA) +
      ovf_area_count(1'b1, TAG_AREA);
  cie_report::check(value[COUNT_META_WRITES] == expected, $sformatf(
                    "CNT_META_WRITES reads %0d, DRAM saw %0d metadata and tag line writes",
                    value[COUNT_META_WRITES],
                    expected
                    ));
  cie_report::check(value[COUNT_CTR_HITS] + value[COUNT_CTR_MISSES] >= ctr_reads_ok, $sformatf(
                    "CNT_CTR_HITS %0d and CNT_CTR_MISSES %0d sum below the %0d counter-mode reads",
                    value[COUNT_CTR_HITS],
                    value[COUNT_CTR_MISSES],
                    ctr_reads_ok
                    ));
  cie_report::check(value[COUNT_KEY_MISSES] >= ctr_pages.size() + xts_keys_used.size(), $sformatf(
                    "CNT_KEY_MISSES reads %0d, below %0d counter-mode pages and %0d XTS keys",
                    value[COUNT_KEY_MISSES],
                    ctr_pages.size(),
                    xts_keys_used.size()
                    ));
  cie_report::check(value[COUNT_OVERFLOWS] == 0, $sformatf(
                    "CNT_OVERFLOWS reads %0d without a line at minor 127", value[COUNT_OVERFLOWS]));
  cie_report::info($sformatf(
                   "%0d read runs, %0d write runs, %0d errors, %0d counter-mode reads on %0d pages",
                   counts[COUNT_READ],
                   counts[COUNT_WRITE],
                   counts[COUNT_ERROR],
                   ctr_reads_ok,
                   ctr_pages.size()
                   ));
  ctr_finish();
endtask

// Fault log contents and interrupts

task fault_log_contents();
  bit ready;
  addr_t base;
  addr_t bypass_base = TEST_BASE;
  line_addr_t victim;
  cie_reg_model::fault_t expected[$];
  bit [31:0] data;
  bit [1:0] resp;
  int unsigned limit = 300;
  env.cycle_budget = 1_500_000;
  env.stall_limit  = 20_000;
  ovf_bring_up(2, ready);
  if (!ready) return;
  base   = ctr_region_base(1);
  victim = line_of(line_address(base, 9));
  env.reg_write(REG_IRQ_ENABLE, 32'h7F);
  env.reg_write(REG_IRQ_STATUS, 32'h7F);
  expect_irq(32'd0, 32'h7F);
  ctr_fill(base, 32);

  cie_report::info("data memory error on a bypass read, type 6");
  memory_fault("bypass read", 1'b0, 1'b0, line_address(bypass_base, 0), AXI_RESP_SLVERR, 8'h31,
               expected);
  expect_irq(IRQ_FAULT_LOGGED, 32'h7F);

  cie_report::info("data tag mismatch with lockdown, type 1");
  env.reg_write(key_vector(REG_LOCKDOWN_EN_LO, 1), key_bit(1));
  dram.flip_bit(victim, $urandom_range(LINE_W - 1));
  ctr_poisoned[victim] = 1'b1;
  ctr_attacked_read(victim, 8'h32, resp);
  cie_report::check(resp == AXI_RESP_SLVERR, $sformatf("tampered line read with %s", resp_name(resp)
                    ));
  ctr_key_refused[1] = 1'b1;
  env.regs.key_state[1] = cie_reg_model::KEY_NONE;
  expect_within(key_vector(REG_KEY_LOCKED_LO, 1), key_bit(1), key_bit(1), 2000);
  fault_settle();
  expected.push_back(env.regs.fault_entry(victim, 8'h32, 1'b0, FAULT_DATA_TAG));
  expect_fault_count(expected.size(), 0);
  expect_irq(IRQ_FAULT_LOGGED | IRQ_LOCKDOWN, 32'h7F);

  cie_report::info("key-wait limit through a health alarm, type 8");
  env.reg_write(REG_KEY_WAIT_LIMIT, limit);
  cie_entropy::stuck_value = $urandom_range(1);
  cie_entropy::stuck = 1'b1;
  env.poll(REG_STATUS, STATUS_HEALTH_ALARM, STATUS_HEALTH_ALARM, "health alarm", 20_000, data);
  expect_irq(IRQ_HEALTH | IRQ_FAULT_LOGGED | IRQ_LOCKDOWN, 32'h7F);
  begin
    addr_t address = ctr_region_base(0) + 50 * PAGE_BYTES;
    ctr_line_fails[line_of(address)] = 1'b1;
    void'(ctr_write_line(8'h33, address, ctr_pattern(line_of(address), 1)));
    env.wait_idle();
    fault_settle();
    expected.push_back(env.regs.fault_entry(
                       line_of(address), 8'h33, 1'b1, cie_reg_model::FAULT_KEY_WAIT));
  end
  expect_fault_count(expected.size(), 0);

  cie_report::info("alarm cleared, fields and order of the first entries");
  cie_entropy::stuck = 1'b0;
  env.reg_write(REG_HEALTH_CTRL, 32'h1);
  env.poll(REG_STATUS, 32'hC, 32'h8, "reseed after the alarm clear", 50_000, data);
  foreach (expected[index]) pop_fault(expected[index]);
  expect_empty_log(0);
  expected.delete();

  cie_report::info("more faults than entries");
  for (int index = 0; index < int'(FAULT_LOG_ENTRIES) + 5; index++) begin
    addr_t address = line_address(bypass_base, 8 + index);
    bit [7:0] id = 8'h40 + 8'(index);
    dram.read_error[line_of(address)] = (index % 2) ? AXI_RESP_DECERR : AXI_RESP_SLVERR;
    void'(llc.read(id, address));
    env.wait_idle();
    fault_settle();
    expected.push_back(env.regs.fault_entry(
                       line_of(address), id, 1'b0, cie_reg_model::FAULT_DATA_MEMORY));
  end
  dram.read_error.delete();
  expect_fault_count(FAULT_LOG_ENTRIES, 5);
  expect_irq(IRQ_HEALTH | IRQ_FAULT_LOGGED | IRQ_FAULT_LOST | IRQ_LOCKDOWN, 32'h7F);
  for (int index = 0; index < int'(FAULT_LOG_ENTRIES); index++) pop_fault(expected[index]);
  expect_empty_log(5);
  env.reg_write(REG_FAULT_POP, 32'h2);
  expect_empty_log(0);

  cie_report::info("every interrupt bit clears by writing one to it alone");
  for (int bit_index = 0; bit_index < 7; bit_index++) begin
    bit [31:0] status;
    env.reg_read(REG_IRQ_STATUS, status);
    env.reg_write(REG_IRQ_STATUS, 32'd1 << bit_index);
    expect_irq(status & ~(32'd1 << bit_index), 32'h7F);
  end

  cie_report::info("lock cleared by software, key command done on the reload");
  env.zeroize_key(1);
  expect_within(key_vector(REG_KEY_LOCKED_LO, 1), 32'd0, key_bit(1), 2000);
  expect_within(key_vector(REG_KEY_BUSY_LO, 1), 32'd0, key_bit(1), 5000);
  expect_irq(32'd0, 32'h7F);
  env.load_key(1, masters[1]);
  expect_irq(IRQ_KEY_DONE, 32'h7F);
  env.reg_write(REG_IRQ_STATUS, IRQ_KEY_DONE);
  expect_irq(32'd0, 32'h7F);
  ctr_key_refused.delete(1);
  void'(ctr_write_line(random_id(16), {victim, 6'd0}, ctr_pattern(victim, 4)));
  env.wait_idle();
  ctr_read_back(base, 32);
  expect_empty_log(0);
  expect_irq(32'd0, 32'h7F);
  ctr_finish();
endtask
