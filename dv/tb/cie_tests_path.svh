// Chains and walks on a two-level path

// Page whose L2 node M and L1 node N no earlier round touched
function longint unsigned path_fresh_page(int unsigned round);
  return conc_fresh_page(60 + round, 2);
endfunction

// Push a clean node of a page out of the cache with reads under other nodes of its level that
// share its set
task path_push_out(longint unsigned page, int unsigned level);
  longint unsigned saved[$] = meta_pool;
  longint unsigned nodes = META_WINDOW_PAGES >> (3 * level);
  longint unsigned node = page >> (3 * level);
  meta_pool.delete();
  for (int turn = 1; turn <= 16; turn++) begin
    meta_pool.push_back(
        (((node + 64'(turn) * CONC_SETS) % nodes) << (3 * level)) + 64'(4 + turn % 4));
  end
  cie_report::info($sformatf("reads under other level %0d nodes push the node out clean", level));
  meta_read_pool();
  meta_pool = saved;
endtask

// Write P0 and P1 (the first pages under N) and press until their blocks, N and M have been
// written back in that order, so that M is in DRAM and a later chain must fetch it
task path_written(longint unsigned page, output bit written);
  longint unsigned since;
  void'(meta_write(page, 0, 0));
  void'(meta_write(page + 1, 0, 0));
  env.wait_idle();
  since = now_cycle();
  meta_settle(page, 2, since, "write-back of the path to M", written);
endtask

// Leave N and M uncached, N pushed out last because the reads under other L2 nodes may bring
// lines into the set of N
task path_uncache(longint unsigned page);
  path_push_out(page, 1);
  path_push_out(page, 2);
  path_push_out(page, 1);
endtask

// A chain fetches both levels of its path at once. The fetch of N is held and the fetch of M
// fails, so the chain is discarded while N is still in flight. Dirty blocks under N then leave
// through new chains that need N, and N returns only after that. The engine must drop the old
// beats of N, the initialization must end, and the tree must work again.
task path_discard_in_flight();
  bit ready;
  bit written;
  bit [31:0] status;
  longint unsigned page = path_fresh_page(0);
  line_addr_t node = meta_line(1, page);
  line_addr_t upper = meta_line(2, page);
  int unsigned node_reads;
  int unsigned upper_reads;
  bit both = 1'b0;
  env.cycle_budget = 8_000_000;
  env.stall_limit  = 20_000;
  conc_bring_up(ready);
  if (!ready) return;
  conc_make_pool(page, 2);

  cie_report::info($sformatf("N %09h and M %09h of page %0h written back", node, upper, page));
  path_written(page, written);
  if (!written) return;
  for (int index = 0; index < 4; index++) void'(meta_write(page + 64'(index), 1, 1));
  env.wait_idle();
  path_uncache(page);

  cie_report::info("blocks of P0 to P3 pushed out, with N held and M failing once");
  dram.hold_read[node] = 1'b1;
  dram.read_error_once[upper] = AXI_RESP_SLVERR;
  node_reads = meta_reads(node);
  upper_reads = meta_reads(upper);
  ctr_key_open[0] = 1'b1;
  conc_block_pressure(page, 4, "pressure on the blocks under N", 2);
  while (meta_busy && meta_reads(upper) == upper_reads) env.wait_cycles(4);
  upper_reads = meta_reads(upper) - upper_reads;
  node_reads  = meta_reads(node) - node_reads;
  cie_report::info(
      $sformatf("M fetched %0d times and N %0d times under the pressure", upper_reads, node_reads));
  both = upper_reads > 0 && node_reads > 0;
  cie_report::check(upper_reads > 0, "M was never fetched under the pressure");
  if (upper_reads == 0) return;

  // more blocks under N leave while the old fetch of N is still held
  env.poll(REG_STATUS, STATUS_TREE_FAILED, STATUS_TREE_FAILED, "STATUS.tree_failed", 20_000,
           status);
  for (int index = 4; index < 8; index++) void'(meta_write(page + 64'(index), 1, 1, 8'hA8));
  env.wait_cycles(CONC_HOLD_CYCLES);
  cie_report::info("the held fetch of N returns after the discard");
  dram.hold_read.delete(node);
  meta_pressure_wait();
  env.wait_idle();
  meta_expect_fault(upper, FAULT_CHAIN_DISCARD, "chain discard on M");
  cie_report::check(both, "N was not fetched before M failed, so no fetch was in flight");
  if (both) cie_report::info("case reached: fetch of N in flight at the discard");

  cie_report::info("a new tree reads the pages as zero and writes them back through N and M");
  meta_reinit(ready);
  if (!ready) return;
  ctr_key_open.delete(0);
  for (int index = 0; index < 8; index++) void'(meta_read(page + 64'(index), 1, 8'hA9));
  env.wait_idle();
  for (int index = 0; index < 8; index++) void'(meta_write(page + 64'(index), 1, 2));
  env.wait_idle();
  meta_pressure("pressure after the reload");
  for (int index = 0; index < 8; index++) void'(meta_read(page + 64'(index), 1, 8'hAA));
  env.wait_idle();
  ctr_expect_log_empty("after the discard with N in flight");
  conc_finish();
