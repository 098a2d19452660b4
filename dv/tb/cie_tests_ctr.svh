// Counter-mode tests

// Counter-mode regions start one MiB into the protected window, 256 pages each
localparam addr_t CTR_BASE_ADDR = PROT_WINDOW + 40'h10_0000;
localparam int unsigned CTR_REGION_PAGES = 256;
localparam int unsigned CTR_FOOTPRINT_PAGES = (BEATS == 1) ? 16 : 4;
localparam int unsigned CTR_FOOTPRINT_LINES = CTR_FOOTPRINT_PAGES * 64;
localparam int unsigned CTR_READ_LATENCY_LIMIT = 8;
localparam int unsigned CTR_TREE_TIMEOUT = 20_000;
localparam bit [3:0] FAULT_DATA_TAG = 4'd1;
localparam bit [3:0] FAULT_KEY_WAIT = 4'd8;
localparam real CTR_NEW_PAGE_BUSY_TARGET = (BEATS == 1) ? 90.0 : 80.0;

// Derivation unit over one measured stream
typedef struct {
  longint unsigned cycles;
  longint unsigned busy;
  longint unsigned jobs;
  longint unsigned keys;
  real share;
  real keys_per_page;
} ctr_derivation_t;

key_t ctr_tree_master;
epoch_t ctr_epoch;

// Plaintext as the LLC must see it, zero since the tree was initialized, or the DRAM contents
// when the testbench checks its own expectations on bypass lines
line_t ctr_plain[line_addr_t];
bit ctr_plain_from_dram;
line_mask_t ctr_unknown[line_addr_t];

// Lines and key IDs whose accesses must fail, or may go either way
bit ctr_poisoned[line_addr_t];
bit ctr_line_fails[line_addr_t];
bit ctr_line_open[line_addr_t];
bit ctr_key_refused[int unsigned];
bit ctr_key_open[int unsigned];

// Requests whose expectations are fixed once they are accepted, each list in acceptance order
cie_axi_txn ctr_reads_waiting[$];
cie_axi_txn ctr_writes_waiting[$];
longint unsigned ctr_write_runs;
longint unsigned ctr_read_runs;
longint unsigned ctr_nonces_before;

// Worst response seen per ID since it was last cleared
bit [1:0] ctr_rresp_seen[int unsigned];
bit [1:0] ctr_bresp_seen[int unsigned];

// Bring-up

function addr_t ctr_region_base(int unsigned region);
  return CTR_BASE_ADDR + addr_t'(region * CTR_REGION_PAGES) * PAGE_BYTES;
endfunction

