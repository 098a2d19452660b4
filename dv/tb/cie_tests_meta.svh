// Metadata tests

localparam longint unsigned META_WINDOW_PAGES = 64'd1 << PAGES_LOG2;
localparam int unsigned META_POOL_PAGES = 4 * MDC_LINES;
localparam int unsigned META_SETTLE_ROUNDS = 8;
localparam int unsigned META_HOLD_LIMIT = 4000;
localparam bit [3:0] FAULT_BLOCK_VERIFY = 4'd2;
localparam bit [3:0] FAULT_NODE_VERIFY = 4'd3;
localparam bit [3:0] FAULT_META_FETCH = 4'd4;
localparam bit [3:0] FAULT_CHAIN_DISCARD = 4'd7;
localparam bit [AXI_ID_W-1:0] META_PRESSURE_ID = 8'hE0;

typedef enum int unsigned {
  META_FLIP,
  META_REPLAY
} meta_attack_e;

int unsigned meta_keys = 1;
longint unsigned meta_pool[$];
int unsigned meta_round;
bit meta_busy;

// Writes of one pressure round kept in flight at once, zero for no bound
int unsigned meta_in_flight = 0;

// Geometry

function addr_t meta_page_address(longint unsigned page, int unsigned line = 0);
  return PROT_WINDOW + (addr_t'(page) << PAGE_OFFSET_W) + addr_t'(line) * LINE_BYTES;
endfunction

function line_addr_t meta_data_line(longint unsigned page, int unsigned line);
  return line_of(meta_page_address(page, line));
endfunction

// Level 0 is the counter block, levels 1 to TREE_LEVELS the nodes above it
function line_addr_t meta_line(int unsigned level, longint unsigned page);
  longint unsigned offset = 0;
  if (level == 0) return line_of(CTR_AREA + addr_t'(page) * LINE_BYTES);
  for (int below = 1; below < int'(level); below++) offset += 64'd1 << (PAGES_LOG2 - 3 * below);
  return line_of(TREE_AREA + addr_t'(offset + (page >> (3 * level))) * LINE_BYTES);
endfunction

function bit meta_under(int unsigned level, longint unsigned page, longint unsigned other);
  return (page >> (3 * level)) == (other >> (3 * level));
endfunction

function int unsigned meta_writes(line_addr_t line);
  return dram.line_writes.exists(line) ? dram.line_writes[line] : 0;
endfunction

function int unsigned meta_reads(line_addr_t line);
  return dram.line_reads.exists(line) ? dram.line_reads[line] : 0;
endfunction

function longint unsigned meta_write_cycle(line_addr_t line);
  return dram.last_write_cycle.exists(line) ? dram.last_write_cycle[line] : 0;
endfunction

// Bring-up

// One counter-mode region over the whole protected window under key 0
task meta_bring_up(output bit ready, input int unsigned keys = 1);
  bit [31:0] first = 32'(PROT_WINDOW >> PAGE_OFFSET_W);
  meta_keys = keys;
  ctr_bring_up(keys, ready);
  if (!ready) return;
  env.set_region(0, first, first + 32'(META_WINDOW_PAGES - 1), POLICY_CTR, 8'd0);
endtask

// Forget every counter-mode expectation, because the window reads as zero after an initialization
function void meta_forget_lines();
  ctr_plain.delete();
  ctr_unknown.delete();
  ctr_poisoned.delete();
  ctr_line_fails.delete();
  ctr_line_open.delete();
  ctr_key_refused.delete();
  ctr_key_open.delete();
endfunction

// Counter-mode requests already accepted may complete or fail once the tree is initialized. A
// write that was counted for the nonce set when it was accepted is taken back, because a dropped
// write adds no pair.
function void meta_drop_in_flight();
  for (int id = 0; id < 2 ** AXI_ID_W; id++) begin
    foreach (llc.reads_out[id][index]) begin
      if (meta_in_window(llc.reads_out[id][index].addr)) llc.reads_out[id][index].either = 1'b1;
    end
    foreach (llc.writes_out[id][index]) begin
      cie_axi_txn txn = llc.writes_out[id][index];
      if (!meta_in_window(txn.addr) || txn.either) continue;
      if (txn.exp_bresp == AXI_RESP_OKAY) ctr_write_runs -= meta_line_runs(txn);
      txn.either = 1'b1;
    end
  end
endfunction

function int unsigned meta_line_runs(cie_axi_txn txn);
  int unsigned runs = 0;
  line_addr_t  previous = '1;
  foreach (txn.beat_addr[beat]) begin
    line_addr_t line = line_of(txn.beat_addr[beat]);
    if (beat == 0 || line != previous) runs++;
    previous = line;
  end
  return runs;
endfunction

function bit meta_in_window(addr_t address);
  return address >= PROT_WINDOW && address < PROT_WINDOW + (addr_t'(1) << PROT_WINDOW_LOG2);
endfunction

// TREE_CMD, a new epoch, then the tree key and the data keys again
task meta_reinit(output bit ready);
  cie_report::info("tree initialization");
  env.reg_write(REG_TREE_CMD, 32'h1);
  meta_reload(ready);
endtask

task meta_reload(output bit ready);
  bit [31:0] status;
  epoch_t previous = ctr_epoch;
  ready = 1'b0;
  env.poll(REG_STATUS, STATUS_TREE_READY | STATUS_TREE_INIT_BUSY | STATUS_TREE_FAILED,
           STATUS_TREE_READY, "tree initialization", CTR_TREE_TIMEOUT, status);
  if ((status & 32'h23) != STATUS_TREE_READY) return;
  env.reg_expect(key_vector(REG_KEY_CTR_VALID_LO, 0), 32'd0, key_bit(0));

  // let the scoreboard hand the epoch over
  env.wait_cycles(2);
  if (cie_dpi_tree_epoch_known(ctr_epoch) == 0) begin
    cie_report::error("tree epoch not handed to the model after the initialization");
    return;
  end
  cie_report::check(ctr_epoch != previous, $sformatf(
                    "tree initialization kept epoch %024h", ctr_epoch));
  meta_forget_lines();

  cie_report::info("tree key and data keys again");
  env.load_key(KEY_IDS, ctr_tree_master, 1'b0);
  env.poll(REG_STATUS, STATUS_KEY_BUSY, 32'd0, "LOAD of the tree key", 100_000, status);
  for (int unsigned slot = 0; slot < meta_keys; slot++) begin
    env.load_key(slot, masters[slot]);
    env.reg_expect(key_vector(REG_KEY_CTR_VALID_LO, slot), key_bit(slot), key_bit(slot));
  end
  ready = 1'b1;
endtask

// Traffic

function cie_axi_txn meta_write(longint unsigned page, int unsigned line, int unsigned round,
                                bit [AXI_ID_W-1:0] id = 8'h10);
  line_addr_t target = meta_data_line(page, line);
  return ctr_write_line(id, {target, 6'd0}, ctr_pattern(target, round));
endfunction

function cie_axi_txn meta_read(longint unsigned page, int unsigned line,
                               bit [AXI_ID_W-1:0] id = 8'h11);
  return ctr_read(id, meta_page_address(page, line));
endfunction

// Scattered pages outside the subtree of one node, so that pressure never walks through it
function void meta_make_pool(int unsigned pages, int unsigned avoid_level = 0,
                             longint unsigned avoid_page = '1);
  meta_pool.delete();
  for (int index = 0; meta_pool.size() < pages; index++) begin
    longint unsigned page = splitmix64(64'hB10C_0000 + 64'(index)) % META_WINDOW_PAGES;
    if (avoid_page != '1 && meta_under(avoid_level, page, avoid_page)) continue;
    meta_pool.push_back(page);
  end
endfunction

// One whole-line write to every page of the pool. A counter-mode write answered SLVERR here
// means the engine could not make room in the metadata cache.
task meta_pressure(string step);
  int unsigned refused = 0;
  for (int id = 0; id < 16; id++) ctr_clear_seen(int'(META_PRESSURE_ID) + id);
  foreach (meta_pool[index]) begin
    int unsigned line = (meta_round * 7 + index) % 64;
    void'(meta_write(meta_pool[index], line, meta_round, META_PRESSURE_ID + AXI_ID_W'(index % 16)));
    while (llc.aw_queue.size() > 64 || (meta_in_flight > 0 && llc.pending() > meta_in_flight)) begin
      env.wait_cycles(1);
    end
  end
  env.wait_idle();
  env.wait_cycles(2);
  for (int id = 0; id < 16; id++) begin
    int unsigned key = int'(META_PRESSURE_ID) + id;
    if (ctr_bresp_seen.exists(key) && ctr_bresp_seen[key] != AXI_RESP_OKAY) refused++;
  end
  if (ctr_key_open.exists(0)) refused = 0;
  cie_report::check(refused == 0, $sformatf(
                    "%s: counter-mode writes over %0d scattered pages (metadata cache of %0d lines) answered SLVERR on %0d IDs, so dirty counter blocks and nodes were not written back",
                    step,
                    meta_pool.size(),
                    MDC_LINES,
                    refused
                    ));
  meta_round++;
endtask

// Pressure alongside a directed step. The watchers run as children of the test, so the end of
// the pressure is waited for by flag rather than with wait fork.
task meta_pressure_background(string step, int unsigned rounds = 1, bit tags = 1'b0);
  meta_busy = 1'b1;
  fork
    begin
      for (int round = 0; round < int'(rounds); round++) begin
        if (tags) ctr_pressure(meta_round++);
        else meta_pressure(step);
      end
      meta_busy = 1'b0;
    end
  join_none
endtask

task meta_pressure_wait();
  while (meta_busy) env.wait_cycles(1);
endtask

// Pressure until every metadata line on the path of a page from its counter block up to a
// level has been written since a cycle, the line at that level last
task meta_settle(longint unsigned page, int unsigned level, longint unsigned since, string step,
                 output bit settled);
  settled = 1'b0;
  for (int round = 0; round < META_SETTLE_ROUNDS && !settled; round++) begin
    longint unsigned top;
    meta_pressure(step);
    if (cie_report::errors > 0) return;
    top = meta_write_cycle(meta_line(level, page));
    settled = top > since;
    for (int below = 0; below < int'(level); below++) begin
      longint unsigned cycle = meta_write_cycle(meta_line(below, page));
      if (cycle <= since || cycle > top) settled = 1'b0;
    end
  end
  cie_report::check(settled, $sformatf(
                    "%s: metadata line %09h (level %0d of page %0h) not written back in order after %0d rounds of pressure",
                    step,
                    meta_line(
                        level, page
                    ),
                    level,
                    page,
                    META_SETTLE_ROUNDS
                    ));
endtask

// Read back the last line written on every page of the pool
task meta_read_pool();
  foreach (meta_pool[index]) begin
    int unsigned line = ((meta_round - 1) * 7 + index) % 64;
    void'(meta_read(meta_pool[index], line, AXI_ID_W'(index % 32)));
    while (llc.ar_queue.size() > 64 || (meta_in_flight > 0 && llc.pending() > meta_in_flight)) begin
      env.wait_cycles(1);
    end
  end
  env.wait_idle();
endtask

// Faults raised by the metadata engine: internal, no AXI ID, no write bit, the tree key slot and
// the metadata line address
task meta_expect_fault(line_addr_t line, bit [3:0] kind, string step);
  bit [31:0] count;
  bit [31:0] data0;
  bit [31:0] data1;
  addr_t address = {line, 6'd0};
  bit [31:0] expected1 = {1'b1, 1'b1, 2'b00, kind, 1'b0, 7'(KEY_IDS), 8'd0, address[39:32]};
  bit [31:0] mask = 32'hFFFF_FFFF;
  env.reg_read(REG_FAULT_COUNT, count);
  cie_report::check(
      count[4:0] != 0, $sformatf(
      "%s: fault log empty, expected type %0d for metadata line %09h", step, kind, line));
  if (count[4:0] == 0) return;
  env.reg_read(REG_FAULT_DATA0, data0);
  env.reg_read(REG_FAULT_DATA1, data1);
  cie_report::check(data0 == {address[31:6], 6'd0}, $sformatf(
                    "%s: FAULT_DATA0 %08h, expected metadata line address %08h",
                    step,
                    data0,
                    {
                      address[31:6], 6'd0
                    }
                    ));
  cie_report::check((data1 & mask) == (expected1 & mask), $sformatf(
                    "%s: FAULT_DATA1 %08h, expected %08h under mask %08h (type %0d, internal)",
                    step,
                    data1,
                    expected1,
                    mask,
                    kind
                    ));
  env.reg_write(REG_FAULT_POP, 32'h1);
endtask

task meta_read_status(output bit [31:0] status);
  env.reg_read(REG_STATUS, status);
endtask

// Walks from a cold cache

// Groups of pages whose paths share no node, then pairs that share exactly the node at one level
task meta_cold_walks();
  bit ready;
  env.cycle_budget = 2_000_000;
  meta_bring_up(ready);
  if (!ready) return;
  for (int level = TREE_LEVELS + 1; level >= 1; level--) begin
    longint unsigned pages[$];
    int unsigned meta_fetches = 0;
    if (level == TREE_LEVELS + 1) begin
      cie_report::info("eight pages whose paths share no node");
      for (int top = 0; top < 8; top++)
      pages.push_back(64'(top) << (PAGES_LOG2 - 3) | 64'(top * 9));
    end else begin
      longint unsigned base = splitmix64(64'(level)) % META_WINDOW_PAGES;
      longint unsigned span = 64'd1 << (3 * (level - 1));
      base = (base >> (3 * level)) << (3 * level);
      cie_report::info($sformatf("pages meeting first at their level %0d node", level));
      pages.push_back(base);
      pages.push_back(base + span * 3);
      pages.push_back(base + span * 6 + 1);
    end

    // cold reads, then writes, then reads of written and unwritten lines
    foreach (pages[index]) void'(meta_read(pages[index], 3, AXI_ID_W'(index)));
    env.wait_idle();
    foreach (pages[index]) void'(meta_write(pages[index], 3 + index, level, AXI_ID_W'(index)));
    env.wait_idle();
    foreach (pages[index]) begin
      void'(meta_read(pages[index], 3 + index, AXI_ID_W'(index)));
      void'(meta_read(pages[index], 60, AXI_ID_W'(index + 8)));
    end
    env.wait_idle();
    foreach (pages[index]) begin
      for (int up = 0; up <= TREE_LEVELS; up++)
      meta_fetches += meta_reads(meta_line(up, pages[index]));
      void'(ctr_check_image(0, meta_data_line(pages[index], 3 + index)));
    end

    // a pristine path is built on chip, so no metadata line is read from DRAM
    cie_report::check(meta_fetches == 0, $sformatf(
                      "%0d metadata reads on pristine paths, expected none", meta_fetches));
    ctr_expect_log_empty("after the cold walks");
    if (level > 1) begin
      meta_reinit(ready);
      if (!ready) return;
    end
  end
  ctr_finish();
endtask

// Random traffic over a footprint several times the metadata cache

task meta_random_traffic(int unsigned bursts, int unsigned pages, bit mixed);
  addr_t xts_base = TEST_BASE;
  addr_t bypass_base = TEST_BASE + 8 * PAGE_BYTES;
  meta_make_pool(pages);
  for (int count = 0; count < int'(bursts); count++) begin
    int unsigned kind = $urandom_range(9);
    bit write = ($urandom_range(99) < 55);
    longint unsigned page = meta_pool[$urandom_range(meta_pool.size()-1)];
    if (mixed && kind == 8) void'(random_burst(write, xts_base, 256, 64, 8));
    else if (mixed && kind == 9) void'(random_burst(write, bypass_base, 256, 64, 8));
    else void'(ctr_random_burst(write, meta_page_address(page), 64, 64, 4));
    while (llc.ar_queue.size() + llc.aw_queue.size() > 24) env.wait_cycles(1);
    if (count % 1000 == 999) cie_report::info($sformatf("%0d bursts issued", count + 1));
  end
  env.wait_idle();
endtask

task meta_mixed_keys();
  bit [31:0] xts_page = 32'(TEST_BASE >> PAGE_OFFSET_W);
  masters[1] = cie_env::random_key();
  env.load_key(1, masters[1]);
  env.set_region(2, xts_page, xts_page + 7, POLICY_XTS, 8'd1);
  env.set_region(3, xts_page + 8, xts_page + 15, POLICY_BYPASS, 8'd0);
endtask

task meta_footprint_random();
  bit ready;
  env.cycle_budget = 3_000_000;
  env.stall_limit  = 20_000;
  meta_bring_up(ready);
  if (!ready) return;
  meta_mixed_keys();
  backpressure_on();
  cie_report::info($sformatf("random traffic over %0d scattered pages", META_POOL_PAGES));
  meta_random_traffic(4000, META_POOL_PAGES, 1'b1);
  llc.set_backpressure(100, 100);
  dram.set_backpressure(100, 100);
  cie_report::info("read back every touched page");
  foreach (meta_pool[index]) begin
    void'(meta_read(meta_pool[index], $urandom_range(63), AXI_ID_W'(index % 32)));
    while (llc.ar_queue.size() > 64) env.wait_cycles(1);
  end
  env.wait_idle();
  ctr_expect_log_empty("after clean traffic");
  ctr_finish();
endtask

// DRAM attacks on written-back metadata

// Read the attacked line once. The walk reaches DRAM only after the attacked line has left the
// cache, so the read must fail exactly when that line was fetched.
task meta_probe(longint unsigned page, int unsigned line, line_addr_t attacked, bit [3:0] kind,
                output bit detected);
  line_addr_t target = meta_data_line(page, line);
  int unsigned reads_before = meta_reads(attacked);
  bit fetched;
  bit [1:0] resp;
  ctr_line_open[target] = 1'b1;
  ctr_attacked_read(target, 8'hA5, resp);
  ctr_line_open.delete(target);
  fetched  = meta_reads(attacked) > reads_before;
  detected = (resp == AXI_RESP_SLVERR);
  cie_report::check(resp == (fetched ? AXI_RESP_SLVERR : AXI_RESP_OKAY), $sformatf(
                    "line %09h read with %s, attacked metadata line %09h %s fetched",
                    target,
                    resp_name(
                        resp
                    ),
                    attacked,
                    fetched ? "was" : "was not"
                    ));
  if (detected) meta_expect_fault(attacked, kind, "attacked read");
endtask

task meta_attack(int unsigned level, meta_attack_e attack, output bit detected);
  longint unsigned page = (splitmix64(64'(level) + 64'h77) % META_WINDOW_PAGES) | 64'd5;
  line_addr_t target = meta_data_line(page, 5);
  line_addr_t attacked = meta_line(level, page);
  line_addr_t tag_line = line_of(ctr_tag_address(target));
  bit [3:0] kind = (level == 0) ? FAULT_BLOCK_VERIFY : FAULT_NODE_VERIFY;
  longint unsigned since;
  bit settled;
  detected = 1'b0;
  meta_make_pool(META_POOL_PAGES, level, page);

  cie_report::info($sformatf("write page %0h and push level %0d of its path out", page, level));
  since = now_cycle();
  void'(meta_write(page, 5, 0));
  env.wait_idle();
  meta_settle(page, level, since, "first write-back", settled);
  if (!settled) return;

  if (attack == META_REPLAY) begin
    line_addr_t lines[$];
    line_t saved[line_addr_t];
    lines.push_back(attacked);
    lines.push_back(target);
    lines.push_back(tag_line);
    if (level > 0) lines.push_back(meta_line(0, page));
    dram.snapshot(lines, saved);
    cie_report::info("rewrite the line, write the path back again, then replay the old images");
    since = now_cycle();
    void'(meta_write(page, 5, 1));
    env.wait_idle();
    meta_settle(page, level, since, "second write-back", settled);
    if (!settled) return;
    dram.restore(saved);
  end else begin
    cie_report::info($sformatf("flip a bit of metadata line %09h", attacked));
    dram.flip_bit(attacked, $urandom_range(LINE_W - 1));
  end

  for (int round = 0; round < META_SETTLE_ROUNDS && !detected; round++) begin
    meta_probe(page, 5, attacked, kind, detected);
    if (!detected) meta_pressure("pressure after the attack");
    if (cie_report::errors > 0) return;
  end
  cie_report::check(
      detected, $sformatf(
      "attacked metadata line %09h never fetched again, the attack was not exercised", attacked));
  if (!detected) return;

  cie_report::info("the attacked line fails again, every other line reads clean");
  ctr_line_fails[target] = 1'b1;
  void'(meta_read(page, 5, 8'hA6));
  env.wait_idle();
  meta_expect_fault(attacked, kind, "second read");
  meta_read_pool();
  ctr_expect_log_empty("after the attack");
endtask

task meta_attack_block_flip();
  bit ready;
  bit detected;
  env.cycle_budget = 4_000_000;
  env.stall_limit  = 20_000;
  meta_bring_up(ready);
  if (!ready) return;
  meta_attack(0, META_FLIP, detected);
  ctr_finish();
endtask

task meta_attack_node_flip();
  bit ready;
  bit detected;
  env.cycle_budget = 12_000_000;
  env.stall_limit  = 20_000;
  meta_bring_up(ready);
  if (!ready) return;
  for (int level = 1; level <= TREE_LEVELS; level++) begin
    meta_attack(level, META_FLIP, detected);
    if (cie_report::errors > 0) return;
    meta_reinit(ready);
    if (!ready) return;
  end
  ctr_finish();
endtask

task meta_attack_block_replay();
  bit ready;
  bit detected;
  env.cycle_budget = 6_000_000;
  env.stall_limit  = 20_000;
  meta_bring_up(ready);
  if (!ready) return;
  meta_attack(0, META_REPLAY, detected);
  ctr_finish();
endtask

// The old L1 node image is put back once the node has left the cache, so only the fetch that
// follows the eviction can see it
task meta_attack_node_replay();
  bit ready;
  bit detected;
  env.cycle_budget = 6_000_000;
  env.stall_limit  = 20_000;
  meta_bring_up(ready);
  if (!ready) return;
  meta_attack(1, META_REPLAY, detected);
  ctr_finish();
endtask

// Walks and write-back chains on one node

// P0 and P1 share the L1 node N. P1 is dirty while a read of P0 walks through N, whose read data
// is held for some cycles while pressure pushes the dirty block of P1 out.
task meta_sibling_round(longint unsigned page, int unsigned hold_cycles, output bit joined);
  longint unsigned sibling = page + 1;
  line_addr_t node = meta_line(1, page);
  line_addr_t sibling_block = meta_line(0, sibling);
  longint unsigned since = now_cycle();
  int unsigned node_reads;
  int unsigned sibling_writes;
  longint unsigned start;
  bit settled;
  joined = 1'b0;
  meta_make_pool(META_POOL_PAGES, 1, page);

  void'(meta_write(page, 0, meta_round));
  void'(meta_write(sibling, 0, meta_round));
  env.wait_idle();
  meta_settle(page, 1, since, "N written back", settled);
  if (!settled) return;
  meta_pressure("N pushed out");

  void'(meta_write(sibling, 1, meta_round));
  env.wait_idle();
  node_reads = meta_reads(node);
  sibling_writes = meta_writes(sibling_block);
  dram.hold_read[node] = 1'b1;
  void'(meta_read(page, 0, 8'h21));
  meta_pressure_background("sibling eviction");
  start = now_cycle();
  while (now_cycle() < start + hold_cycles && meta_writes(
      sibling_block
  ) == sibling_writes) begin
    env.wait_cycles(1);
  end
  joined = meta_reads(node) > node_reads && meta_writes(sibling_block) > sibling_writes;
  env.wait_cycles(8);
  dram.hold_read.delete(node);
  meta_pressure_wait();
  env.wait_idle();
  cie_report::info($sformatf(
                   "walk fetched N %0d times, sibling block written %0d times during the hold",
                   meta_reads(
                       node
                   ) - node_reads,
                   meta_writes(
                       sibling_block
                   ) - sibling_writes
                   ));
  void'(meta_read(page, 0, 8'h22));
  void'(meta_read(sibling, 0, 8'h23));
  void'(meta_read(sibling, 1, 8'h24));
  env.wait_idle();
endtask

task meta_siblings(int unsigned rounds, int unsigned hold_cycles);
  bit ready;
  int unsigned joined_rounds = 0;
  env.cycle_budget = 12_000_000;
  env.stall_limit  = 20_000;
  meta_bring_up(ready);
  if (!ready) return;
  for (int round = 0; round < int'(rounds); round++) begin
    bit joined;
    longint unsigned page = ((splitmix64(64'(round) + 64'h5B) % META_WINDOW_PAGES) >> 3) << 3;
    meta_sibling_round(page, hold_cycles, joined);
    if (cie_report::errors > 0) return;
    joined_rounds += joined;
  end
  cie_report::info($sformatf(
                   "%0d of %0d rounds had the sibling chain write back while the walk held N",
                   joined_rounds,
                   rounds
                   ));
  ctr_expect_log_empty("after the sibling rounds");
  ctr_finish();
endtask

task walk_vs_sibling_eviction();
  meta_siblings(6, 200);
endtask

// Hold the N read response long enough for the chain to need N, as in the counterexample.
// The ports cannot make the chain start before the walk's fetch, so rounds are repeated.
task murphi_shared_node_fetch();
  meta_siblings(3, META_HOLD_LIMIT);
endtask

// Write-back held in the DRAM model

// A page's dirty counter block is pushed out while its write-back B is held, and a second write
// to the page arrives in that window. With sibling set, the write goes to a page that needs a
// walk through the held L1 node instead.
task meta_held_writeback(bit sibling, bit read_during_hold);
  bit ready;
  longint unsigned page = ((splitmix64(64'h5EA1) % META_WINDOW_PAGES) >> 3) << 3;
  line_addr_t held = sibling ? meta_line(1, page) : meta_line(0, page);
  int unsigned writes;
  int unsigned reads;
  env.cycle_budget = 8_000_000;
  env.stall_limit  = 20_000;
  meta_bring_up(ready);
  if (!ready) return;
  meta_make_pool(META_POOL_PAGES, 1, page);

  cie_report::info($sformatf("write page %0h, then hold the write-back of line %09h", page, held));
  void'(meta_write(page, 1, 0));
  void'(meta_write(page, 0, 0));
  env.wait_idle();
  writes = meta_writes(held);
  dram.hold_bresp[held] = 1'b1;
  dram.stale_reads = 1'b1;
  meta_pressure_background("eviction under a held write-back", META_SETTLE_ROUNDS);
  while (meta_busy && meta_writes(held) == writes) env.wait_cycles(4);
  cie_report::check(
      meta_writes(held) > writes, $sformatf(
      "line %09h never written back under pressure, the held window was not reached", held));

  reads = meta_reads(held);
  if (sibling) void'(meta_write(page + 1, 0, 1, 8'h31));
  else void'(meta_write(page, 1, 1, 8'h31));
  if (read_during_hold) void'(meta_read(page, 0, 8'h32));
  env.wait_cycles(META_HOLD_LIMIT);
  cie_report::check(meta_reads(held) == reads, $sformatf(
                    "line %09h read from DRAM %0d times while its write-back was not acknowledged",
                    held,
                    meta_reads(
                        held
                    ) - reads
                    ));
  dram.hold_bresp.delete(held);
  meta_pressure_wait();
  env.wait_idle();
  cie_report::check(dram.stale_read_count == 0, $sformatf(
                    "%0d memory reads passed a write to their line that was not yet acknowledged",
                    dram.stale_read_count
                    ));

  cie_report::info("read both lines back and write the second again");
  void'(meta_read(page, 0, 8'h33));
  void'(meta_read(page, 1, 8'h34));
  if (sibling) void'(meta_read(page + 1, 0, 8'h35));
  env.wait_idle();
  void'(meta_write(page, 1, 2, 8'h36));
  env.wait_idle();
  void'(meta_read(page, 1, 8'h37));
  env.wait_idle();
  ctr_expect_log_empty("after the held write-back");
  ctr_finish();
