// Metadata concurrency tests

localparam int unsigned CONC_ROUNDS = 3;
localparam int unsigned CONC_HOLD_CYCLES = 2_000;
localparam int unsigned CONC_ACTIVATION_CYCLES = 4_000;
localparam bit [31:0] CONC_IRQ_KEY_DONE = 32'h08;
localparam int unsigned CONC_POOL_PAGES = MDC_LINES;
localparam int unsigned CONC_IN_FLIGHT = 4;
localparam int unsigned CONC_NODE_ROUNDS = 4;
localparam int unsigned CONC_SETS = MDC_LINES / 4;
localparam longint unsigned CONC_L1_NODES = META_WINDOW_PAGES >> 3;

// Longest quiet spell of the memory port while a chain is still under way: every key that can
// wait derived once, with the XTS pairs at four blocks
localparam int unsigned CONC_KEY_QUEUE =
    (PKC_ENTRIES < TRACKERS + WALK_SLOTS * (TREE_LEVELS + 1) + EVB_ENTRIES) ?
    PKC_ENTRIES : TRACKERS + WALK_SLOTS * (TREE_LEVELS + 1) + EVB_ENTRIES;
localparam int unsigned CONC_PAIR_JOBS = (KEY_IDS < TRACKERS) ? KEY_IDS : TRACKERS;
localparam int unsigned CONC_QUIET_CYCLES = CONC_KEY_QUEUE * (510 + 64) + CONC_PAIR_JOBS * (958 - 510);

// Cases that the directed tests reached, one bit each, covered by dv/coverage/cie_cover_meta.sv
typedef enum int unsigned {
  CONC_CASE_PRISTINE_NODE,
  CONC_CASE_TAG_WINDOW,
  CONC_CASE_FETCH_ERROR,
  CONC_CASE_FOUR_CHAINS,
  CONC_CASE_INIT_HELD_WRITE
} conc_case_e;
static bit [4:0] conc_reached;

typedef enum int unsigned {
  CONC_PLAIN,
  CONC_TREE_CMD,
  CONC_ZEROIZE,
  CONC_FETCH_ERROR
} conc_event_e;

// Pressure over as many scattered pages as the metadata cache has lines, with few writes in
// flight. Every block and node that a chain seals needs its own tag-key derivation, and a larger
// pool or a deep queue of writes leaves requests waiting behind hundreds of them.
task conc_bring_up(output bit ready);
  meta_bring_up(ready);
  meta_in_flight = CONC_IN_FLIGHT;
endtask