function addr_t ctr_tag_address(line_addr_t line);
  addr_t address = {line, 6'd0};
  return TAG_AREA + ((address - PROT_WINDOW) >> 3);
endfunction

// Areas, tree, tree key, data keys and one counter-mode region per key
task ctr_bring_up(int unsigned keys, output bit ready);
  bit [31:0] status;
  longint unsigned start;
  bit [31:0] page = 32'(CTR_BASE_ADDR >> PAGE_OFFSET_W);

  cie_report::info("metadata areas and protected window");
  env.set_area(REG_CTR_BASE_LO, CTR_AREA, 1'b1);
  env.set_area(REG_TAG_BASE_LO, TAG_AREA, 1'b1);
  env.set_area(REG_TREE_BASE_LO, TREE_AREA, 1'b1);
  env.set_area(REG_PROT_BASE_LO, PROT_WINDOW, 1'b1);
  env.start_entropy();

  cie_report::info("tree initialization");
  ready = 1'b0;
  env.reg_write(REG_TREE_CMD, 32'h1);
  status = '0;
  start  = now_cycle();
  while (now_cycle() < start + CTR_TREE_TIMEOUT) begin
    env.reg_read(REG_STATUS, status);
    if (status[0] && !status[5]) break;
    env.wait_cycles(32);
  end
  if (!status[0] || status[5]) begin
    cie_report::error($sformatf(
                      "STATUS.tree_ready not set %0d cycles after TREE_CMD (STATUS %08h), counter-mode traffic cannot run",
                      CTR_TREE_TIMEOUT,
                      status
                      ));
    return;
  end
  // the scoreboard hands the epoch over as it sees the same STATUS read end
  env.wait_cycles(2);
  if (cie_dpi_tree_epoch_known(ctr_epoch) == 0) begin
    cie_report::error(
        "tree epoch not handed to the model: the probe u_dut.u_mde.mde_ks_epoch_o is not compiled in");
    return;
  end
  cie_report::info($sformatf("tree ready, epoch %024h", ctr_epoch));

  cie_report::info("tree key");
  ctr_tree_master = cie_env::random_key();
  env.load_key(KEY_IDS, ctr_tree_master, 1'b0);
  env.poll(REG_STATUS, STATUS_KEY_BUSY, 32'd0, "LOAD of the tree key", 100_000, status);
  env.reg_expect(REG_KEY_STATUS, {16'd0, 8'(KEY_IDS), 8'h01}, 32'h0000_FF05);

  cie_report::info($sformatf("%0d data keys and their counter-mode regions", keys));
  for (int unsigned slot = 0; slot < keys; slot++) begin
    masters[slot] = cie_env::random_key();
    env.load_key(slot, masters[slot]);
    env.reg_expect(key_vector(REG_KEY_CTR_VALID_LO, slot), key_bit(slot), key_bit(slot));
    env.set_region(slot, page + slot * CTR_REGION_PAGES, page + (slot + 1) * CTR_REGION_PAGES - 1,
                   POLICY_CTR, 8'(slot));
  end
  ctr_start_watch();
  ready = 1'b1;
endtask

task ctr_start_watch();
  ctr_nonces_before = cie_dpi_nonce_count();
  fork
    ctr_watch();
    ctr_monitor();
  join_none
endtask

// Expectations

function cie_axi_txn ctr_read(bit [AXI_ID_W-1:0] id, addr_t address, int unsigned beats = BEATS,
                              int unsigned size = BEAT_SIZE, bit [1:0] burst = AXI_BURST_INCR);
  cie_axi_txn txn = llc.read(id, address, beats, size, burst);
  ctr_reads_waiting.push_back(txn);
  return txn;
endfunction

function cie_axi_txn ctr_write(bit [AXI_ID_W-1:0] id, addr_t address, int unsigned beats = BEATS,
                               int unsigned size = BEAT_SIZE, bit [1:0] burst = AXI_BURST_INCR);
  cie_axi_txn txn = llc.write(id, address, beats, size, burst);
  ctr_writes_waiting.push_back(txn);
  return txn;
endfunction

// Whole-line write of a given plaintext
function cie_axi_txn ctr_write_line(bit [AXI_ID_W-1:0] id, addr_t address, line_t value);
  cie_axi_txn txn = ctr_write(id, address);
  for (int beat = 0; beat < BEATS; beat++) txn.wdata[beat] = value[beat*DATA_W+:DATA_W];
  return txn;
endfunction

function line_t ctr_plain_line(line_addr_t line);
  if (ctr_plain.exists(line)) return ctr_plain[line];
  return ctr_plain_from_dram ? initial_line(line) : '0;
endfunction

function bit ctr_fails(line_addr_t line);
  return ctr_key_refused.exists(int'(env.regs.key_id(line))) || ctr_line_fails.exists(line);
endfunction

function bit ctr_open(line_addr_t line);
  return ctr_key_open.exists(int'(env.regs.key_id(line))) || ctr_line_open.exists(line);
endfunction

// Fix the outcome of every counter-mode request accepted at the last edge. The LLC model takes
// each channel's requests in the order they were queued, and an AW taken with an AR goes first.
task ctr_watch();
  forever begin
    @(negedge env.sys.clk);
    while (ctr_writes_waiting.size() > 0 && ctr_writes_waiting[0].accept_cycle != 0) begin
      cie_axi_txn txn = ctr_writes_waiting.pop_front();
      if (!txn.illegal) ctr_expect_write(txn);
    end
    while (ctr_reads_waiting.size() > 0 && ctr_reads_waiting[0].accept_cycle != 0) begin
      cie_axi_txn txn = ctr_reads_waiting.pop_front();
      if (!txn.illegal) ctr_expect_read(txn);
    end
  end
endtask

function void ctr_expect_read(cie_axi_txn txn);
  line_addr_t previous = '1;
  foreach (txn.beat_addr[beat]) begin
    line_addr_t line = line_of(txn.beat_addr[beat]);
    int unsigned chunk = chunk_of(txn.beat_addr[beat]);
    line_mask_t unknown = ctr_unknown.exists(line) ? ctr_unknown[line] : '0;
    line_t plain = ctr_plain_line(line);
    if (beat == 0 || line != previous) ctr_read_runs++;
    previous = line;
    if (ctr_fails(line) || ctr_poisoned.exists(line)) begin
      txn.exp_rresp[beat] = AXI_RESP_SLVERR;
      txn.exp_rdata[beat] = '0;
      txn.exp_rmask[beat] = '1;
      continue;
    end
    txn.exp_rresp[beat] = AXI_RESP_OKAY;
    txn.exp_rdata[beat] = plain[chunk*DATA_W+:DATA_W];
    txn.exp_rmask[beat] = expand_strobes(~unknown[chunk*STRB_W+:STRB_W]);
    if (ctr_open(line)) txn.either = 1'b1;
  end
endfunction

// Merge the burst into the plaintext, unless its line fails
function void ctr_expect_write(cie_axi_txn txn);
  line_addr_t touched[$];
  line_mask_t written[line_addr_t];
  line_t merged[line_addr_t];
  int unsigned runs[line_addr_t];
  line_addr_t previous = '1;
  bit failed = 1'b0;

  foreach (txn.beat_addr[beat]) begin
    line_addr_t line = line_of(txn.beat_addr[beat]);
    int unsigned chunk = chunk_of(txn.beat_addr[beat]);
    strb_t lanes = txn.wstrb[beat] & txn.beat_lanes[beat];
    if (!merged.exists(line)) begin
      merged[line] = ctr_plain_line(line);
      written[line] = '0;
      runs[line] = 0;
      touched.push_back(line);
    end
    if (beat == 0 || line != previous) runs[line]++;
    previous = line;
    for (int lane = 0; lane < STRB_W; lane++) begin
      if (!lanes[lane]) continue;
      merged[line][(chunk*STRB_W+lane)*8+:8] = txn.wdata[beat][lane*8+:8];
      written[line][chunk*STRB_W+lane] = 1'b1;
    end
  end

  foreach (touched[index]) begin
    line_addr_t line = touched[index];
    bit whole = (written[line] == '1);
    if (ctr_fails(line) || (ctr_poisoned.exists(line) && !whole)) begin
      failed = 1'b1;
      continue;
    end
    if (ctr_open(line)) begin
      txn.either = 1'b1;
      ctr_unknown[line] = (ctr_unknown.exists(line) ? ctr_unknown[line] : '0) | written[line];
      continue;
    end
    ctr_plain[line] = merged[line];
    if (ctr_unknown.exists(line)) ctr_unknown[line] &= ~written[line];
    if (whole) ctr_poisoned.delete(line);
    ctr_write_runs += runs[line];
  end
  txn.exp_bresp = failed ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
endfunction

// Record the worst R and B response of every ID
task ctr_monitor();
  forever begin
    @(posedge env.sys.clk);
    if (llc.vif.rvalid && llc.vif.rready) begin
      int unsigned id = int'(llc.vif.rid);
      if (!ctr_rresp_seen.exists(id) || llc.vif.rresp > ctr_rresp_seen[id]) begin
        ctr_rresp_seen[id] = llc.vif.rresp;
      end
    end
    if (llc.vif.bvalid && llc.vif.bready) begin
      int unsigned id = int'(llc.vif.bid);
      if (!ctr_bresp_seen.exists(id) || llc.vif.bresp > ctr_bresp_seen[id]) begin
        ctr_bresp_seen[id] = llc.vif.bresp;
      end
    end
  end
endtask

// Independent ciphertext and tag of a line from its master key, the epoch and its counter
function void ctr_seal(int unsigned slot, line_addr_t line, longint unsigned major, int minor,
                       line_t plain, output line_t cipher, output tag_t tag);
  key_t working;
  if (cie_dpi_ctr_working_key(
          masters[slot], ctr_epoch, working
      ) != 0 || cie_dpi_ctr_line_seal(
          working, 64'(line), major, minor, plain, cipher, tag
      ) != 0) begin
    cie_report::error($sformatf("counter-mode seal of line %09h failed", line));
  end
endfunction

function tag_t ctr_dram_tag(line_addr_t line);
  return dram.tag_at(ctr_tag_address(line));
endfunction

// DRAM holds the line's ciphertext under its counter. Tag write-back timing is free, so the
// tag slot of a line written once holds its tag or still its initial contents, and the tag
// of a rewritten line can be any of its tags.
function bit ctr_check_image(int unsigned slot, line_addr_t line, bit written_once = 1'b1);
  longint unsigned major;
  int minor;
  line_t cipher;
  tag_t tag;
  tag_t stored = ctr_dram_tag(line);
  addr_t tag_address = ctr_tag_address(line);
  line_t untouched = initial_line(line_of(tag_address));
  void'(cie_dpi_ctr_counter(64'(line), major, minor));
  ctr_seal(slot, line, major, minor, ctr_plain_line(line), cipher, tag);
  cie_report::check(dram.peek(line) == cipher, $sformatf(
                    "line %09h at counter (%0d, %0d) holds %0h in DRAM, expected ciphertext %0h",
                    line,
                    major,
                    minor,
                    dram.peek(
                        line
                    ),
                    cipher
                    ));
  if (!written_once) return stored == tag;
  cie_report::check(
      stored == tag || stored == untouched[tag_address[5:0]*8+:64], $sformatf(
      "tag of line %09h reads %016h in DRAM, expected %016h or its initial value", line, stored, tag
      ));
  return stored == tag;
endfunction

// Every counter-mode write reached the nonce set under a known epoch
task ctr_finish();
  longint unsigned added;
  env.wait_idle();
  added = cie_dpi_nonce_count() - ctr_nonces_before;
  cie_report::check(ctr_reads_waiting.size() + ctr_writes_waiting.size() == 0, $sformatf(
                    "%0d counter-mode requests never accepted",
                    ctr_reads_waiting.size() + ctr_writes_waiting.size()
                    ));
  cie_report::check(ctr_write_runs > 0, "no counter-mode write ran, so the nonce set saw nothing");
  cie_report::check(
      cie_dpi_ctr_unchecked() == 0, $sformatf(
      "%0d counter-mode memory writes not checked by the model", cie_dpi_ctr_unchecked()));
  cie_report::check(
      added >= ctr_write_runs, $sformatf(
      "nonce set grew by %0d pairs for %0d counter-mode write runs", added, ctr_write_runs));
  cie_report::info($sformatf(
                   "%0d counter-mode read runs, %0d write runs, %0d new (session key, nonce) pairs",
                   ctr_read_runs,
                   ctr_write_runs,
                   added
                   ));
endtask

function void ctr_clear_seen(int unsigned id);
  ctr_rresp_seen.delete(id);
  ctr_bresp_seen.delete(id);
endfunction

// Pop one fault log entry and check it
task ctr_expect_fault(line_addr_t line, bit [AXI_ID_W-1:0] id, int unsigned slot, bit write,
                      bit [3:0] kind);
  bit [31:0] count;
  bit [31:0] data0;
  bit [31:0] data1;
  addr_t address = {line, 6'd0};
  bit [31:0] expected1 = {1'b1, 1'b0, 2'b00, kind, write, 7'(slot), 8'(id), address[39:32]};
  env.reg_read(REG_FAULT_COUNT, count);
  cie_report::check(count[4:0] != 0, $sformatf(
                    "fault log empty, expected type %0d for line %09h", kind, line));
  env.reg_read(REG_FAULT_DATA0, data0);
  env.reg_read(REG_FAULT_DATA1, data1);
  cie_report::check(data0 == {address[31:6], 6'd0}, $sformatf(
                    "FAULT_DATA0 %08h, expected %08h", data0, {address[31:6], 6'd0}));
  cie_report::check(data1 == expected1, $sformatf(
                    "FAULT_DATA1 %08h, expected %08h (type %0d, slot %0d, ID %0h, write %0d)",
                    data1,
                    expected1,
                    kind,
                    slot,
                    id,
                    write
                    ));
  env.reg_write(REG_FAULT_POP, 32'h1);
endtask

task ctr_expect_log_empty(string step);
  bit [31:0] count;
  bit [31:0] data0;
  bit [31:0] data1;
  env.reg_read(REG_FAULT_COUNT, count);
  cie_report::check(count[4:0] == 0, $sformatf(
                    "fault log holds %0d entries %s, expected none", count[4:0], step));

  // show the oldest unexpected entry
  if (count[4:0] == 0) return;
  env.reg_read(REG_FAULT_DATA0, data0);
  env.reg_read(REG_FAULT_DATA1, data1);
  cie_report::info($sformatf(
                   "oldest entry: FAULT_DATA0 %08h FAULT_DATA1 %08h (type %0d, slot %0d, ID %02h)",
                   data0,
                   data1,
                   data1[27:24],
                   data1[22:16],
                   data1[15:8]
                   ));
endtask

// Traffic helpers

function line_t ctr_pattern(line_addr_t line, int unsigned round);
  line_t value;
  for (int word = 0; word < LINE_BYTES / 8; word++) begin
    value[word*64+:64] = splitmix64({16'hC7C7, 8'(round), line, 6'(word)});
  end
  return value;
endfunction

task ctr_fill(addr_t base, int unsigned lines, int unsigned round = 0);
  for (int line = 0; line < int'(lines); line++) begin
    addr_t address = line_address(base, line);
    void'(ctr_write_line(random_id(16), address, ctr_pattern(line_of(address), round)));
    while (llc.aw_queue.size() > 64) env.wait_cycles(1);
  end
  env.wait_idle();
endtask

task ctr_read_back(addr_t base, int unsigned lines, line_addr_t skip = '1);
  for (int line = 0; line < int'(lines); line++) begin
    if (line_of(line_address(base, line)) == skip) continue;
    void'(ctr_read(random_id(16), line_address(base, line)));
    while (llc.ar_queue.size() > 64) env.wait_cycles(1);
  end
  env.wait_idle();
endtask

// Random counter-mode burst inside a footprint
function cie_axi_txn ctr_random_burst(bit write, addr_t base, int unsigned lines, int unsigned ids,
                                      int unsigned max_beats = 16);
  cie_axi_txn txn = random_burst(write, base, lines, ids, max_beats);
  if (write) ctr_writes_waiting.push_back(txn);
  else ctr_reads_waiting.push_back(txn);
  return txn;
endfunction

// Tests

task ctr_smoke();
  bit ready;
  int unsigned lines = 8;
  int unsigned tags_written = 0;
  ctr_bring_up(1, ready);
  if (!ready) return;

  cie_report::info("whole-line writes and reads");
  ctr_fill(ctr_region_base(0), lines);
  ctr_read_back(ctr_region_base(0), lines);
  ctr_fill(ctr_region_base(0) + 2 * PAGE_BYTES, lines);
  ctr_read_back(ctr_region_base(0) + 2 * PAGE_BYTES, lines);

  cie_report::info("ciphertext and tags in DRAM");
  for (int line = 0; line < int'(lines); line++) begin
    tags_written += ctr_check_image(0, line_of(line_address(ctr_region_base(0), line)));
    tags_written += ctr_check_image(
        0, line_of(line_address(ctr_region_base(0) + 2 * PAGE_BYTES, line))
    );
  end
  cie_report::info($sformatf("%0d of %0d tags already written back", tags_written, 2 * lines));
  ctr_finish();
  expect_counts(2 * lines, 2 * lines);
endtask

// Streaming reads and writes over the resident footprint
task ctr_streaming();
  bit ready;
  addr_t base;
  env.cycle_budget = 1_000_000;
  ctr_bring_up(1, ready);
  if (!ready) return;
  base = ctr_region_base(0);
  cie_report::info($sformatf("write stream over %0d pages", CTR_FOOTPRINT_PAGES));
  ctr_fill(base, CTR_FOOTPRINT_LINES);
  cie_report::info("read stream");
  ctr_read_back(base, CTR_FOOTPRINT_LINES);
  cie_report::info("second write stream and an even mix");
  ctr_fill(base, CTR_FOOTPRINT_LINES, 1);
  for (int line = 0; line < int'(2 * CTR_FOOTPRINT_LINES); line++) begin
    addr_t address = line_address(base, (line / 2) % CTR_FOOTPRINT_LINES);
    if (line % 2 == 1)
      void'(ctr_write_line(AXI_ID_W'(line % 64), address, ctr_pattern(line_of(address), 2)));
    else void'(ctr_read(AXI_ID_W'(line % 64), address));
    while (llc.ar_queue.size() + llc.aw_queue.size() > 64) env.wait_cycles(1);
  end
  env.wait_idle();
  ctr_read_back(base, CTR_FOOTPRINT_LINES);
  for (int line = 0; line < int'(CTR_FOOTPRINT_LINES); line += 37) begin
    void'(ctr_check_image(0, line_of(line_address(base, line)), 1'b0));
  end
  ctr_finish();
endtask

// Counter mode, XTS and bypass in flight together under backpressure and memory jitter
task ctr_random_mixed();
  bit ready;
  int unsigned keys = (KEY_IDS < 4) ? KEY_IDS : 4;
  int unsigned ctr_lines = 128;
  addr_t xts_base = TEST_BASE;
  addr_t bypass_base = TEST_BASE + 8 * PAGE_BYTES;
  bit [31:0] xts_page = 32'(xts_base >> PAGE_OFFSET_W);
  env.cycle_budget = 1_500_000;
  ctr_bring_up(2, ready);
  if (!ready) return;

  cie_report::info("XTS keys 2 and 3 and a bypass region");
  for (int unsigned slot = 2; slot < keys; slot++) begin
    masters[slot] = cie_env::random_key();
    env.load_key(slot, masters[slot]);
  end
  env.set_region(2, xts_page, xts_page + 3, POLICY_XTS, 8'd2);
  env.set_region(3, xts_page + 4, xts_page + 7, POLICY_XTS, 8'(keys - 1));
  env.set_region(4, xts_page + 8, xts_page + 11, POLICY_BYPASS, 8'd0);
  backpressure_on();

  cie_report::info("random bursts over two counter-mode keys, XTS and bypass");
  for (int count = 0; count < 2400; count++) begin
    int unsigned kind = $urandom_range(7);
    bit write = ($urandom_range(99) < 50);
    if (kind < 3) void'(ctr_random_burst(write, ctr_region_base(0), ctr_lines, 256, 32));
    else if (kind < 5) void'(ctr_random_burst(write, ctr_region_base(1), ctr_lines, 256, 32));
    else if (kind < 6) void'(random_burst(write, xts_base, 512, 256, 32));
    else if (kind < 7) void'(random_burst(write, bypass_base, 256, 256, 32));
    else void'(ctr_random_burst(write, ctr_region_base(0) + 40'h40, 2, 64, 4));
    while (llc.ar_queue.size() + llc.aw_queue.size() > 16) env.wait_cycles(1);
  end
  env.wait_idle();

  cie_report::info("read back without backpressure");
  llc.set_backpressure(100, 100);
  dram.set_backpressure(100, 100);
  ctr_read_back(ctr_region_base(0), ctr_lines);
  ctr_read_back(ctr_region_base(1), ctr_lines);
  read_lines(xts_base, 512);
  ctr_expect_log_empty("after clean traffic");
  ctr_finish();
endtask

// Partial strobes and narrow writes on written and never-written lines
task ctr_partial_writes();
  bit ready;
  addr_t base;
  ctr_bring_up(1, ready);
  if (!ready) return;
  base = ctr_region_base(0);
  ctr_fill(base, 16);

  cie_report::info("random strobes on written lines");
  for (int line = 0; line < 16; line++) begin
    cie_axi_txn txn = ctr_write(random_id(16), line_address(base, line));
    random_strobes(txn, 40);
  end
  env.wait_idle();
  ctr_read_back(base, 16);

  cie_report::info("random strobes on never-written lines merge into zeros");
  for (int line = 16; line < 32; line++) begin
    cie_axi_txn txn = ctr_write(random_id(16), line_address(base, line));
    random_strobes(txn, 40);
  end
  env.wait_idle();
  ctr_read_back(base + 16 * LINE_BYTES, 16);

  cie_report::info("narrow and unaligned writes, several to one line");
  for (int count = 0; count < 64; count++) begin
    int unsigned size = $urandom_range(BEAT_SIZE);
    addr_t address = line_address(base, $urandom_range(31)) + addr_t'($urandom_range(63));
    void'(ctr_write(random_id(16), address, 1, size));
  end
  env.wait_idle();
  ctr_read_back(base, 32);
  ctr_finish();
endtask

// Narrow INCR and WRAP bursts, one of which visits its first line twice
task ctr_narrow_wrap();
  bit ready;
  addr_t base;
  int unsigned lengths[4] = '{2, 4, 8, 16};
  ctr_bring_up(1, ready);
  if (!ready) return;
  base = ctr_region_base(0);
  ctr_fill(base, 8);

  cie_report::info("narrow INCR reads and writes");
  for (int size = 0; size <= BEAT_SIZE; size++) begin
    for (int count = 0; count < 4; count++) begin
      addr_t address = line_address(base, $urandom_range(7)) + addr_t'($urandom_range(63));
      int unsigned beats = $urandom_range(16, 1);
      void'(ctr_write(random_id(), address, beats, size));
      void'(ctr_read(random_id(), address, beats, size));
    end
  end
  env.wait_idle();

  cie_report::info("WRAP bursts at every length and size");
  foreach (lengths[index]) begin
    for (int size = 0; size <= BEAT_SIZE; size++) begin
      int unsigned bytes = 1 << size;
      int unsigned span = lengths[index] * bytes;
      addr_t address = line_address(base, $urandom_range(7));
      address += addr_t'($urandom_range(LINE_BYTES / bytes - 1) * bytes);
      if (span > LINE_BYTES) address = (address & ~addr_t'(span - 1)) + addr_t'(span / 2 + bytes);
      void'(ctr_write(random_id(), address, lengths[index], size, AXI_BURST_WRAP));
      void'(ctr_read(random_id(), address, lengths[index], size, AXI_BURST_WRAP));
    end
  end
  env.wait_idle();

  cie_report::info("a WRAP window of two lines from the middle of its first line");
  void'(ctr_write(random_id(), base + 40'h20, 8, 4, AXI_BURST_WRAP));
  void'(ctr_read(random_id(), base + 40'h20, 8, 4, AXI_BURST_WRAP));
  env.wait_idle();
  ctr_read_back(base, 8);
  ctr_finish();
endtask

// Never-written lines read as zeros, and a first write takes minor 1
task ctr_zero_counter_lines();
  bit ready;
  addr_t base;
  longint unsigned major;
  int minor;
  ctr_bring_up(1, ready);
  if (!ready) return;
  base = ctr_region_base(0);

  cie_report::info("never-written lines read as zeros");
  ctr_read_back(base, 64);
  void'(ctr_read(random_id(), base + 5 * PAGE_BYTES + 40'h80, 4 * BEATS));
  void'(ctr_read(random_id(), base + 6 * PAGE_BYTES + 40'h13, 5, 0));
  env.wait_idle();

  cie_report::info("first writes take minor 1");
  ctr_fill(base, 4);
  for (int line = 0; line < 4; line++) begin
    line_addr_t target = line_of(line_address(base, line));
    void'(cie_dpi_ctr_counter(64'(target), major, minor));
    cie_report::check(major == 0 && minor == 1, $sformatf(
                      "line %09h at counter (%0d, %0d) after its first write, expected (0, 1)",
                      target,
                      major,
                      minor
                      ));
    void'(ctr_check_image(0, target));
  end

  cie_report::info("a partial first write merges into zeros");
  for (int line = 8; line < 12; line++) begin
    cie_axi_txn txn = ctr_write(random_id(), line_address(base, line));
    random_strobes(txn, 30);
  end
  env.wait_idle();
  ctr_read_back(base, 16);
  ctr_finish();
endtask

// One line written 130 times with reads between, across the minor overflow
task ctr_same_line_rewrite();
  bit ready;
  addr_t base;
  addr_t target;
  longint unsigned major;
  int minor;
  env.cycle_budget = 1_000_000;
  ctr_bring_up(1, ready);
  if (!ready) return;
  base   = ctr_region_base(0);
  target = line_address(base, 9);

  cie_report::info("other lines of the page, written and never written");
  for (int line = 0; line < 64; line += 3) begin
    if (line != 9)
      void'(ctr_write_line(
          random_id(16), line_address(base, line), ctr_pattern(line_of(line_address(base, line)), 0)
      ));
  end
  env.wait_idle();

  cie_report::info("130 writes to one line");
  for (int round = 0; round < 130; round++) begin
    void'(ctr_write_line(random_id(16), target, ctr_pattern(line_of(target), round)));
    void'(ctr_read(random_id(16), target));
    if (round % 16 == 15 || round inside {[125 : 129]}) env.wait_idle();
  end
  env.wait_idle();

  // the re-encryption job can still be writing after the last response
  env.wait_cycles(5000);
  void'(cie_dpi_ctr_counter(64'(line_of(target)), major, minor));
  cie_report::check(major == 1 && minor == 2, $sformatf(
                    "line %09h at counter (%0d, %0d) after 130 writes, expected (1, 2)",
                    line_of(
                        target
                    ),
                    major,
                    minor
                    ));
  for (int line = 0; line < 64; line++) begin
    void'(ctr_check_image(0, line_of(line_address(base, line)), 1'b0));
  end

  cie_report::info("the page reads back under its new major");
  ctr_read_back(base, 64);
  ctr_expect_log_empty("after the overflow");
  ctr_finish();
endtask

// DRAM attacks

typedef enum int unsigned {
  ATTACK_DATA_FLIP,
  ATTACK_SPLICE,
  ATTACK_REPLAY
} ctr_attack_e;

// Read one attacked line under a fresh ID and return its response
task ctr_attacked_read(line_addr_t line, bit [AXI_ID_W-1:0] id, output bit [1:0] resp);
  ctr_clear_seen(int'(id));
  void'(ctr_read(id, {line, 6'd0}));
  env.wait_idle();

  // let the monitor take the last beat, which the LLC model may have taken first
  env.wait_cycles(2);
  resp = ctr_rresp_seen.exists(int'(id)) ? ctr_rresp_seen[int'(id)] : 2'b11;
endtask

task ctr_attack(ctr_attack_e attack);
  bit ready;
  addr_t base;
  line_addr_t victim;
  line_addr_t donor;
  bit [AXI_ID_W-1:0] id = 8'hA5;
  bit [1:0] resp;
  env.cycle_budget = 1_000_000;
  ctr_bring_up(1, ready);
  if (!ready) return;
  base   = ctr_region_base(0);
  victim = line_of(line_address(base, 70));
  donor  = line_of(line_address(base, 3));

  cie_report::info("footprint written and read clean");
  ctr_fill(base, 128);
  ctr_read_back(base, 128);
  ctr_expect_log_empty("before the attack");

  case (attack)
    ATTACK_DATA_FLIP: begin
      cie_report::info($sformatf("flip a ciphertext bit of line %09h", victim));
      dram.flip_bit(victim, $urandom_range(LINE_W - 1));
    end
    ATTACK_SPLICE: begin
      cie_report::info($sformatf("splice line %09h and its tag onto line %09h", donor, victim));
      dram.splice(donor, victim);
      dram.copy_tag(ctr_tag_address(donor), ctr_tag_address(victim));
    end
    ATTACK_REPLAY: begin
      line_t old_cipher;
      line_t cipher;
      tag_t old_tag;
      longint unsigned major;
      int minor;
      void'(cie_dpi_ctr_counter(64'(victim), major, minor));
      ctr_seal(0, victim, major, minor, ctr_plain_line(victim), old_cipher, old_tag);
      cie_report::check(dram.peek(victim) == old_cipher, $sformatf(
                        "line %09h does not hold its ciphertext before the replay", victim));
      cie_report::info($sformatf("newer write to line %09h, then replay the old pair", victim));
      void'(ctr_write_line(random_id(16), {victim, 6'd0}, ctr_pattern(victim, 7)));
      env.wait_idle();
      dram.poke(victim, old_cipher);
      dram.set_tag(ctr_tag_address(victim), old_tag);
    end
    default: ;
  endcase
  ctr_poisoned[victim] = 1'b1;
  ctr_attacked_read(victim, id, resp);
  cie_report::check(resp == AXI_RESP_SLVERR, $sformatf(
                    "attacked line %09h read with %s", victim, resp_name(resp)));
  ctr_expect_fault(victim, id, 0, 1'b0, FAULT_DATA_TAG);
  ctr_expect_log_empty("after the attack");

  cie_report::info("every other line still reads clean");
  ctr_read_back(base, 128, victim);
  ctr_expect_log_empty("after the other lines");

  cie_report::info("a whole-line write repairs the attacked line");
  void'(ctr_write_line(random_id(16), {victim, 6'd0}, ctr_pattern(victim, 9)));
  env.wait_idle();
  ctr_read_back(base, 128);
  ctr_expect_log_empty("after the repair");
  ctr_finish();