endtask

task ctr_write_during_writeback();
  meta_held_writeback(1'b0, 1'b1);
endtask

task murphi_sealed_increment();
  meta_held_writeback(1'b0, 1'b0);
endtask

task murphi_entry_retire_ack();
  meta_held_writeback(1'b1, 1'b0);
endtask

// The ports cannot choose the victim or the cycle of the eviction, so the write to line 1 is
// issued while the block of the page is pushed out, at a spread of offsets
task meta_race_eviction(string step, int unsigned rounds);
  bit ready;
  env.cycle_budget = 8_000_000;
  env.stall_limit  = 20_000;
  meta_bring_up(ready);
  if (!ready) return;
  for (int round = 0; round < int'(rounds); round++) begin
    longint unsigned page = ((splitmix64(64'h9A0 + 64'(round)) % META_WINDOW_PAGES) >> 3) << 3;
    int unsigned writes_before;
    meta_make_pool(META_POOL_PAGES, 1, page);
    void'(meta_write(page, 0, round));
    env.wait_idle();
    writes_before = meta_writes(meta_line(0, page));
    meta_pressure_background(step, 2);
    for (
        int count = 0;
        count < 60 && meta_busy && meta_writes(meta_line(0, page)) == writes_before;
        count++
    ) begin
      void'(meta_write(page, 1 + count % 8, round * 64 + count, 8'h41));
      env.wait_cycles($urandom_range(40, 1));
    end
    meta_pressure_wait();
    env.wait_idle();
    void'(meta_read(page, 0, 8'h42));
    void'(meta_read(page, 1, 8'h43));
    env.wait_idle();
    void'(meta_write(page, 1, 999, 8'h44));
    void'(meta_read(page, 1, 8'h45));
    env.wait_idle();
    if (cie_report::errors > 0) return;
  end
  ctr_expect_log_empty(step);
  ctr_finish();