// The pool of a directed test: pages whose counter blocks share the cache set of the page's
// block, pages whose L1 nodes share the set of its L1 node N, then scattered pages. The low bits
// of a block's page and of a node's line in the tree area select the set, and none of these pages
// lies under N or under the page's node at the level to avoid.
function void conc_make_pool(longint unsigned page, int unsigned avoid_level);
  longint unsigned node = page >> 3;
  int unsigned directed = CONC_POOL_PAGES / 4;
  meta_make_pool(CONC_POOL_PAGES - 2 * directed, avoid_level, page);
  for (int step = 1; step <= int'(directed); step++) begin
    meta_pool.push_back((page + 64'(step) * CONC_SETS * 64) % META_WINDOW_PAGES);
    meta_pool.push_back(
        (((node + 64'(step) * CONC_SETS) % CONC_L1_NODES) << 3) + 64'(4 + step % 4));
  end
endfunction

// Chains and walks under way at the last response may still fetch and write back metadata, so
// a test ends only once the memory port has had nothing outstanding for the quiet spell.
task conc_finish();
  int unsigned quiet = 0;
  longint unsigned start;
  env.wait_idle();
  start = now_cycle();
  cie_report::info($sformatf("waiting for %0d quiet cycles at the memory port", CONC_QUIET_CYCLES));
  while (quiet < CONC_QUIET_CYCLES) begin
    env.wait_cycles(1);
    if (dram.reads.size() + dram.aws.size() + dram.wbeats.size() + dram.bresps.size() == 0) quiet++;
    else quiet = 0;
  end
  cie_report::info($sformatf(
                   "memory port quiet from %0d cycles after the last response",
                   now_cycle() - start - CONC_QUIET_CYCLES
                   ));
  ctr_finish();
endtask

function void conc_mark(conc_case_e reached_case);
  conc_reached[reached_case] = 1'b1;
  cie_report::info($sformatf("case reached: %s", reached_case.name()));
endfunction

// Push the L1 node N of a page out of the cache while it is clean and the dirty blocks under it
// stay. Reads under other L1 nodes of N's set fill that set with clean nodes, and their blocks
// are clean as well, so the victim choice takes them before the dirty blocks in their own sets.
task conc_push_out_node(longint unsigned page);
  longint unsigned saved[$] = meta_pool;
  longint unsigned node = page >> 3;
  meta_pool.delete();
  for (int turn = 1; turn <= 16; turn++) begin
    meta_pool.push_back(
        (((node + 64'(turn) * CONC_SETS) % CONC_L1_NODES) << 3) + 64'(4 + turn % 4));
  end
  cie_report::info("reads under the other L1 nodes of N's set push N out clean");
  meta_read_pool();
  meta_pool = saved;
endtask

// Writes in the background to pages whose counter blocks share the sets of the first blocks
// under the page's L1 node, eight pages for each set, so that those blocks leave through chains
task conc_block_pressure(longint unsigned page, int unsigned blocks, string step,
                         int unsigned rounds);
  meta_pool.delete();
  for (int turn = 1; turn <= 8; turn++) begin
    for (int index = 0; index < int'(blocks); index++) begin
      meta_pool.push_back((page + 64'(index) + 64'(turn) * CONC_SETS * 64) % META_WINDOW_PAGES);
    end
  end
  meta_pressure_background(step, rounds);
endtask

// Pages of a subtree that no earlier round touched, one per round
function longint unsigned conc_fresh_page(int unsigned round, int unsigned level);
  longint unsigned page = splitmix64(64'hC0C0_0000 + 64'(round)) % META_WINDOW_PAGES;
  return (page >> (3 * level)) << (3 * level);
endfunction

// Read back every line that the test wrote on a page
task conc_read_page(longint unsigned page, int unsigned lines, bit [AXI_ID_W-1:0] id);
  for (int line = 0; line < int'(lines); line++) void'(meta_read(page, line, id));
  env.wait_idle();
endtask

// Walk and chain on one pristine node

// The block of page A is dirty under an L1 node N that holds no other written page, and its
// L2 parent is pristine as well. Pressure pushes A's block out, and N may have left the cache
// clean by then, so its chain creates N on chip. The untouched sibling pages are walked through
// N one at a time while the pressure runs, the last ones right after the block reaches memory,
// so that some walk creates N close to the chain.
task meta_walk_chain_pristine_node();
  bit ready;
  int unsigned early = 0;
  env.cycle_budget = 8_000_000;
  env.stall_limit  = 20_000;
  conc_bring_up(ready);
  if (!ready) return;
  for (int round = 0; round < int'(CONC_ROUNDS); round++) begin
    longint unsigned page = conc_fresh_page(round, 2);
    line_addr_t block = meta_line(0, page);
    int unsigned writes_before;
    int unsigned sibling = 1;
    conc_make_pool(page, 2);

    cie_report::info($sformatf("round %0d: page %0h dirty under a pristine node", round, page));
    void'(meta_write(page, 0, round));
    env.wait_idle();
    writes_before = meta_writes(block);
    conc_push_out_node(page);
    conc_block_pressure(page, 1, "pressure on the block of page A", 3);

    // one sibling walk every few hundred cycles per pool page, until the block reaches memory
    while (meta_busy && sibling < 8) begin
      if (meta_writes(block) == writes_before) early++;
      void'(meta_read(page + 64'(sibling), 2, 8'h61));
      void'(meta_write(page + 64'(sibling), 3, round, 8'h62));
      sibling++;
      for (
          int wait_cycles = 0;
          wait_cycles < int'(CONC_POOL_PAGES) * 300 && meta_busy && meta_writes(
              block
          ) == writes_before;
          wait_cycles += 16
      ) begin
        env.wait_cycles(16);
      end
    end
    meta_pressure_wait();
    env.wait_idle();
    cie_report::check(meta_writes(block) > writes_before, $sformatf(
                      "round %0d: block %09h never written back under pressure", round, block));
    if (meta_writes(block) > writes_before && sibling > 1) conc_mark(CONC_CASE_PRISTINE_NODE);

    cie_report::info("read the pages back through their written-back metadata");
    meta_pressure("pressure before the read-back");
    conc_read_page(page, 1, 8'h63);
    for (int index = 1; index < int'(sibling); index++) begin
      void'(meta_read(page + 64'(index), 2, 8'h64));
      void'(meta_read(page + 64'(index), 3, 8'h65));
    end
    env.wait_idle();
    if (cie_report::errors > 0) return;
  end
  cie_report::info($sformatf("%0d sibling walks started before the block of A reached memory", early
                   ));
  ctr_expect_log_empty("after the pristine node rounds");
  conc_finish();
endtask

// Counter-mode write in a block's tag window

// Write a page's L1 node N back once, so that a later chain of the page's block must fetch N.
// Writes to the set of P0's block make N dirty through that block's chain, and writes to pages
// whose counter blocks share N's set then leave no clean way there, so N goes out next. Rounds of
// the whole pool follow only if N is still not written.
task conc_node_written(longint unsigned page, output bit written);
  line_addr_t node = meta_line(1, page);
  longint unsigned saved[$] = meta_pool;
  int unsigned writes_before;
  int unsigned rounds = 0;
  void'(meta_write(page, 0, 0));
  void'(meta_write(page + 1, 0, 0));
  env.wait_idle();
  writes_before = meta_writes(node);

  // push out P0's block, then fill N's set with dirty blocks
  for (
      int round = 0; round < int'(CONC_NODE_ROUNDS) && meta_writes(node) == writes_before; round++
  ) begin
    meta_pool.delete();
    for (int turn = 1; turn <= 8; turn++) begin
      meta_pool.push_back((page + 64'(turn + 8 * round) * CONC_SETS * 64) % META_WINDOW_PAGES);
    end
    for (int turn = 1; meta_pool.size() < 16; turn++) begin
      longint unsigned other = ((page >> 3) + 64'(turn + 8 * round) * CONC_SETS * 64) %
          META_WINDOW_PAGES;
      if (!meta_under(1, other, page)) meta_pool.push_back(other);
    end
    meta_pressure("write-back of N through the sets of P0 and N");
    rounds++;
  end
  meta_pool = saved;

  // fall back to the whole pool
  for (
      int round = 0; round < META_SETTLE_ROUNDS && meta_writes(node) == writes_before; round++
  ) begin
    meta_pressure("write-back of N");
    rounds++;
  end
  written = meta_writes(node) > writes_before;
  if (written) begin
    cie_report::info($sformatf(
                     "N (line %09h) written back after %0d rounds of pressure", node, rounds));
  end
  cie_report::check(written, $sformatf(
                    "N (line %09h) never written back after %0d directed and %0d pool rounds",
                    node,
                    CONC_NODE_ROUNDS,
                    META_SETTLE_ROUNDS
                    ));
endtask

// The block of page P0 is sealed and tagged while its chain waits for its parent N, whose fetch
// is held in the DRAM model. Writes to P0 arrive inside that window, and the block must carry
// their minors when it is fetched again, or the lines read back fail their tags.
task meta_write_in_tag_window();
  bit ready;
  bit written;
  int unsigned reached = 0;
  env.cycle_budget = 8_000_000;
  env.stall_limit  = 20_000;
  conc_bring_up(ready);
  if (!ready) return;
  for (int round = 0; round < int'(CONC_ROUNDS); round++) begin
    longint unsigned page = conc_fresh_page(round + 8, 1);
    line_addr_t node = meta_line(1, page);
    int unsigned reads_before;
    conc_make_pool(page, 1);
    cie_report::info($sformatf("round %0d: N of page %0h written back once", round, page));
    conc_node_written(page, written);
    if (!written) return;

    cie_report::info("P0 dirty, then pushed out while the fetch of N is held");
    for (int line = 0; line < 8; line++) void'(meta_write(page, line, round * 64 + 1));
    env.wait_idle();
    conc_push_out_node(page);
    dram.hold_read[node] = 1'b1;
    reads_before = meta_reads(node);
    conc_block_pressure(page, 1, "pressure on the block of P0", 2);
    while (meta_busy && meta_reads(node) == reads_before) env.wait_cycles(4);
    if (meta_reads(node) > reads_before) begin
      reached++;
      conc_mark(CONC_CASE_TAG_WINDOW);
      cie_report::info("the chain fetches N, writes to P0 inside its window");
      for (int count = 0; count < 16; count++) begin
        void'(meta_write(page, count % 8, round * 64 + 2 + count, 8'h71));
        env.wait_cycles($urandom_range(60, 4));
      end
      env.wait_cycles(CONC_HOLD_CYCLES);
    end
    dram.hold_read.delete(node);
    meta_pressure_wait();
    env.wait_idle();

    cie_report::info("fetch the block again and read the page");
    meta_pressure("pressure before the read-back");
    conc_read_page(page, 8, 8'h73);
    if (cie_report::errors > 0) return;
  end
  cie_report::check(reached > 0, "no chain of a written block fetched its parent while writes ran");
  ctr_expect_log_empty("after the tag window rounds");
  conc_finish();
endtask

// Chain whose parent fetch fails, with waiters

// P0's chain fetches its parent N, which returns SLVERR once and is held meanwhile. Requests on
// the untouched sibling pages need N and wait. Once the fetch returns, the tree fails with one
// type 7 entry, every waiter gets SLVERR, and later walks bring no older image back: every
// counter-mode request is refused until the tree is initialized again.
task meta_chain_fetch_error_waiters();
  bit ready;
  bit [31:0] status;
  longint unsigned page = conc_fresh_page(20, 1);
  line_addr_t node = meta_line(1, page);
  int unsigned reads_before;
  int unsigned accesses_before;
  bit written;
  bit fetched = 1'b0;
  env.cycle_budget = 8_000_000;
  env.stall_limit  = 20_000;
  conc_bring_up(ready);
  if (!ready) return;
  conc_make_pool(page, 1);

  cie_report::info("P0 and P1 written back through N");
  conc_node_written(page, written);
  if (!written) return;

  // P0's block must leave the cache after N, so that its chain fetches N. The ports cannot
  // choose the order, so each attempt dirties P0 again under a new round of pressure.
  for (int attempt = 0; attempt < 4 && !fetched; attempt++) begin
    cie_report::info(
        $sformatf("attempt %0d: P0 dirty, then pushed out with N held and failing once", attempt));
    void'(meta_write(page, 0, 1 + attempt));
    env.wait_idle();
    conc_push_out_node(page);
    dram.read_error_once[node] = AXI_RESP_SLVERR;
    dram.hold_read[node] = 1'b1;
    reads_before = meta_reads(node);
    ctr_key_open[0] = 1'b1;
    conc_block_pressure(page, 1, "eviction of P0", 2);
    while (meta_busy && meta_reads(node) == reads_before) env.wait_cycles(4);
    fetched = meta_reads(node) > reads_before;
    if (!fetched) begin
      dram.read_error_once.delete(node);
      dram.hold_read.delete(node);
      ctr_key_open.delete(0);
    end
  end
  cie_report::check(fetched, "N was never fetched by a chain, the chain discard was not exercised");
  if (!fetched) return;

  cie_report::info("requests on the sibling pages wait for N");
  for (int index = 2; index < 8; index++) begin
    ctr_line_fails[meta_data_line(page+64'(index), 0)] = 1'b1;
    void'(meta_read(page + 64'(index), 0, 8'h80 + AXI_ID_W'(index)));
    void'(meta_write(page + 64'(index), 0, 1, 8'h88 + AXI_ID_W'(index)));
  end
  env.wait_cycles(CONC_HOLD_CYCLES);
  dram.hold_read.delete(node);
  env.poll(REG_STATUS, STATUS_TREE_FAILED, STATUS_TREE_FAILED, "STATUS.tree_failed", 20_000,
           status);
  meta_pressure_wait();
  env.wait_idle();
  for (int index = 2; index < 8; index++) begin
    cie_report::check(ctr_rresp_seen.exists(int'(8'h80) + index
                      ) && ctr_rresp_seen[int'(8'h80)+index] == AXI_RESP_SLVERR, $sformatf(
                      "read of page %0h waiting on N not answered SLVERR", page + 64'(index)));
    cie_report::check(ctr_bresp_seen.exists(int'(8'h88) + index
                      ) && ctr_bresp_seen[int'(8'h88)+index] == AXI_RESP_SLVERR, $sformatf(
                      "write of page %0h waiting on N not answered SLVERR", page + 64'(index)));
  end
  meta_expect_fault(node, FAULT_CHAIN_DISCARD, "chain discard");
  ctr_expect_log_empty("after the chain discard");
  if (cie_report::errors == 0) conc_mark(CONC_CASE_FETCH_ERROR);

  cie_report::info("walks after the failure are refused without memory access");
  ctr_key_open.delete(0);
  ctr_key_refused[0] = 1'b1;
  accesses_before = dram.accesses(meta_data_line(page, 0));
  void'(meta_read(page, 0, 8'h91));
  void'(meta_write(page, 0, 2, 8'h92));
  void'(meta_read(page + 1, 0, 8'h93));
  foreach (meta_pool[index]) begin
    if (index >= 16) break;
    void'(meta_read(meta_pool[index], 0, 8'hA0 + AXI_ID_W'(index)));
  end
  env.wait_idle();
  cie_report::check(dram.accesses(meta_data_line(page, 0)) == accesses_before,
                    "line of P0 reached memory with the tree failed");
  env.reg_expect(REG_STATUS, STATUS_TREE_FAILED, STATUS_TREE_FAILED);
  ctr_expect_log_empty("with the tree failed");

  cie_report::info("a new tree reads the pages as zero");
  meta_reinit(ready);
  if (!ready) return;
  ctr_key_refused.delete(0);
  env.reg_expect(REG_STATUS, 32'd0, STATUS_TREE_FAILED);
  ctr_line_fails.delete();
  for (int index = 0; index < 8; index++) void'(meta_read(page + 64'(index), 0, 8'hB0));
  env.wait_idle();
  void'(meta_write(page, 0, 3, 8'hB1));
  void'(meta_read(page, 0, 8'hB2));
  env.wait_idle();
  conc_finish();
endtask

// Tree initialization or tree-slot zeroize with walks and chains in flight

// A round of scattered writes keeps walks and chains busy when the tree is initialized, by
// TREE_CMD or by a zeroize of the tree key slot. Requests in flight may complete or fail and new
// ones are refused. After the reload the window reads as zero and a new round of pressure runs
// under the new epoch, while the nonce set keeps every earlier pair.
task meta_init_during_chains(bit zeroize);
  bit ready;
  env.cycle_budget = 8_000_000;
  env.stall_limit  = 20_000;
  conc_bring_up(ready);
  if (!ready) return;
  meta_make_pool(CONC_POOL_PAGES);
  meta_pressure("dirty metadata before the first initialization");
  for (int round = 0; round < 2; round++) begin
    int unsigned delay = $urandom_range(2_000, 200);
    cie_report::info($sformatf(
                     "round %0d: %s %0d cycles into a round of pressure",
                     round,
                     zeroize ? "tree slot zeroize" : "TREE_CMD",
                     delay
                     ));
    ctr_key_open[0] = 1'b1;
    meta_pressure_background("pressure across the initialization");
    env.wait_cycles(delay);
    meta_drop_in_flight();
    if (zeroize) env.reg_write(REG_KEY_CMD, key_command(KEY_OP_ZEROIZE, KEY_IDS));
    else env.reg_write(REG_TREE_CMD, 32'h1);
    meta_drop_in_flight();
    env.wait_cycles(1);
    ctr_key_refused[0] = 1'b1;
    meta_pressure_wait();
    env.wait_idle();

    meta_reload(ready);
    if (!ready) return;
    ctr_key_refused.delete(0);
    ctr_key_open.delete(0);
    cie_report::info("the pool reads as zero, then a round of pressure under the new epoch");
    meta_read_pool();
    meta_pressure("pressure after the reload");
    meta_read_pool();
    if (cie_report::errors > 0) return;
  end
  ctr_expect_log_empty("after the initializations");
  ctr_finish();
endtask

task meta_tree_init_during_chains();
  meta_init_during_chains(1'b0);
endtask

task meta_tree_zeroize_during_chains();
  meta_init_during_chains(1'b1);
endtask

// Four chains under one uncached node

// N, the L1 node of P0 to P7, has been written back once. The blocks of P0 to P3 are made dirty
// and N is pushed out clean, then writes to the sets of the four blocks push them out, and the
// first fetch of N is held, so that the other chains meet its entry and the reads of the never
// written P4 to P7 wait on it. The pool pages of those writes lie under other L1 nodes of N's
// set, whose chains leave that set full of dirty nodes. The event lands while the fetch is held:
// a TREE_CMD or a tree-slot zeroize, whose initialization must also wait for the B of a block
// write-back held across it, or a memory error on that fetch of N.
task conc_four_chains(conc_event_e event_kind, int unsigned round);
  bit ready;
  bit written;
  bit fetched;
  bit [31:0] status;
  longint unsigned page = conc_fresh_page(40 + 4 * round + int'(event_kind), 1);
  line_addr_t node = meta_line(1, page);
  line_addr_t held_block = meta_line(0, page + 1);
  int unsigned block_writes[4];
  int unsigned held_writes;
  int unsigned reads_before;
  int unsigned chains = 0;
  bit held_write_seen = 1'b0;
  conc_make_pool(page, 1);

  cie_report::info($sformatf("N of page %0h written back once, then P0 to P3 dirty", page));
  conc_node_written(page, written);
  if (!written) return;
  for (int index = 0; index < 4; index++) void'(meta_write(page + 64'(index), 1, round + 1));
  env.wait_idle();
  foreach (block_writes[index]) block_writes[index] = meta_writes(meta_line(0, page + 64'(index)));
  conc_push_out_node(page);

  // arm the fetch of N, and the B of P1's block across an initialization
  cie_report::info("pressure on the sets of N and of the blocks, with the fetch of N held");
  dram.hold_read[node] = 1'b1;
  if (event_kind == CONC_FETCH_ERROR) dram.read_error_once[node] = AXI_RESP_SLVERR;
  if (event_kind == CONC_TREE_CMD || event_kind == CONC_ZEROIZE) dram.hold_bresp[held_block] = 1'b1;
  held_writes  = meta_writes(held_block);
  reads_before = meta_reads(node);
  if (event_kind != CONC_PLAIN) ctr_key_open[0] = 1'b1;
  conc_block_pressure(page, 4, "pressure on the blocks under N", 2);
  while (meta_busy && meta_reads(node) == reads_before) env.wait_cycles(4);
  fetched = meta_reads(node) > reads_before;
  cie_report::check(fetched, "N was never fetched again under the pressure");

  // walks that need N, and writes behind the sealed blocks
  if (fetched) begin
    for (int index = 4; index < 8; index++)
    void'(meta_read(page + 64'(index), 0, 8'hC0 + AXI_ID_W'(index)));
    for (int index = 0; index < 4; index++)
    void'(meta_write(page + 64'(index), 2, round + 2, 8'hC8 + AXI_ID_W'(index)));
    env.wait_cycles(CONC_HOLD_CYCLES / 2);
  end

  // the event, with the fetch of N still held
  if (event_kind == CONC_TREE_CMD || event_kind == CONC_ZEROIZE) begin
    held_write_seen = meta_writes(held_block) > held_writes;
    if (!held_write_seen) begin
      dram.hold_bresp.delete(held_block);
      conc_hold_meta_bresp(held_block, held_write_seen);
    end
    meta_drop_in_flight();
    if (event_kind == CONC_ZEROIZE)
      env.reg_write(REG_KEY_CMD, key_command(KEY_OP_ZEROIZE, KEY_IDS));
    else env.reg_write(REG_TREE_CMD, 32'h1);
    meta_drop_in_flight();
    env.wait_cycles(1);
    ctr_key_refused[0] = 1'b1;
  end
  env.wait_cycles(CONC_HOLD_CYCLES / 2);
  dram.hold_read.delete(node);

  // an initialization waits for the held B of a write-back sent before it
  if (held_write_seen) begin
    env.wait_cycles(CONC_HOLD_CYCLES);
    env.reg_read(REG_STATUS, status);
    cie_report::check(
        (status & STATUS_TREE_READY) == 0, $sformatf(
        "STATUS %08h: tree ready while the B of block %09h is still held", status, held_block));
    if ((status & STATUS_TREE_READY) == 0) conc_mark(CONC_CASE_INIT_HELD_WRITE);
  end
  dram.hold_bresp.delete(held_block);
  meta_pressure_wait();
  env.wait_idle();

  // how many of P0 to P7 left through a chain while N was held or after
  foreach (block_writes[index]) begin
    chains += meta_writes(meta_line(0, page + 64'(index))) > block_writes[index];
  end
  cie_report::info($sformatf("%0d of the blocks of P0 to P3 written back through chains", chains));
  if (fetched && chains == 4) conc_mark(CONC_CASE_FOUR_CHAINS);

  case (event_kind)
    CONC_TREE_CMD, CONC_ZEROIZE: begin
      meta_reload(ready);
      if (!ready) return;
      ctr_key_refused.delete(0);
      ctr_key_open.delete(0);
      cie_report::info("P0 to P7 read as zero, then are written and read under the new epoch");
      conc_read_page(page, 1, 8'hD0);
      for (int index = 0; index < 8; index++) void'(meta_read(page + 64'(index), 1, 8'hD1));
      for (int index = 0; index < 8; index++) void'(meta_write(page + 64'(index), 1, round + 5));
      env.wait_idle();
      meta_pressure("pressure after the reload");
      for (int index = 0; index < 8; index++) void'(meta_read(page + 64'(index), 1, 8'hD2));
      env.wait_idle();
    end
    CONC_FETCH_ERROR: begin
      env.reg_read(REG_STATUS, status);
      cie_report::info($sformatf("STATUS %08h after the failed fetch of N", status));
      if ((status & STATUS_TREE_FAILED) != 0) begin
        meta_expect_fault(node, FAULT_CHAIN_DISCARD, "chain discard with waiters");
        conc_mark(CONC_CASE_FETCH_ERROR);
      end else begin
        meta_expect_fault(node, FAULT_META_FETCH, "failed walk fetch of N");
      end
      meta_reinit(ready);
      if (!ready) return;
      ctr_key_open.delete(0);
      cie_report::info("a new tree reads P0 to P7 as zero");
      for (int index = 0; index < 8; index++) void'(meta_read(page + 64'(index), 0, 8'hD3));
      env.wait_idle();
    end
    default: begin
      cie_report::info("read P0 to P7 back through N");
      meta_pressure("pressure before the read-back");
      for (int index = 0; index < 8; index++) begin
        void'(meta_read(page + 64'(index), 0, 8'hD4));
        void'(meta_read(page + 64'(index), 1, 8'hD5));
      end
      for (int index = 0; index < 4; index++) void'(meta_read(page + 64'(index), 2, 8'hD6));
      env.wait_idle();
    end
  endcase
endtask

// The blocks under N wait for the held fetch of N, so P1's block rarely reaches memory before
// the event. Hold the B of the next counter block or node write-back instead, which must keep
// the initialization from ending just as well.
task conc_hold_meta_bresp(output line_addr_t line, output bit held);
  held = 1'b0;
  for (int cycle = 0; cycle < 4 * int'(CONC_HOLD_CYCLES) && !held; cycle++) begin
    foreach (dram.bresps[index]) begin
      if (cie_reg_model::in_area(
              CTR_AREA | 1, CTR_AREA_LOG2, dram.bresps[index].line
          ) || cie_reg_model::in_area(
              TREE_AREA | 1, TREE_AREA_LOG2, dram.bresps[index].line
          )) begin
        line = dram.bresps[index].line;
        dram.hold_bresp[line] = 1'b1;
        held = 1'b1;
        cie_report::info($sformatf("B of the write-back of line %09h held", line));
        break;
      end
    end
    if (!held) env.wait_cycles(1);
  end
endtask

task conc_four_chain_rounds(conc_event_e event_kind, int unsigned rounds);
  bit ready;
  env.cycle_budget = 8_000_000;
  conc_bring_up(ready);
  if (!ready) return;
  for (int round = 0; round < int'(rounds); round++) begin
    conc_four_chains(event_kind, round);
    if (cie_report::errors > 0) return;
  end
  ctr_expect_log_empty("after the four-chain rounds");
  conc_finish();
endtask

task meta_four_chains_tree_init();
  conc_four_chain_rounds(CONC_TREE_CMD, 1);
endtask

task meta_four_chains_tree_zeroize();
  conc_four_chain_rounds(CONC_ZEROIZE, 1);
endtask

task meta_four_chains_fetch_error();
  conc_four_chain_rounds(CONC_FETCH_ERROR, 1);
endtask

task meta_four_chains_dirty_set();
  conc_four_chain_rounds(CONC_PLAIN, 2);
endtask

// Counterexamples of the chain slot model. The ports cannot order the chains' steps, so each
// case runs the scenario that contains it, with the fetch of N or a B held where the case needs
// a wait.
task murphi_chain_sibling_wait();
  conc_four_chain_rounds(CONC_PLAIN, 1);
endtask

task murphi_walk_chain_entry();
  conc_four_chain_rounds(CONC_PLAIN, 1);
endtask

task murphi_install_dirty_set();
  conc_four_chain_rounds(CONC_PLAIN, 2);
endtask

task murphi_chain_path_reserve();
  conc_four_chain_rounds(CONC_PLAIN, 2);
endtask

task murphi_chain_entry_reuse();
  conc_four_chain_rounds(CONC_PLAIN, 2);
endtask

task murphi_chain_tag_window();
  meta_write_in_tag_window();
endtask

task murphi_discard_waiters();
  conc_four_chain_rounds(CONC_FETCH_ERROR, 1);
endtask

task murphi_init_old_writeback();
  conc_four_chain_rounds(CONC_TREE_CMD, 1);
endtask

// LOAD into the tree key slot while it holds a key

// The LOAD is refused with PSLVERR and starts nothing: no activation, no zeroize and no tree
// initialization. Metadata written back before the refusal is fetched and verified under the old
// tree key afterwards, and new write-backs are tagged under it.
// Refuse a LOAD into the tree key slot and check that nothing started
task conc_refused_tree_load(string step);
  bit [31:0] key_status;
  bit [31:0] ctr_valid;
  bit [31:0] status;
  cie_report::info($sformatf("LOAD into the tree key slot %s", step));
  env.reg_write(REG_IRQ_STATUS, CONC_IRQ_KEY_DONE);
  env.reg_read(REG_KEY_STATUS, key_status);
  env.reg_read(REG_KEY_CTR_VALID_LO, ctr_valid);
  cie_report::check(key_status[0], $sformatf(
                    "KEY_STATUS %08h: tree key not valid before the LOAD", key_status));
  env.load_key(KEY_IDS, cie_env::random_key(), 1'b0, 1'b1);
  env.reg_read(REG_STATUS, status);
  cie_report::check(
      (status & (STATUS_KEY_BUSY | STATUS_TREE_INIT_BUSY | STATUS_TREE_READY)) == STATUS_TREE_READY,
      $sformatf("STATUS %08h right after the refused LOAD, expected tree_ready alone", status));
  env.wait_cycles(CONC_ACTIVATION_CYCLES);
  env.reg_expect(REG_STATUS, STATUS_TREE_READY,
                 STATUS_KEY_BUSY | STATUS_TREE_INIT_BUSY | STATUS_TREE_READY | STATUS_TREE_FAILED);
  env.reg_expect(REG_KEY_STATUS, key_status);
  env.reg_expect(REG_KEY_CTR_VALID_LO, ctr_valid);
  env.reg_expect(REG_IRQ_STATUS, 32'd0, CONC_IRQ_KEY_DONE);
endtask

// A first LOAD is tried on the fresh tree. Metadata is then written back under the tree key, a
// second LOAD is tried, and the metadata is fetched and verified again and written back once
// more under the same key.
task tree_key_load_refused();
  bit ready;
  env.cycle_budget = 8_000_000;
  env.stall_limit  = 20_000;
  conc_bring_up(ready);
  if (!ready) return;
  meta_make_pool(CONC_POOL_PAGES);
  ctr_fill(ctr_region_base(0), 64);
  conc_refused_tree_load("on a fresh tree");
  if (cie_report::errors > 0) return;
  meta_pressure("metadata written back under the tree key");
  conc_refused_tree_load("with metadata in DRAM");
  if (cie_report::errors > 0) return;

  cie_report::info("the written-back metadata still verifies under the old tree key");
  ctr_read_back(ctr_region_base(0), 64);
  meta_read_pool();
  meta_pressure("write-back after the refused LOAD");
  meta_read_pool();
  ctr_expect_log_empty("after the refused LOAD");
  ctr_finish();
endtask