endtask

// The engine may keep the tag line on chip, so a flipped tag is seen only when the tag line is
// fetched again. Its flip is made once the line's tag is in DRAM, because a later write-back of
// a dirty tag would restore it, and other lines are then written to push the tag line out.
function addr_t ctr_pressure_address(int unsigned index);
  return ctr_region_base(0) + 32 * PAGE_BYTES + addr_t'(index) * 8 * LINE_BYTES;
endfunction

task ctr_pressure(int unsigned round);
  int unsigned tag_lines = (BEATS == 1) ? 1024 : 256;
  for (int index = 0; index < int'(tag_lines); index++) begin
    addr_t address = ctr_pressure_address(index);
    void'(ctr_write_line(random_id(16), address, ctr_pattern(line_of(address), round)));
    while (llc.aw_queue.size() > 64) env.wait_cycles(1);
  end
  env.wait_idle();
endtask

task ctr_tag_attack(line_addr_t victim, bit [AXI_ID_W-1:0] id, output bit detected);
  line_t cipher;
  tag_t tag;
  longint unsigned major;
  int minor;
  int unsigned fetches;
  line_addr_t tag_line = line_of(ctr_tag_address(victim));
  bit [1:0] resp;
  detected = 1'b0;
  void'(cie_dpi_ctr_counter(64'(victim), major, minor));
  ctr_seal(0, victim, major, minor, ctr_plain_line(victim), cipher, tag);

  for (int round = 0; round < 4 && ctr_dram_tag(victim) != tag; round++) ctr_pressure(round);
  if (ctr_dram_tag(victim) != tag) begin
    cie_report::error($sformatf(
                      "tag of line %09h never written back after 4 rounds of other writes, the tag flip cannot be made",
                      victim
                      ));
    return;
  end
  cie_report::info($sformatf("flip a tag bit of line %09h", victim));
  dram.flip_tag_bit(ctr_tag_address(victim), $urandom_range(63));

  for (int round = 4; round < 8 && !detected; round++) begin
    bit fetched;
    ctr_pressure(round);
    fetches = dram.line_reads.exists(tag_line) ? dram.line_reads[tag_line] : 0;
    ctr_line_open[victim] = 1'b1;
    ctr_attacked_read(victim, id, resp);
    ctr_line_open.delete(victim);
    fetched = dram.line_reads.exists(tag_line) && dram.line_reads[tag_line] > fetches;
    cie_report::check(resp == (fetched ? AXI_RESP_SLVERR : AXI_RESP_OKAY), $sformatf(
                      "line %09h with a flipped tag read with %s, its tag line %s fetched",
                      victim,
                      resp_name(
                          resp
                      ),
                      fetched ? "was" : "was not"
                      ));
    if (resp == AXI_RESP_SLVERR) begin
      detected = 1'b1;
      ctr_expect_fault(victim, id, 0, 1'b0, FAULT_DATA_TAG);
    end
  end
  cie_report::check(
      detected, $sformatf(
      "tag line of line %09h never fetched after its flip, the attack was not exercised", victim));
  if (detected) ctr_poisoned[victim] = 1'b1;
endtask

task ctr_attack_data_flip();
  ctr_attack(ATTACK_DATA_FLIP);
endtask

task ctr_attack_splice();
  ctr_attack(ATTACK_SPLICE);
endtask

task ctr_attack_replay();
  ctr_attack(ATTACK_REPLAY);
endtask

task ctr_attack_tag_flip();
  bit ready;
  bit detected;
  addr_t base;
  line_addr_t victim;
  env.cycle_budget = 2_000_000;
  env.stall_limit  = 20_000;
  ctr_bring_up(1, ready);
  if (!ready) return;
  base   = ctr_region_base(0);
  victim = line_of(line_address(base, 70));
  ctr_fill(base, 128);
  ctr_read_back(base, 128);
  ctr_expect_log_empty("before the attack");
  ctr_tag_attack(victim, 8'hA5, detected);
  ctr_expect_log_empty("after the attack");
  cie_report::info("every other line still reads clean");
  ctr_read_back(base, 128, victim);
  cie_report::info("a whole-line write repairs the attacked line");
  void'(ctr_write_line(random_id(16), {victim, 6'd0}, ctr_pattern(victim, 9)));
  env.wait_idle();
  ctr_read_back(base, 128);
  ctr_expect_log_empty("after the repair");
  ctr_finish();