endtask

task murphi_pipe_sealed_write();
  meta_race_eviction("minor write against a sealed block", 3);
endtask

task murphi_pipe_evict_race();
  meta_race_eviction("eviction in the cycle of a minor write", 3);
endtask

// Write-back load

// Scattered pages under write-back load. With flips, tree-node lines of the pool are flipped as
// the traffic runs, and lines may then fail, but every request must get its response.
task meta_stress(int unsigned flips, bit with_bypass);
  bit ready;
  bit [31:0] status;
  bit [31:0] count;
  int unsigned fetched_after_flip = 0;
  line_addr_t flipped[$];
  int unsigned reads_at_flip[$];
  env.cycle_budget = 6_000_000;
  env.stall_limit  = 20_000;
  meta_bring_up(ready);
  if (!ready) return;
  if (with_bypass) meta_mixed_keys();
  for (int phase = 0; phase < 4; phase++) begin
    cie_report::info($sformatf("write-back load, phase %0d", phase));
    if (flips > 0 && phase > 0) begin
      for (int flip = 0; flip < int'(flips); flip++) begin
        longint unsigned page = meta_pool[$urandom_range(meta_pool.size()-1)];
        line_addr_t node = meta_line($urandom_range(2, 1), page);
        dram.flip_bit(node, $urandom_range(LINE_W - 1));
        flipped.push_back(node);
        reads_at_flip.push_back(meta_reads(node));
      end
      ctr_key_open[0] = 1'b1;
    end
    meta_random_traffic(1500, META_POOL_PAGES, with_bypass);
  end
  foreach (flipped[index])
    fetched_after_flip += (meta_reads(flipped[index]) > reads_at_flip[index]);
  env.reg_read(REG_FAULT_COUNT, count);
  meta_read_status(status);
  if (flips > 0) begin
    cie_report::info($sformatf(
                     "%0d flipped node lines fetched after their flip, %0d faults logged, STATUS %08h",
                     fetched_after_flip,
                     count[4:0],
                     status
                     ));
    cie_report::check(fetched_after_flip == 0 || count[4:0] != 0 || count[31:16] != 0,
                      "flipped tree nodes were fetched but no fault was logged");
    cie_report::check(fetched_after_flip > 0,
                      "no flipped tree node was fetched again, the flips were not exercised");
    meta_reinit(ready);
    if (!ready) return;
    cie_report::info("the window reads as zero after the initialization");
    meta_make_pool(64);
    foreach (meta_pool[index]) void'(meta_read(meta_pool[index], 0, AXI_ID_W'(index)));
    env.wait_idle();
  end else begin
    ctr_expect_log_empty("after the write-back load");
  end
  ctr_finish();