endtask

// A walk of a never written page under written N and M fetches M, N and the block at once.
// The block's slot in N is zero, so the block is created as zeros whatever its fetch returns.
// A page under a never written sibling N' of N is walked the same way, and N' is created from
// its zero slot in M.
task murphi_path_zero_slot();
  bit ready;
  bit written;
  longint unsigned page = path_fresh_page(1);
  longint unsigned sibling = page + 64'd8;
  line_addr_t node = meta_line(1, page);
  line_addr_t upper = meta_line(2, page);
  int unsigned node_reads;
  int unsigned upper_reads;
  int unsigned below_reads;
  int unsigned reached = 0;
  env.cycle_budget = 8_000_000;
  env.stall_limit  = 20_000;
  conc_bring_up(ready);
  if (!ready) return;
  conc_make_pool(page, 2);

  cie_report::info($sformatf("N %09h and M %09h of page %0h written back", node, upper, page));
  path_written(page, written);
  if (!written) return;

  // the level under the zero slot is the block of P2, then N'
  for (int round = 0; round < 2; round++) begin
    longint unsigned target = (round == 0) ? page + 64'd2 : sibling;
    line_addr_t below = (round == 0) ? meta_line(0, target) : meta_line(1, target);
    path_uncache(page);
    node_reads  = meta_reads(node);
    upper_reads = meta_reads(upper);
    below_reads = meta_reads(below);
    cie_report::info($sformatf("round %0d: read never written page %0h", round, target));
    void'(meta_read(target, 0, 8'hB8));
    env.wait_idle();
    upper_reads = meta_reads(upper) - upper_reads;
    node_reads  = meta_reads(node) - node_reads;
    cie_report::info($sformatf(
                     "M fetched %0d times and N %0d times by the walk", upper_reads, node_reads));
    below_reads = meta_reads(below) - below_reads;
    cie_report::info($sformatf("line %09h fetched %0d times", below, below_reads));
    if (upper_reads > 0 && below_reads > 0) begin
      reached++;
      cie_report::info("case reached: a level under a zero slot fetched with the path");
    end
    void'(meta_write(target, 0, 3));
    env.wait_idle();
    void'(meta_read(target, 0, 8'hB9));
    void'(meta_read(target, 1, 8'hBA));
    env.wait_idle();
  end

  cie_report::check(reached > 0, "no walk fetched a level under a zero slot with M");

  cie_report::info("read the pages back through the written-back path");
  meta_pressure("pressure before the read-back");
  for (int index = 0; index < 3; index++) void'(meta_read(page + 64'(index), 0, 8'hBB));
  void'(meta_read(sibling, 0, 8'hBC));
  env.wait_idle();
  ctr_expect_log_empty("after the zero-slot walks");
  conc_finish();
endtask

// Counterexamples of the two-level configurations. The ports cannot order a chain's steps, so
// both discard cases run the scenario that contains them.
task murphi_path_discard_fetch();
  path_discard_in_flight();
endtask

task murphi_path_stale_join();
  path_discard_in_flight();
endtask