endtask

// A tag mismatch on a key ID with lockdown enabled locks it until a zeroize
task ctr_lockdown();
  bit ready;
  addr_t base;
  addr_t other;
  line_addr_t victim;
  bit [AXI_ID_W-1:0] id = 8'h5A;
  bit [1:0] resp;
  bit [31:0] data;
  int unsigned accesses_before[$];
  ctr_bring_up(2, ready);
  if (!ready) return;
  base   = ctr_region_base(1);
  other  = ctr_region_base(0);
  victim = line_of(line_address(base, 12));
  env.reg_write(key_vector(REG_LOCKDOWN_EN_LO, 1), key_bit(1));
  env.reg_write(REG_IRQ_ENABLE, 32'h10);
  ctr_fill(base, 64);
  ctr_fill(other, 64);
  ctr_read_back(base, 64);

  cie_report::info($sformatf("tag mismatch on line %09h of key 1", victim));
  dram.flip_bit(victim, $urandom_range(LINE_W - 1));
  ctr_poisoned[victim] = 1'b1;
  ctr_attacked_read(victim, id, resp);
  cie_report::check(resp == AXI_RESP_SLVERR, $sformatf(
                    "tampered line %09h read with %s", victim, resp_name(resp)));
  ctr_key_refused[1] = 1'b1;
  env.regs.key_state[1] = cie_reg_model::KEY_NONE;
  expect_within(key_vector(REG_KEY_LOCKED_LO, 1), key_bit(1), key_bit(1), 2000);
  env.reg_expect(REG_IRQ_STATUS, 32'h10, 32'h10);
  env.reg_expect(key_vector(REG_KEY_VALID_LO, 1), 32'd0, key_bit(1));
  env.reg_expect(key_vector(REG_KEY_CTR_VALID_LO, 1), 32'd0, key_bit(1));
  ctr_expect_fault(victim, id, 1, 1'b0, FAULT_DATA_TAG);

  cie_report::info("locked key ID refuses traffic without memory access");
  for (int line = 0; line < 16; line++)
    accesses_before.push_back(dram.accesses(line_of(line_address(base, line))));
  for (int line = 0; line < 8; line++) begin
    void'(ctr_read(random_id(16), line_address(base, line)));
    void'(ctr_write(random_id(16), line_address(base, line + 8)));
  end
  env.wait_idle();
  for (int line = 0; line < 16; line++) begin
    cie_report::check(dram.accesses(line_of(line_address(base, line))) == accesses_before[line],
                      $sformatf("locked key ID: line %0d of its region reached memory", line));
  end
  ctr_read_back(other, 64);
  env.load_key(1, masters[1], 1'b0, 1'b1);

  cie_report::info("zeroize clears the lock and the key loads again");
  env.zeroize_key(1);
  expect_within(key_vector(REG_KEY_LOCKED_LO, 1), 32'd0, key_bit(1), 2000);
  expect_within(key_vector(REG_KEY_BUSY_LO, 1), 32'd0, key_bit(1), 5000);
  env.reg_write(REG_IRQ_STATUS, 32'h10);
  env.reg_expect(REG_IRQ_STATUS, 32'h0, 32'h10);
  env.load_key(1, masters[1]);
  env.reg_expect(key_vector(REG_KEY_CTR_VALID_LO, 1), key_bit(1), key_bit(1));
  ctr_key_refused.delete(1);

  // repair the tampered line first, because a read of it would lock the key ID again
  void'(ctr_write_line(random_id(16), {victim, 6'd0}, ctr_pattern(victim, 3)));
  env.wait_idle();
  ctr_read_back(base, 64);
  ctr_expect_log_empty("after the reload");
  env.reg_read(REG_IRQ_STATUS, data);
  cie_report::check(!data[4], "lockdown interrupt raised again by clean traffic");
  ctr_finish();
endtask

// A counter-mode write on a page with no session key waits through a health alarm
task ctr_key_wait_alarm();
  bit ready;
  addr_t base;
  bit [31:0] data;
  int unsigned wait_limit = 300;
  int unsigned fresh_pages[2] = '{20, 21};
  bit [AXI_ID_W-1:0] ids[$];
  line_addr_t lines[$];
  env.cycle_budget = 600_000;
  ctr_bring_up(1, ready);
  if (!ready) return;
  base = ctr_region_base(0);
  ctr_fill(base, 64);
  env.reg_write(REG_KEY_WAIT_LIMIT, wait_limit);
  env.reg_write(REG_IRQ_ENABLE, 32'h1);

  cie_report::info("stuck raw bit");
  cie_entropy::stuck_value = $urandom_range(1);
  cie_entropy::stuck = 1'b1;
  env.poll(REG_STATUS, 32'h4, 32'h4, "health alarm", 20_000, data);

  cie_report::info("writes to pages whose session keys were never derived");
  foreach (fresh_pages[index]) begin
    addr_t address = base + addr_t'(fresh_pages[index]) * PAGE_BYTES + 40'h100;
    bit [AXI_ID_W-1:0] id = AXI_ID_W'(8'hC0 + index);
    ctr_line_fails[line_of(address)] = 1'b1;
    ctr_clear_seen(int'(id));
    void'(ctr_write_line(id, address, ctr_pattern(line_of(address), 1)));
    ids.push_back(id);
    lines.push_back(line_of(address));
  end
  env.wait_idle();
  env.wait_cycles(2);
  foreach (ids[index]) begin
    cie_report::check(ctr_bresp_seen.exists(int'(ids[index])
                      ) && ctr_bresp_seen[int'(ids[index])] == AXI_RESP_SLVERR, $sformatf(
                      "write to line %09h during the alarm not refused", lines[index]));
    cie_report::check(dram.accesses(lines[index]) == 0, $sformatf(
                      "refused write to line %09h reached memory", lines[index]));
  end

  // the two waits time out in an order the specification leaves open
  for (int entry = 0; entry < ids.size(); entry++) begin
    bit [31:0] data0;
    int found = -1;
    env.reg_read(REG_FAULT_DATA0, data0);
    foreach (lines[index]) begin
      if (data0 == {lines[index][25:0], 6'd0}) found = index;
    end
    cie_report::check(found >= 0, $sformatf(
                      "fault log entry at address %08h, expected one of the refused writes", data0
                      ));
    if (found < 0) break;
    ctr_expect_fault(lines[found], ids[found], 0, 1'b1, FAULT_KEY_WAIT);
  end
  ctr_expect_log_empty("after the key-wait faults");

  cie_report::info("clear the alarm and reseed");
  cie_entropy::stuck = 1'b0;
  env.reg_write(REG_HEALTH_CTRL, 32'h1);
  env.reg_write(REG_IRQ_STATUS, 32'h1);
  env.poll(REG_STATUS, 32'hC, 32'h8, "reseed after the alarm clear", 50_000, data);
  foreach (lines[index]) ctr_line_fails.delete(lines[index]);
  foreach (lines[index]) begin
    void'(ctr_write_line(random_id(16), {lines[index], 6'd0}, ctr_pattern(lines[index], 2)));
  end
  env.wait_idle();
  foreach (lines[index]) void'(ctr_read(random_id(16), {lines[index], 6'd0}));
  ctr_read_back(base, 64);
  ctr_finish();
endtask

// The counter-mode expectations and DRAM tag hooks, checked on bypass lines, where the
// plaintext is the DRAM contents
task ctr_tb_self_check();
  addr_t base = TEST_BASE + 40'h10_0000;
  addr_t tag_address = TAG_AREA + 40'h128;
  line_addr_t failing = line_of(base + 40'h1C0);
  bit [AXI_ID_W-1:0] id = 8'h77;
  tag_t tag;
  bit [1:0] resp;

  cie_report::info("tag hooks");
  tag = {$urandom(), $urandom()};
  dram.set_tag(tag_address, tag);
  cie_report::check(dram.tag_at(tag_address) == tag, "tag read back differs from the tag set");
  dram.flip_tag_bit(tag_address, 13);
  cie_report::check(dram.tag_at(tag_address) == (tag ^ 64'h2000), "tag bit 13 not flipped");
  dram.copy_tag(tag_address, tag_address + 8);
  cie_report::check(dram.tag_at(tag_address + 8) == (tag ^ 64'h2000), "tag not copied");
  cie_report::check(ctr_tag_address(line_of(PROT_WINDOW + 40'h1_2040)) == TAG_AREA + 40'h2408,
                    "tag address of window page 18, line 1");

  cie_report::info("random bursts with expectations fixed at acceptance");
  ctr_plain_from_dram = 1'b1;
  ctr_start_watch();
  backpressure_on();
  for (int count = 0; count < 1500; count++) begin
    bit write = ($urandom_range(99) < 50);
    if ($urandom_range(3) == 0) void'(ctr_random_burst(write, base + 40'h40, 2, 64, 4));
    else void'(ctr_random_burst(write, base, 128, 256, 32));
    while (llc.ar_queue.size() + llc.aw_queue.size() > 16) env.wait_cycles(1);
  end
  env.wait_idle();

  cie_report::info("a failing line and the response monitor");
  dram.read_error[failing] = AXI_RESP_SLVERR;
  ctr_line_fails[failing]  = 1'b1;
  ctr_attacked_read(failing, id, resp);
  cie_report::check(resp == AXI_RESP_SLVERR, $sformatf(
                    "read of a failing line seen with %s", resp_name(resp)));
  dram.read_error.delete(failing);
  ctr_line_fails.delete(failing);
  llc.set_backpressure(100, 100);
  ctr_read_back(base, 128);
  cie_report::check(ctr_reads_waiting.size() + ctr_writes_waiting.size() == 0,
                    "requests left without expectations");
  cie_report::check(ctr_read_runs > 1000 && ctr_write_runs > 1000, $sformatf(
                    "%0d read runs and %0d write runs checked", ctr_read_runs, ctr_write_runs));
endtask

// Measurements

// Streams cycling over a footprint: reads, writes, and an even mix that reads line k and writes
// the line half a footprint away. The mix writes each line only half as often as the write
// stream, so that no line of the small build's footprint reaches its minor limit (1 + 78 + 39
// writes), and its read and write never meet on one line.
task ctr_stream_phases(string policy, addr_t base, int unsigned footprint, bit counter_mode,
                       output real rate[3]);
  string names[3] = '{"reads", "writes", "mix"};
  int unsigned lines = 20_000;
  for (int phase = 0; phase < 3; phase++) begin
    longint unsigned start;
    longint unsigned stop;
    for (int line = 0; line < int'(lines); line++) begin
      bit write = (phase == 1) || (phase == 2 && line % 2 == 1);
      int unsigned index = (phase != 2) ? line % footprint :
          (line / 2 + (write ? footprint / 2 : 0)) % footprint;
      bit [AXI_ID_W-1:0] id = AXI_ID_W'(line % 64);
      addr_t address = line_address(base, index);
      if (counter_mode && write) void'(ctr_write(id, address));
      else if (counter_mode) void'(ctr_read(id, address));
      else if (write) void'(llc.write(id, address));
      else void'(llc.read(id, address));
    end
    start = now_cycle();
    env.wait_idle();
    stop = (llc.last_r_cycle > llc.last_b_cycle) ? llc.last_r_cycle : llc.last_b_cycle;
    rate[phase] = real'(lines) / real'(stop - start);
    $display("PERF %s %-6s %-6s %0d lines in %0d cycles: %0.3f lines/cycle, %0.2f GB/s",
             BUILD_NAME, policy, names[phase], lines, stop - start, rate[phase],
             rate[phase] * LINE_BYTES / CLOCK_PERIOD_NS);
  end
endtask

// Counter mode against bypass on a resident footprint, 20,000 lines per stream
task perf_ctr_bandwidth();
  bit ready;
  string names[3] = '{"reads", "writes", "mix"};
  real bypass_rate[3];
  real ctr_rate[3];
  env.cycle_budget = 3_000_000;
  env.stall_limit = 20_000;
  dram.jitter = 0;
  ctr_stream_phases("bypass", TEST_BASE, CTR_FOOTPRINT_LINES, 1'b0, bypass_rate);
  ctr_bring_up(1, ready);
  if (!ready) return;
  cie_report::info($sformatf("warm-up over %0d pages", CTR_FOOTPRINT_PAGES));
  ctr_fill(ctr_region_base(0), CTR_FOOTPRINT_LINES);
  ctr_read_back(ctr_region_base(0), CTR_FOOTPRINT_LINES);
  ctr_stream_phases("counter", ctr_region_base(0), CTR_FOOTPRINT_LINES, 1'b1, ctr_rate);
  for (int phase = 0; phase < 3; phase++) begin
    real share = 100.0 * ctr_rate[phase] / bypass_rate[phase];
    $display("PERF %s counter %-6s bandwidth %0.1f%% of bypass (target at least 90%%)", BUILD_NAME,
             names[phase], share);
    cie_report::check(
        share >= 90.0, $sformatf(
        "counter-mode %s bandwidth %0.1f%% of bypass, below the 90%% target", names[phase], share));
  end
  ctr_finish();
endtask

// Stream over every line of a list of pages, one direction
task ctr_page_stream(string policy, string name, addr_t pages[$], bit write, bit counter_mode,
                     output real rate, output ctr_derivation_t derivation);
  longint unsigned start;
  longint unsigned stop;
  longint unsigned busy_start;
  longint unsigned keys_start;
  longint unsigned jobs_start;
  int unsigned lines = pages.size() * 64;
  for (int line = 0; line < int'(lines); line++) begin
    addr_t address = line_address(pages[line/64], line % 64);
    bit [AXI_ID_W-1:0] id = AXI_ID_W'(line % 64);
    if (counter_mode && write) void'(ctr_write(id, address));
    else if (counter_mode) void'(ctr_read(id, address));
    else if (write) void'(llc.write(id, address));
    else void'(llc.read(id, address));
  end
  start = now_cycle();
  busy_start = cie_mdu_activity::busy_cycles;
  keys_start = cie_mdu_activity::session_keys;
  jobs_start = cie_mdu_activity::jobs;
  env.wait_idle();
  stop = (llc.last_r_cycle > llc.last_b_cycle) ? llc.last_r_cycle : llc.last_b_cycle;
  rate = real'(lines) / real'(stop - start);
  $display("PERF %s %-7s %-13s %0d lines in %0d cycles: %0.3f lines/cycle, %0.2f GB/s", BUILD_NAME,
           policy, name, lines, stop - start, rate, rate * LINE_BYTES / CLOCK_PERIOD_NS);

  // derivation unit over the same cycles
  derivation.cycles = stop - start;
  derivation.busy = cie_mdu_activity::busy_at_response - busy_start;
  derivation.keys = cie_mdu_activity::keys_at_response - keys_start;
  derivation.jobs = cie_mdu_activity::jobs_at_response - jobs_start;
  derivation.share = 100.0 * real'(derivation.busy) / real'(derivation.cycles);
  derivation.keys_per_page = real'(derivation.keys) / real'(pages.size());
  if (!counter_mode) return;
  $display(
      "PERF %s counter %s derivation unit busy %0d of %0d cycles (%0.1f%%), %0d jobs, %0d session keys, %0.2f per page",
      BUILD_NAME, name, derivation.busy, derivation.cycles, derivation.share, derivation.jobs,
      derivation.keys, derivation.keys_per_page);
endtask

function void ctr_report_share(string figure, real ctr_rate, real bypass_rate);
  $display("PERF %s counter %s bandwidth %0.1f%% of bypass (known limit, no target)", BUILD_NAME,
           figure, 100.0 * ctr_rate / bypass_rate);
endfunction

// Counter-mode streams over written pages whose metadata has left the cache. The pages lie 512
// apart, so each brings its counter block and its own L1 to L3 nodes, and the footprint of
// MDC_LINES / 2 pages needs about twice the metadata cache.
task perf_ctr_distinct();
  int unsigned pages = MDC_LINES / 2;
  int unsigned stride_pages = 512;
  bit ready;
  addr_t bypass_pages[$];
  addr_t ctr_pages[$];
  addr_t first = PROT_WINDOW + 40'h400_0000;
  bit [31:0] first_page = 32'(first >> PAGE_OFFSET_W);
  real bypass_rate[2];
  real ctr_rate[2];
  ctr_derivation_t unused;
  ctr_derivation_t derivation[2];
  env.cycle_budget = 4_000_000;
  env.stall_limit = 50_000;
  dram.jitter = 0;

  for (int page = 0; page < int'(pages); page++) begin
    bypass_pages.push_back(TEST_BASE + addr_t'(page) * PAGE_BYTES);
    ctr_pages.push_back(first + addr_t'(page * stride_pages) * PAGE_BYTES);
  end
  cie_report::info($sformatf("bypass reference over %0d pages", pages));
  ctr_page_stream("bypass", "reads", bypass_pages, 1'b0, 1'b0, bypass_rate[0], unused);
  ctr_page_stream("bypass", "writes", bypass_pages, 1'b1, 1'b0, bypass_rate[1], unused);

  ctr_bring_up(1, ready);
  if (!ready) return;
  env.set_region(1, first_page, first_page + pages * stride_pages - 1, POLICY_CTR, 8'd0);
  cie_report::info($sformatf("fill %0d pages spaced %0d pages apart", pages, stride_pages));
  foreach (ctr_pages[page]) begin
    ctr_fill(ctr_pages[page], 64);
    if (page % 16 == 15) cie_report::info($sformatf("%0d pages written", page + 1));
  end

  cie_report::info("streams over the written pages");
  ctr_page_stream("counter", "distinct reads", ctr_pages, 1'b0, 1'b1, ctr_rate[0], derivation[0]);
  ctr_page_stream("counter", "distinct writes", ctr_pages, 1'b1, 1'b1, ctr_rate[1], derivation[1]);
  ctr_report_share("distinct reads", ctr_rate[0], bypass_rate[0]);
  ctr_report_share("distinct writes", ctr_rate[1], bypass_rate[1]);
  ctr_finish();
endtask

// Counter-mode streams into pages never touched since the tree was initialized, so every page
// derives its page key and creates its counter block on chip
task perf_ctr_new_page();
  int unsigned pages = 64;
  bit ready;
  addr_t bypass_pages[$];
  addr_t read_pages[$];
  addr_t write_pages[$];
  real bypass_rate[2];
  real ctr_rate[2];
  ctr_derivation_t unused;
  ctr_derivation_t derivation[2];
  string names[2] = '{"new-page reads", "new-page writes"};
  env.cycle_budget = 3_000_000;
  env.stall_limit = 20_000;
  dram.jitter = 0;

  for (int page = 0; page < int'(pages); page++) begin
    bypass_pages.push_back(TEST_BASE + addr_t'(page) * PAGE_BYTES);
    write_pages.push_back(ctr_region_base(0) + addr_t'(page) * PAGE_BYTES);
    read_pages.push_back(ctr_region_base(0) + addr_t'(pages + page) * PAGE_BYTES);
  end
  cie_report::info($sformatf("bypass reference over %0d pages", pages));
  ctr_page_stream("bypass", "reads", bypass_pages, 1'b0, 1'b0, bypass_rate[0], unused);
  ctr_page_stream("bypass", "writes", bypass_pages, 1'b1, 1'b0, bypass_rate[1], unused);

  ctr_bring_up(1, ready);
  if (!ready) return;
  cie_report::info($sformatf("streams into %0d new pages each", pages));
  ctr_page_stream("counter", "new-page reads", read_pages, 1'b0, 1'b1, ctr_rate[0], derivation[0]);
  ctr_page_stream("counter", "new-page writes", write_pages, 1'b1, 1'b1, ctr_rate[1],
                  derivation[1]);
  ctr_report_share("new-page reads", ctr_rate[0], bypass_rate[0]);
  ctr_report_share("new-page writes", ctr_rate[1], bypass_rate[1]);

  // Hold the derivation unit to its busy target in every stream that derives keys. A stream
  // that derives none, such as reads of never-written lines, has nothing to keep it busy.
  for (int stream = 0; stream < 2; stream++) begin
    if (derivation[stream].keys == 0) begin
      $display("PERF %s counter %s derivation unit busy %0.1f%% with no key derived (no target)",
               BUILD_NAME, names[stream], derivation[stream].share);
      continue;
    end
    $display("PERF %s counter %s derivation unit busy %0.1f%% (target at least %0.0f%%)",
             BUILD_NAME, names[stream], derivation[stream].share, CTR_NEW_PAGE_BUSY_TARGET);
    cie_report::check(derivation[stream].share >= CTR_NEW_PAGE_BUSY_TARGET, $sformatf(
                      "derivation unit busy %0.1f%% of the %s, below the %0.0f%% target",
                      derivation[stream].share,
                      names[stream],
                      CTR_NEW_PAGE_BUSY_TARGET
                      ));
  end

  cie_report::info("read back the written pages");
  foreach (write_pages[page]) ctr_read_back(write_pages[page], 64);
  ctr_finish();
endtask

// Unloaded counter-mode reads of written lines whose metadata is resident
task perf_ctr_latency();
  bit ready;
  ctr_bring_up(1, ready);
  if (!ready) return;
  ctr_fill(ctr_region_base(0), 128);
  ctr_read_back(ctr_region_base(0), 128);
  ctr_latency_reads(ctr_region_base(0), 128, 64);
  ctr_finish();
endtask

task ctr_latency_reads(addr_t base, int unsigned lines, int unsigned samples);
  longint unsigned total = 0;
  longint unsigned best = '1;
  longint unsigned worst = 0;
  dram.jitter = 0;
  for (int index = 0; index < int'(samples); index++) begin
    cie_axi_txn txn = ctr_read(random_id(), line_address(base, (index * 7) % lines));
    line_addr_t line = line_of(txn.addr);
    longint unsigned latency;
    bit fetched;
    env.wait_idle();
    fetched = dram.last_rbeat_cycle.exists(line) && dram.last_rbeat_cycle[line] > txn.accept_cycle;
    cie_report::check(fetched, $sformatf("counter-mode read of line %09h made no memory read", line
                      ));
    if (!fetched) continue;
    latency = txn.done_cycle - dram.last_rbeat_cycle[line];
    total += latency;
    if (latency > worst) worst = latency;
    if (latency < best) best = latency;
  end
  $display(
      "PERF %s counter read latency: min %0d, mean %0.1f, max %0d cycles over %0d reads (limit %0d)",
      BUILD_NAME, best, real'(total) / samples, worst, samples, CTR_READ_LATENCY_LIMIT);
  cie_report::check(worst <= CTR_READ_LATENCY_LIMIT, $sformatf(
                    "counter-mode read latency reaches %0d cycles, above the specification's %0d",
                    worst,
                    CTR_READ_LATENCY_LIMIT
                    ));
endtask