endtask

task writeback_stress_scattered();
  meta_stress(0, 1'b0);
endtask

task tree_flip_under_writeback();
  meta_stress(3, 1'b0);
endtask

// Chains wait for each other's parents under a nearly full eviction buffer, with bypass and XTS
// traffic alongside, which must keep moving
task murphi_chain_reservation();
  meta_stress(0, 1'b1);
endtask

// Tree-failed state

// P0 is dirty when its chain fetches N, and that fetch returns SLVERR once. The chain is
// discarded and the tree fails until the next initialization.
task meta_chain_discard(bit replay);
  bit ready;
  bit [31:0] status;
  longint unsigned page = ((splitmix64(64'hD15C) % META_WINDOW_PAGES) >> 3) << 3;
  line_addr_t node = meta_line(1, page);
  line_addr_t block = meta_line(0, page);
  line_addr_t lines[$];
  line_t saved[line_addr_t];
  longint unsigned since;
  int unsigned accesses_before;
  bit settled;
  env.cycle_budget = 6_000_000;
  env.stall_limit  = 20_000;
  meta_bring_up(ready);
  if (!ready) return;
  meta_make_pool(META_POOL_PAGES, 1, page);

  cie_report::info("P0 written back once, so an old image of its block is in DRAM");
  since = now_cycle();
  void'(meta_write(page, 0, 0));
  env.wait_idle();
  meta_settle(page, 1, since, "first write-back of P0", settled);
  if (!settled) return;
  lines.push_back(block);
  lines.push_back(meta_data_line(page, 0));
  lines.push_back(line_of(ctr_tag_address(meta_data_line(page, 0))));
  dram.snapshot(lines, saved);

  cie_report::info("P1 written back through N, then P0 dirty again");
  since = now_cycle();
  void'(meta_write(page + 1, 0, 0));
  env.wait_idle();
  meta_settle(page + 1, 1, since, "write-back of P1", settled);
  if (!settled) return;
  meta_pressure("N pushed out");
  void'(meta_write(page, 0, 1));
  env.wait_idle();

  cie_report::info("push P0 out with the fetch of N failing once");
  dram.read_error_once[node] = AXI_RESP_SLVERR;
  ctr_key_open[0] = 1'b1;
  for (int attempt = 0; attempt < 6 && dram.read_error_once.exists(node); attempt++) begin
    for (int round = 0; round < 3 && dram.read_error_once.exists(node); round++) begin
      meta_pressure("eviction of P0");
    end
    if (dram.read_error_once.exists(node)) begin
      void'(meta_write(page, 0, 2 + attempt));
      env.wait_idle();
    end
  end
  cie_report::check(!dram.read_error_once.exists(node),
                    "N was never fetched again, the chain discard was not exercised");
  if (dram.read_error_once.exists(node)) return;
  env.poll(REG_STATUS, STATUS_TREE_FAILED, STATUS_TREE_FAILED, "STATUS.tree_failed", 20_000,
           status);
  meta_expect_fault(node, FAULT_CHAIN_DISCARD, "chain discard");

  if (replay) begin
    cie_report::info("replay the old block of P0 with its data and tag");
    dram.restore(saved);
  end

  cie_report::info("every counter-mode request refused without memory access");
  ctr_key_open.delete(0);
  ctr_key_refused[0] = 1'b1;
  accesses_before = dram.accesses(meta_data_line(page, 0));
  void'(meta_read(page, 0, 8'h51));
  void'(meta_write(page, 0, 2, 8'h52));
  void'(meta_read(meta_pool[0], 0, 8'h53));
  env.wait_idle();
  cie_report::check(dram.accesses(meta_data_line(page, 0)) == accesses_before,
                    "line of P0 reached memory with the tree failed");
  ctr_expect_log_empty("with the tree failed");

  cie_report::info("a new tree reads P0 as zero");
  meta_reinit(ready);
  if (!ready) return;
  env.reg_expect(REG_STATUS, 32'd0, STATUS_TREE_FAILED);
  void'(meta_read(page, 0, 8'h54));
  env.wait_idle();
  void'(meta_write(page, 0, 3, 8'h55));
  void'(meta_read(page, 0, 8'h56));
  env.wait_idle();
  ctr_finish();
endtask

task tree_chain_discard_replay();
  meta_chain_discard(1'b1);
endtask

task murphi_tree_failed();
  meta_chain_discard(1'b0);
endtask

// Tree initialization under traffic

// Counter-mode traffic keeps running into the initialization. Requests in flight may complete
// or fail, new ones are refused until the keys are loaded again, and the same lines are then
// written and read under the new epoch while the nonce set keeps every earlier pair.
task tree_init_under_traffic();
  bit ready;
  addr_t base;
  env.cycle_budget = 3_000_000;
  env.stall_limit  = 20_000;
  ctr_bring_up(2, ready);
  if (!ready) return;
  meta_keys = 2;
  base = ctr_region_base(0);
  for (int round = 0; round < 3; round++) begin
    cie_report::info($sformatf("round %0d: traffic on the resident footprint", round));
    ctr_fill(base, 64, round);
    for (int count = 0; count < 200; count++) begin
      void'(ctr_random_burst($urandom_range(1), base, 64, 64, 4));
      if (count == 150) begin
        ctr_key_open[0] = 1'b1;
        ctr_key_open[1] = 1'b1;
        meta_drop_in_flight();
        cie_report::info("TREE_CMD under traffic");
        env.reg_write(REG_TREE_CMD, 32'h1);
        meta_drop_in_flight();
        cie_report::info("TREE_CMD written");
        env.wait_cycles(1);
        ctr_key_refused[0] = 1'b1;
        ctr_key_refused[1] = 1'b1;
      end
      while (llc.ar_queue.size() + llc.aw_queue.size() > 8) env.wait_cycles(1);
    end
    env.wait_idle();
    meta_reload(ready);
    if (!ready) return;
    cie_report::info("the same lines read as zero under the new epoch");
    ctr_read_back(base, 64);
  end
  ctr_fill(base, 64, 9);
  ctr_read_back(base, 64);
  ctr_expect_log_empty("after the initializations");
  ctr_finish();
endtask

// XTS data and XTS traffic run through a tree initialization unchanged
task xts_across_tree_init();
  bit ready;
  bit [31:0] status;
  bit [31:0] xts_page = 32'(TEST_BASE >> PAGE_OFFSET_W);
  longint unsigned worst = 0;
  cie_axi_txn probes[$];
  env.cycle_budget = 2_000_000;
  ctr_bring_up(1, ready);
  if (!ready) return;
  masters[1] = cie_env::random_key();
  env.load_key(1, masters[1]);
  env.set_region(2, xts_page, xts_page + 3, POLICY_XTS, 8'd1);
  fill_lines(TEST_BASE, 128);

  cie_report::info("XTS reads and writes through the initialization");
  for (int count = 0; count < 400; count++) begin
    if (count == 100) env.reg_write(REG_TREE_CMD, 32'h1);
    if (count % 4 == 0)
      probes.push_back(llc.read(random_id(16), line_address(TEST_BASE, count % 128)));
    else void'(random_burst($urandom_range(1), TEST_BASE + 128 * LINE_BYTES, 128, 64, 4));
    while (llc.ar_queue.size() + llc.aw_queue.size() > 8) env.wait_cycles(1);
  end
  env.wait_idle();
  env.poll(REG_STATUS, STATUS_TREE_READY | STATUS_TREE_INIT_BUSY, STATUS_TREE_READY,
           "tree initialization", CTR_TREE_TIMEOUT, status);
  env.reg_expect(key_vector(REG_KEY_VALID_LO, 1), key_bit(1), key_bit(1));
  foreach (probes[index]) begin
    longint unsigned latency = probes[index].done_cycle - probes[index].accept_cycle;
    if (latency > worst) worst = latency;
  end
  cie_report::info($sformatf("longest XTS read across the initialization: %0d cycles", worst));

  // an XTS read never waits for a derivation, which takes hundreds of cycles
  cie_report::check(worst < 400, $sformatf(
                    "an XTS read took %0d cycles across the tree initialization", worst));
  read_lines(TEST_BASE, 128);
  for (int line = 0; line < 128; line += 9) check_ciphertext(line_address(TEST_BASE, line), 1);
endtask

// The derivation of a page key spans a tree initialization
task murphi_pipe_init_generation();
  bit ready;
  longint unsigned page = 64'd300;
  env.cycle_budget = 2_000_000;
  meta_bring_up(ready);
  if (!ready) return;
  cie_report::info("write and read a page whose key is not cached, then initialize at once");
  ctr_key_open[0] = 1'b1;
  void'(meta_write(page, 0, 0));
  void'(meta_read(page, 0));
  env.wait_cycles(20);
  env.reg_write(REG_TREE_CMD, 32'h1);
  env.wait_cycles(1);
  ctr_key_refused[0] = 1'b1;
  env.wait_idle();
  meta_reload(ready);
  if (!ready) return;
  cie_report::info("write and read under the new epoch");
  void'(meta_write(page, 1, 1));
  env.wait_idle();
  void'(meta_read(page, 1));
  void'(meta_read(page, 0));
  env.wait_idle();
  ctr_expect_log_empty("after the initialization");
  ctr_finish();
endtask

// Zeroize and reload of the data key while a write waits for its page key
task murphi_pipe_install_generation();
  bit ready;
  longint unsigned page = 64'd301;
  bit [AXI_ID_W-1:0] id = 8'h61;
  env.cycle_budget = 2_000_000;
  meta_bring_up(ready);
  if (!ready) return;
  ctr_clear_seen(int'(id));
  void'(meta_write(page, 1, 0, id));
  while (llc.aw_queue.size() > 0) env.wait_cycles(1);
  env.wait_cycles(4);
  cie_report::info("zeroize key 0 during the derivation and load a new key");
  ctr_key_open[0] = 1'b1;
  meta_drop_in_flight();
  env.zeroize_key(0);
  masters[0] = cie_env::random_key();
  env.load_key(0, masters[0]);
  env.wait_idle();
  env.wait_cycles(2);
  cie_report::check(ctr_bresp_seen.exists(int'(id)) && ctr_bresp_seen[int'(id)] == AXI_RESP_SLVERR,
                    "write waiting for its page key completed through a zeroize");
  if (ctr_write_runs > 0) ctr_write_runs--;
  ctr_key_open.delete(0);
  ctr_plain.delete(meta_data_line(page, 1));
  cie_report::info("write and read under the new key");
  void'(meta_write(page, 1, 1));
  env.wait_idle();
  void'(meta_read(page, 1));
  env.wait_idle();
  ctr_finish();
endtask

// Back-to-back increments in one counter slice, whole-line writes with their data complete
task murphi_pipe_slice_forward();
  bit ready;
  longint unsigned major;
  int minor;
  meta_bring_up(ready);
  if (!ready) return;
  for (int page = 400; page < 404; page++) begin
    void'(meta_write(page, 63, 0));
    env.wait_idle();
    for (int round = 0; round < 4; round++) begin
      void'(meta_write(page, 0, round, 8'h70));
      void'(meta_write(page, 1, round, 8'h71));
      void'(meta_write(page, 2, round, 8'h72));
      env.wait_idle();
    end
    for (int line = 0; line < 3; line++) begin
      void'(cie_dpi_ctr_counter(64'(meta_data_line(page, line)), major, minor));
      cie_report::check(
          major == 0 && minor == 4, $sformatf(
          "line %0d of page %0d at counter (%0d, %0d), expected (0, 4)", line, page, major, minor));
      void'(ctr_check_image(0, meta_data_line(page, line), 1'b0));
      void'(meta_read(page, line, 8'h73));
    end
    env.wait_idle();
  end
  ctr_expect_log_empty("after the increments");
  ctr_finish();
endtask

// A lookup timed against the fill of its counter block, first on pristine pages, then on pages
// whose blocks were written back and pushed out
task murphi_pipe_fill_bypass();
  bit ready;
  env.cycle_budget = 6_000_000;
  env.stall_limit  = 20_000;
  meta_bring_up(ready);
  if (!ready) return;
  for (int phase = 0; phase < 2; phase++) begin
    longint unsigned pages[$];
    for (int index = 0; index < 16; index++) pages.push_back(64'(2048 + 16 * index + phase * 512));
    if (phase == 1) begin
      longint unsigned since = now_cycle();
      bit settled;
      foreach (pages[index]) void'(meta_write(pages[index], 0, 0));
      env.wait_idle();
      meta_make_pool(META_POOL_PAGES, 3, pages[0]);
      meta_settle(pages[$], 0, since, "blocks written back", settled);
      if (!settled) return;
      meta_pressure("blocks pushed out");
    end
    cie_report::info($sformatf(
                     "phase %0d: reads with a write to the same block %0d to %0d cycles later",
                     phase,
                     0,
                     4 * pages.size()
                     ));
    foreach (pages[index]) begin
      void'(meta_read(pages[index], 0, 8'h80));
      env.wait_cycles(DRAM_LATENCY - 8 + 2 * index);
      void'(meta_write(pages[index], 1, phase, 8'h81));
      env.wait_idle();
    end
    foreach (pages[index]) void'(meta_read(pages[index], 1, 8'h82));
    env.wait_idle();
  end
  ctr_expect_log_empty("after the fill races");
  ctr_finish();
endtask

// A write that reaches the key-wait limit must leave its minor alone
task murphi_pipe_early_increment();
  bit ready;
  bit [31:0] data;
  longint unsigned page = 64'd500;
  line_addr_t target = meta_data_line(page, 0);
  longint unsigned major;
  int minor;
  bit [AXI_ID_W-1:0] id = 8'h90;
  env.cycle_budget = 3_000_000;
  meta_bring_up(ready);
  if (!ready) return;
  env.reg_write(REG_KEY_WAIT_LIMIT, 300);
  void'(meta_write(page, 0, 0));
  env.wait_idle();

  cie_report::info($sformatf("touch %0d other pages to push the page key out", PKC_ENTRIES + 16));
  for (int index = 0; index < int'(PKC_ENTRIES) + 16; index++) begin
    void'(meta_write(64'(1000 + index), 0, 0, AXI_ID_W'(index % 16)));
    while (llc.aw_queue.size() > 32) env.wait_cycles(1);
  end
  env.wait_idle();

  cie_report::info("stuck raw bit, then a second write to the line");
  cie_entropy::stuck_value = $urandom_range(1);
  cie_entropy::stuck = 1'b1;
  env.poll(REG_STATUS, 32'h4, 32'h4, "health alarm", 20_000, data);
  ctr_line_open[target] = 1'b1;
  ctr_clear_seen(int'(id));
  void'(meta_write(page, 0, 1, id));
  env.wait_idle();
  env.wait_cycles(2);

  // The page-key cache may replace any unpinned entry, so the page key can still be cached here
  // and the write then completes. The case is not reached, which is a failure of the test.
  cie_report::check(ctr_bresp_seen.exists(int'(id)) && ctr_bresp_seen[int'(id)] == AXI_RESP_SLVERR,
                    $sformatf(
                    "write completed during the alarm, so the page key of page %0h was still cached after %0d other page keys and the key-wait case was not reached",
                    page,
                    PKC_ENTRIES + 16
                    ));
  if (!ctr_bresp_seen.exists(int'(id)) || ctr_bresp_seen[int'(id)] != AXI_RESP_SLVERR) return;
  ctr_line_open.delete(target);
  ctr_plain[target] = ctr_pattern(target, 0);
  ctr_unknown.delete(target);
  void'(cie_dpi_ctr_counter(64'(target), major, minor));
  cie_report::check(major == 0 && minor == 1, $sformatf(
                    "line %09h at counter (%0d, %0d) after the refused write, expected (0, 1)",
                    target,
                    major,
                    minor
                    ));
  ctr_expect_fault(target, id, 0, 1'b1, FAULT_KEY_WAIT);

  cie_report::info("clear the alarm and read the line of the first write");
  cie_entropy::stuck = 1'b0;
  env.reg_write(REG_HEALTH_CTRL, 32'h1);
  env.reg_write(REG_IRQ_STATUS, 32'h1);
  env.poll(REG_STATUS, 32'hC, 32'h8, "reseed after the alarm clear", 50_000, data);
  void'(meta_read(page, 0));
  env.wait_idle();
  ctr_expect_log_empty("after the alarm");
  ctr_finish();
endtask

// Tag lines

// Tag lines are evicted under a DRAM model that delays tag-line B responses and lets a read pass
// an unacknowledged write to its line. A clean read must never be flagged.
task meta_tag_traffic(bit hold_one, bit fetch_held);
  bit ready;
  addr_t base;
  line_addr_t target;
  line_addr_t tag_line;
  env.cycle_budget = 4_000_000;
  env.stall_limit  = 20_000;
  ctr_bring_up(1, ready);
  if (!ready) return;
  base = ctr_region_base(0);
  target = line_of(base);
  tag_line = line_of(ctr_tag_address(target));
  dram.stale_reads = 1'b1;
  dram.bresp_delay[MEM_CLASS_TAG] = 200;

  for (int round = 0; round < 2; round++) begin
    int unsigned writes = meta_writes(tag_line);
    cie_report::info($sformatf("round %0d: write line 0 and push its tag line out", round));
    void'(ctr_write_line(8'h01, {target, 6'd0}, ctr_pattern(target, round)));
    if (fetch_held)
      void'(ctr_write_line(8'h01, {target + 1, 6'd0}, ctr_pattern(target + 1, round)));
    env.wait_idle();
    if (hold_one) dram.hold_bresp[tag_line] = 1'b1;
    if (fetch_held) dram.hold_read[tag_line] = 1'b1;
    meta_pressure_background("tag-line eviction", 1, 1'b1);
    while (meta_writes(tag_line) == writes && meta_busy) env.wait_cycles(4);
    void'(ctr_read(8'h02, {target, 6'd0}));
    if (fetch_held) void'(ctr_read(8'h03, {target + 1, 6'd0}));
    env.wait_cycles(300);
    if (round == 1) void'(ctr_write_line(8'h01, {target, 6'd0}, ctr_pattern(target, 7)));
    env.wait_cycles(700);
    dram.hold_bresp.delete(tag_line);
    dram.hold_read.delete(tag_line);
    meta_pressure_wait();
    env.wait_idle();
    void'(ctr_read(8'h02, {target, 6'd0}));
    env.wait_idle();
  end
  cie_report::check(
      dram.stale_read_count == 0, $sformatf(
      "%0d memory reads passed an unacknowledged write to their line", dram.stale_read_count));
  ctr_read_back(base, 64);
  ctr_expect_log_empty("after the tag-line evictions");
  ctr_finish();

  // A tag-line write-back issued near the end still waits for its delayed B, which the
  // scoreboard requires before the test ends.
  for (int cycle = 0; cycle < 2000 && !dram.idle(); cycle++) env.wait_cycles(1);
  cie_report::check(dram.idle(), "memory accesses still open 2,000 cycles after the last response");
endtask

task tag_line_evict_refetch();
  meta_tag_traffic(1'b0, 1'b0);
endtask

task murphi_tag_retire_ack();
  meta_tag_traffic(1'b1, 1'b0);
endtask

task murphi_tag_fetch_order();
  meta_tag_traffic(1'b0, 1'b1);
endtask
