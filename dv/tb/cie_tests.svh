// Top-level tests

class cie_tests;

  cie_env env;
  cie_llc_master llc;
  cie_dram_model dram;

  localparam addr_t TEST_BASE = 40'h00_4000_0000;
  localparam int unsigned PAGE_BYTES = 1 << PAGE_OFFSET_W;

  // metadata areas, each aligned to its own size in both builds
  localparam addr_t CTR_AREA = 40'h80_0000_0000;
  localparam addr_t TAG_AREA = 40'hA0_0000_0000;
  localparam addr_t TREE_AREA = 40'hC0_0000_0000;
  localparam addr_t PROT_WINDOW = 40'h10_0000_0000;

  // XTS master keys by slot, kept so that they can be loaded again
  key_t masters[KEY_IDS];

  int unsigned bad_wrap_lengths[5] = '{3, 5, 6, 12, 32};

  function new(cie_env env);
    this.env = env;
    llc = env.llc;
    dram = env.dram;
  endfunction

  task run(string name);
    cie_report::info($sformatf("test %s on the %s build", name, BUILD_NAME));
    env.reset();
    case (name)
      "bypass_smoke": bypass_smoke();
      "reg_access": reg_access();
      "bypass_incr": bypass_incr();
      "bypass_wrap": bypass_wrap();
      "bypass_narrow": bypass_narrow();
      "bypass_exclusive": bypass_exclusive();
      "burst_errors": burst_errors();
      "mem_errors": mem_errors();
      "metadata_area": metadata_area();
      "keyless_lines": keyless_lines();
      "random_traffic": random_traffic();
      "same_line_races": same_line_races();
      "id_order": id_order();
      "reset_mid_traffic": reset_mid_traffic();
      "first_cycle_access": first_cycle_access();
      "random_init": random_init();
      "dram_hooks": dram_hooks();
      "tb_self_check": tb_self_check();
      "perf_latency": perf_latency();
      "perf_bandwidth": perf_bandwidth();
      "key_load": key_load();
      "xts_smoke": xts_smoke();
      "xts_traffic": xts_traffic();
      "xts_fast_memory": xts_fast_memory();
      "xts_zeroize_under_load": xts_zeroize_under_load();
      "xts_reset": xts_reset();
      "health_alarm": health_alarm();
      "perf_xts_bandwidth": perf_xts_bandwidth();
      "perf_xts_latency": perf_xts_latency();
      "region_lookup": region_lookup();
      "key_cmd_refusals": key_cmd_refusals();
      "tree_slot_zeroize_starts_init": tree_slot_zeroize_starts_init();
      "mixed_return_paths": mixed_return_paths();
      "xts_zeroize_during_activation": xts_zeroize_during_activation();
      "xts_zeroize_during_derivation": xts_zeroize_during_derivation();
      "fault_log_mem_errors": fault_log_mem_errors();
      "fault_log_overflow": fault_log_overflow();
      "traffic_counters": traffic_counters();
      "ctr_tree_refusal_counts": ctr_tree_refusal_counts();
      "tree_init_control": tree_init_control();
      "key_wait_xts_alarm": key_wait_xts_alarm();
      "ctr_smoke": ctr_smoke();
      "ctr_streaming": ctr_streaming();
      "ctr_random_mixed": ctr_random_mixed();
      "ctr_partial_writes": ctr_partial_writes();
      "ctr_narrow_wrap": ctr_narrow_wrap();
      "ctr_zero_counter_lines": ctr_zero_counter_lines();
      "ctr_same_line_rewrite": ctr_same_line_rewrite();
      "ctr_attack_data_flip": ctr_attack_data_flip();
      "ctr_attack_tag_flip": ctr_attack_tag_flip();
      "ctr_attack_splice": ctr_attack_splice();
      "ctr_attack_replay": ctr_attack_replay();
      "ctr_lockdown": ctr_lockdown();
      "ctr_key_wait_alarm": ctr_key_wait_alarm();
      "perf_ctr_bandwidth": perf_ctr_bandwidth();
      "perf_ctr_latency": perf_ctr_latency();
      "perf_ctr_distinct": perf_ctr_distinct();
      "perf_ctr_new_page": perf_ctr_new_page();
      "ctr_tb_self_check": ctr_tb_self_check();
      "ctr_overflow_under_traffic": ctr_overflow_under_traffic();
      "ctr_overflow_two_writes": ctr_overflow_two_writes();
      "ctr_overflow_two_partial_writes": ctr_overflow_two_partial_writes();
      "murphi_overflow_partial_pair": murphi_overflow_partial_pair();
      "murphi_overflow_second_write": murphi_overflow_second_write();
      "ctr_overflow_many_pages": ctr_overflow_many_pages();
      "alarm_during_overflow": alarm_during_overflow();
      "zeroize_during_overflow": zeroize_during_overflow();
      "ovf_abandon_key_wait_held": ovf_abandon_key_wait_held();
      "ovf_abandon_zeroize_held": ovf_abandon_zeroize_held();
      "ovf_alarm_after_commit_held": ovf_alarm_after_commit_held();
      "ovf_tag_line_error": ovf_tag_line_error();
      "ovf_whole_line_major_change": ovf_whole_line_major_change();
      "xts_zeroize_line_pair": xts_zeroize_line_pair();
      "ovf_commit_fetch_error": ovf_commit_fetch_error();
      "ovf_commit_tree_failed": ovf_commit_tree_failed();
      "ovf_job_fault_entry": ovf_job_fault_entry();
      "ovf_job_read_error_entry": ovf_job_read_error_entry();
      "zeroize_under_write_load": zeroize_under_write_load();
      "health_alarm_during_derivation": health_alarm_during_derivation();
      "pkc_alarm_walk_reads": pkc_alarm_walk_reads();
      "pkc_alarm_writeback": pkc_alarm_writeback();
      "health_alarm_walk_key_wait": health_alarm_walk_key_wait();
      "pkc_alarm_timeouts": pkc_alarm_timeouts();
      "meta_alarm_held_set": meta_alarm_held_set();
      "ctr_zeroize_under_load": ctr_zeroize_under_load();
      "counters_after_random": counters_after_random();
      "fault_log_contents": fault_log_contents();
      "meta_cold_walks": meta_cold_walks();
      "meta_footprint_random": meta_footprint_random();
      "meta_attack_block_flip": meta_attack_block_flip();
      "meta_attack_node_flip": meta_attack_node_flip();
      "meta_attack_block_replay": meta_attack_block_replay();
      "meta_attack_node_replay": meta_attack_node_replay();
      "walk_vs_sibling_eviction": walk_vs_sibling_eviction();
      "writeback_stress_scattered": writeback_stress_scattered();
      "tree_flip_under_writeback": tree_flip_under_writeback();
      "ctr_write_during_writeback": ctr_write_during_writeback();
      "tree_chain_discard_replay": tree_chain_discard_replay();
      "tree_init_under_traffic": tree_init_under_traffic();
      "xts_across_tree_init": xts_across_tree_init();
      "tag_line_evict_refetch": tag_line_evict_refetch();
      "murphi_chain_reservation": murphi_chain_reservation();
      "murphi_entry_retire_ack": murphi_entry_retire_ack();
      "murphi_sealed_increment": murphi_sealed_increment();
      "murphi_shared_node_fetch": murphi_shared_node_fetch();
      "murphi_tree_failed": murphi_tree_failed();
      "murphi_tag_retire_ack": murphi_tag_retire_ack();
      "murphi_tag_fetch_order": murphi_tag_fetch_order();
      "murphi_pipe_sealed_write": murphi_pipe_sealed_write();
      "murphi_pipe_evict_race": murphi_pipe_evict_race();
      "murphi_pipe_slice_forward": murphi_pipe_slice_forward();
      "murphi_pipe_fill_bypass": murphi_pipe_fill_bypass();
      "murphi_pipe_early_increment": murphi_pipe_early_increment();
      "murphi_pipe_install_generation": murphi_pipe_install_generation();
      "murphi_pipe_init_generation": murphi_pipe_init_generation();
      "meta_walk_chain_pristine_node": meta_walk_chain_pristine_node();
      "meta_write_in_tag_window": meta_write_in_tag_window();
      "meta_chain_fetch_error_waiters": meta_chain_fetch_error_waiters();
      "meta_tree_init_during_chains": meta_tree_init_during_chains();
      "meta_four_chains_tree_init": meta_four_chains_tree_init();
      "meta_four_chains_tree_zeroize": meta_four_chains_tree_zeroize();
      "meta_four_chains_fetch_error": meta_four_chains_fetch_error();
      "meta_four_chains_dirty_set": meta_four_chains_dirty_set();
      "murphi_chain_sibling_wait": murphi_chain_sibling_wait();
      "murphi_walk_chain_entry": murphi_walk_chain_entry();
      "murphi_chain_tag_window": murphi_chain_tag_window();
      "murphi_install_dirty_set": murphi_install_dirty_set();
      "murphi_chain_path_reserve": murphi_chain_path_reserve();
      "murphi_discard_waiters": murphi_discard_waiters();
      "murphi_init_old_writeback": murphi_init_old_writeback();
      "murphi_chain_entry_reuse": murphi_chain_entry_reuse();
      "murphi_path_discard_fetch": murphi_path_discard_fetch();
      "murphi_path_stale_join": murphi_path_stale_join();
      "murphi_path_zero_slot": murphi_path_zero_slot();
      "meta_tree_zeroize_during_chains": meta_tree_zeroize_during_chains();
      "tree_key_load_refused": tree_key_load_refused();
      "reg_read_every_register": reg_read_every_register();
      "write_data_held_back": write_data_held_back();
      "ctr_page_key_churn": ctr_page_key_churn();
      "meta_one_set_writeback": meta_one_set_writeback();
      default: cie_report::error($sformatf("unknown test %s", name));
    endcase
    env.finish();
  endtask

  // Helpers

  function bit [AXI_ID_W-1:0] random_id(int unsigned ids = 2 ** AXI_ID_W);
    return AXI_ID_W'($urandom_range(ids - 1));
  endfunction

  function addr_t line_address(addr_t base, int unsigned line);
    return base + addr_t'(line) * LINE_BYTES;
  endfunction

  function cie_axi_txn request(bit write, bit [AXI_ID_W-1:0] id, addr_t addr, int unsigned beats,
                               int unsigned size = BEAT_SIZE, bit [1:0] burst = AXI_BURST_INCR,
                               bit lock = 1'b0);
    if (write) return llc.write(id, addr, beats, size, burst, lock);
    return llc.read(id, addr, beats, size, burst, lock);
  endfunction

  function void random_strobes(cie_axi_txn txn, int unsigned keep_pct = 50);
    if (!txn.write) return;
    foreach (txn.wstrb[beat]) begin
      for (int lane = 0; lane < STRB_W; lane++) begin
        txn.wstrb[beat][lane] = ($urandom_range(99) < keep_pct);
      end
    end
  endfunction

  // Random legal burst inside a footprint of lines
  function cie_axi_txn random_burst(bit write, addr_t base, int unsigned lines, int unsigned ids,
                                    int unsigned max_beats = 16);
    int unsigned size = $urandom_range(BEAT_SIZE);
    int unsigned bytes = 1 << size;
    bit wrap = ($urandom_range(3) == 0);
    int unsigned beats;
    addr_t addr;
    cie_axi_txn txn;
    if (wrap) begin
      int unsigned choices[4] = '{2, 4, 8, 16};
      beats = choices[$urandom_range(3)];
      while (beats * bytes > lines * LINE_BYTES && beats > 2) beats /= 2;
      addr = base + addr_t'($urandom_range(lines * LINE_BYTES / bytes - 1) * bytes);
    end else begin
      int unsigned span;
      beats = $urandom_range(max_beats, 1);
      span  = beats * bytes;
      while (span > lines * LINE_BYTES) begin
        beats = (beats + 1) / 2;
        span  = beats * bytes;
      end
      addr = base + addr_t'($urandom_range(lines * LINE_BYTES - span));
      if ($urandom_range(1)) addr = addr & ~addr_t'(bytes - 1);
    end
    if (write) begin
      txn = llc.write(
          random_id(
              ids
          ),
          addr,
          beats,
          size,
          wrap ? AXI_BURST_WRAP : AXI_BURST_INCR,
          ($urandom_range(
              15) == 0)
      );
      if ($urandom_range(2) == 0) random_strobes(txn, 70);
    end else begin
      txn = llc.read(
          random_id(
              ids
          ),
          addr,
          beats,
          size,
          wrap ? AXI_BURST_WRAP : AXI_BURST_INCR,
          ($urandom_range(
              15) == 0)
      );
    end
    return txn;
  endfunction

  task random_phase(int unsigned bursts, addr_t base, int unsigned lines, int unsigned ids,
                    int unsigned write_pct = 50, int unsigned max_beats = 16);
    for (int count = 0; count < bursts; count++) begin
      void'(random_burst(($urandom_range(99) < write_pct), base, lines, ids, max_beats));
      // keep the queues short so that requests meet in flight
      while (llc.ar_queue.size() + llc.aw_queue.size() > 16) env.wait_cycles(1);
    end
    env.wait_idle();
  endtask

  task backpressure_on();
    llc.set_backpressure(70, 80);
    dram.set_backpressure(70, 80);
    dram.jitter = 30;
  endtask

  task expect_counts(longint unsigned reads, longint unsigned writes);
    cie_report::check(llc.reads_done == reads && llc.writes_done == writes, $sformatf(
                      "%0d reads and %0d writes completed, expected %0d and %0d",
                      llc.reads_done,
                      llc.writes_done,
                      reads,
                      writes
                      ));
  endtask

  // Tests

  task bypass_smoke();
    for (int index = 0; index < 8; index++) begin
      void'(llc.read(AXI_ID_W'(index), line_address(TEST_BASE, index)));
    end
    env.wait_idle();
    for (int index = 0; index < 8; index++) begin
      void'(llc.write(AXI_ID_W'(index), line_address(TEST_BASE, index)));
    end
    env.wait_idle();
    for (int index = 0; index < 8; index++) begin
      void'(llc.read(AXI_ID_W'(index + 8), line_address(TEST_BASE, index)));
    end
    env.wait_idle();
    expect_counts(16, 8);
  endtask

  task reg_access();
    bit [31:0] cap0;
    bit [31:0] cap1;
    bit [31:0] key_mask;
    bit [31:0] page_mask;
    bit [APB_ADDR_W-1:0] region_last;
    bit [APB_ADDR_W-1:0] unmapped[$];
    bit [31:0] data;

    cap0 = {4'(TREE_LEVELS), 4'(MASK_ORDER), 8'(REGIONS), 8'(KEY_IDS), 8'(TRACKERS)};
    cap1 = {8'(AXI_ID_W), 4'(WALK_SLOTS), 4'(AES_LANES), 6'(PAGES_LOG2), 10'(DATA_W)};
    key_mask = 32'((KEY_IDS - 1) << 8);
    page_mask = 32'((64'd1 << PAGE_ADDR_W) - 1);
    region_last = REG_REGION_BASE + APB_ADDR_W'((REGIONS - 1) * REG_REGION_STRIDE);

    cie_report::info("capability and reset values");
    env.reg_expect(REG_CAP0, cap0);
    env.reg_expect(REG_CAP1, cap1);
    env.reg_expect(REG_VERSION, REG_VERSION_VALUE);
    env.reg_expect(REG_DEFAULT_POLICY, 32'd0);
    env.reg_expect(REG_KEY_WAIT_LIMIT, 32'd4096);
    env.reg_expect(REG_ENTROPY_CFG, 32'h0000_0808);
    env.reg_expect(REG_RCT_CUTOFF, 32'd41);
    env.reg_expect(REG_APT_CUTOFF, 32'd793);
    env.reg_expect(REG_RESEED_INTERVAL, 32'd1048576);
    env.reg_expect(REG_CTR_BASE_LO, 32'd0);
    env.reg_expect(region_last + 8, 32'd0);
    env.reg_expect(REG_KEY_VALID_LO, 32'd0);
    env.reg_expect(REG_KEY_CMD, 32'd0);

    cie_report::info("read-only registers refuse writes");
    env.reg_write(REG_CAP0, 32'hFFFF_FFFF, 1'b1);
    env.reg_write(REG_CAP1, 32'h0, 1'b1);
    env.reg_write(REG_VERSION, 32'h0, 1'b1);
    env.reg_expect(REG_CAP0, cap0);
    env.reg_expect(REG_VERSION, REG_VERSION_VALUE);

    cie_report::info("unmapped and misaligned offsets");
    unmapped = '{
        12'h00C,
        12'h048,
        12'h04C,
        12'h0D8,
        12'h0F0,
        12'h134,
        12'h3FC,
        12'h40C,
        12'h011,
        12'h402
    };
    unmapped.push_back(region_last + 12);
    if (REGIONS < 192)
      unmapped.push_back(REG_REGION_BASE + APB_ADDR_W'(REGIONS * REG_REGION_STRIDE));
    foreach (unmapped[index]) begin
      env.reg_read(unmapped[index], data, 1'b1);
      env.reg_write(unmapped[index], 32'h1, 1'b1);
    end

    cie_report::info("default policy and its key ID rule");
    env.reg_write(REG_DEFAULT_POLICY, 32'h0000_0500 & (key_mask | 32'h3));
    env.reg_expect(REG_DEFAULT_POLICY, 32'h0000_0500 & (key_mask | 32'h3));
    env.reg_write(REG_DEFAULT_POLICY, 32'(KEY_IDS) << 8, 1'b1);
    env.reg_expect(REG_DEFAULT_POLICY, 32'h0000_0500 & (key_mask | 32'h3));
    env.reg_write(REG_DEFAULT_POLICY, 32'd0);

    cie_report::info("byte strobes");
    env.reg_write(REG_KEY_WAIT_LIMIT, 32'h1234_5678, 1'b0, 4'b0101);
    env.reg_expect(REG_KEY_WAIT_LIMIT, 32'h0034_1078);
    env.reg_write(REG_KEY_WAIT_LIMIT, 32'd0, 1'b1);
    env.reg_expect(REG_KEY_WAIT_LIMIT, 32'h0034_1078);
    env.reg_write(REG_RESEED_INTERVAL, 32'd0, 1'b1);
    env.reg_write(REG_ENTROPY_CFG, 32'h0000_0800, 1'b1);
    env.reg_write(REG_ENTROPY_CFG, 32'h0000_0008, 1'b1);
    env.reg_expect(REG_ENTROPY_CFG, 32'h0000_0808);

    cie_report::info("region registers and the refusal rule");
    for (int pass = 0; pass < 2; pass++) begin
      bit [APB_ADDR_W-1:0] region = (pass == 0) ? REG_REGION_BASE : region_last;
      bit [31:0] cfg = cie_env::region_cfg(POLICY_XTS, 8'(KEY_IDS - 1), 1'b1);
      env.reg_write(region, 32'hFFFF_FFFF);
      env.reg_expect(region, page_mask);
      env.reg_write(region, 32'h0000_1200);
      env.reg_write(region + 4, 32'h0000_12FF);
      env.reg_expect(region + 4, 32'h0000_12FF);
      env.reg_write(region + 8, 32'(KEY_IDS) << 8 | 32'h1, 1'b1);
      env.reg_write(region + 8, cfg);
      env.reg_expect(region + 8, cfg);
      env.reg_write(region, 32'h0000_3400, 1'b1);
      env.reg_write(region + 4, 32'h0000_34FF, 1'b1);
      env.reg_write(region + 8, cie_env::region_cfg(POLICY_CTR, 8'd0, 1'b1), 1'b1);
      env.reg_expect(region, 32'h0000_1200);
      env.reg_expect(region + 8, cfg);
      env.reg_write(region + 8, cie_env::region_cfg(POLICY_CTR, 8'd1, 1'b0));
      env.reg_expect(region + 8, cie_env::region_cfg(POLICY_CTR, 8'd1, 1'b0));
      env.reg_write(region, 32'h0000_3400);
      env.reg_expect(region, 32'h0000_3400);
      env.reg_write(region + 8, 32'd0);
    end

    cie_report::info("metadata base registers");
    env.reg_write(REG_CTR_BASE_LO, 32'hFFFF_FFFE);
    env.reg_write(REG_CTR_BASE_HI, 32'hFFFF_FFFF);
    env.reg_expect(REG_CTR_BASE_LO, 32'(~((64'd1 << CTR_AREA_LOG2) - 1)));
    env.reg_expect(REG_CTR_BASE_HI, 32'h0000_00FF);
    env.reg_write(REG_TREE_BASE_LO, 32'hFFFF_FFFF);
    env.reg_expect(REG_TREE_BASE_LO, 32'(~((64'd1 << TREE_AREA_LOG2) - 1)) | 32'h1);
    env.reg_write(REG_PROT_BASE_LO, 32'h1234_5679);
    env.reg_expect(REG_PROT_BASE_LO,
                   32'h1234_5679 & 32'(~((64'd1 << PROT_WINDOW_LOG2) - 1)) | 32'h1);
    env.set_area(REG_CTR_BASE_LO, '0, 1'b0);
    env.set_area(REG_TREE_BASE_LO, '0, 1'b0);
    env.set_area(REG_PROT_BASE_LO, '0, 1'b0);

    reg_access_fault_registers();

    cie_report::info("bypass traffic still flows");
    bypass_smoke();
  endtask

  // INCR bursts of every length class, full width
  task bypass_incr();
    int unsigned lengths[$] = '{
        1,
        2,
        3,
        4,
        5,
        7,
        8,
        15,
        16,
        17,
        31,
        32,
        63,
        64,
        100,
        128,
        200,
        255,
        256
    };
    addr_t base = TEST_BASE;
    env.cycle_budget = 300_000;
    for (int pass = 0; pass < 2; pass++) begin
      cie_report::info(
          pass == 0 ? "aligned INCR bursts" : "unaligned INCR bursts with backpressure");
      if (pass == 1) backpressure_on();
      foreach (lengths[index]) begin
        int unsigned beats = lengths[index];
        addr_t start = base + ((pass == 1) ? addr_t'($urandom_range(STRB_W - 1)) : '0);
        void'(llc.read(random_id(), start, beats));
        void'(llc.write(random_id(), start, beats));
        void'(llc.read(random_id(), start, beats));
        base += addr_t'((beats + 1) * STRB_W + LINE_BYTES);
        base = (base + LINE_BYTES - 1) & ~addr_t'(LINE_BYTES - 1);
      end
      env.wait_idle();
    end
    expect_counts(4 * lengths.size(), 2 * lengths.size());
  endtask

  // WRAP bursts of every legal length and size, starting inside the wrap block
  task bypass_wrap();
    int unsigned lengths[4] = '{2, 4, 8, 16};
    int unsigned count = 0;
    for (int pass = 0; pass < 2; pass++) begin
      if (pass == 1) backpressure_on();
      for (int size = 0; size <= BEAT_SIZE; size++) begin
        foreach (lengths[index]) begin
          int unsigned bytes = 1 << size;
          int unsigned block = lengths[index] * bytes;
          addr_t start = TEST_BASE + addr_t'(count * 2048) + addr_t'(($urandom_range(
              lengths[index] - 1, 1
          )) * bytes);
          cie_axi_txn txn;
          void'(llc.read(random_id(), start, lengths[index], size, AXI_BURST_WRAP));
          txn = llc.write(random_id(), start, lengths[index], size, AXI_BURST_WRAP);
          if (pass == 1) random_strobes(txn, 60);
          void'(llc.read(
              random_id(), start & ~addr_t'(block - 1), lengths[index], size, AXI_BURST_WRAP
          ));
          void'(llc.read(
              random_id(),
              start & ~addr_t'(block - 1),
              (block + bytes - 1) / bytes,
              size,
              AXI_BURST_INCR
          ));
          count++;
        end
      end
      env.wait_idle();
    end
    expect_counts(3 * count, count);
  endtask

  // Narrow sizes, unaligned starts and partial strobes, lanes outside the beat set
  task bypass_narrow();
    int unsigned bursts = 0;
    for (int pass = 0; pass < 2; pass++) begin
      if (pass == 1) backpressure_on();
      for (int size = 0; size < BEAT_SIZE; size++) begin
        for (int trial = 0; trial < 12; trial++) begin
          int unsigned bytes = 1 << size;
          int unsigned beats = $urandom_range(40, 1);
          addr_t start = TEST_BASE + addr_t'(bursts * 4096) + addr_t'($urandom_range(200));
          cie_axi_txn txn;
          txn = llc.write(random_id(16), start, beats, size);
          random_strobes(txn, 50);
          void'(llc.read(
              random_id(
                  16
              ),
              start & ~addr_t'(LINE_BYTES - 1),
              (beats * bytes + 2 * LINE_BYTES) / STRB_W
          ));
          void'(llc.read(random_id(16), start, beats, size));
          bursts++;
        end
      end
      env.wait_idle();
    end
    expect_counts(2 * bursts, bursts);
  endtask

  // Exclusive accesses are normal accesses answered OKAY
  task bypass_exclusive();
    for (int index = 0; index < 32; index++) begin
      addr_t start = line_address(TEST_BASE, index);
      int unsigned size = $urandom_range(BEAT_SIZE);
      void'(llc.read(random_id(8), start, 1, size, AXI_BURST_INCR, 1'b1));
      void'(llc.write(random_id(8), start, 1, size, AXI_BURST_INCR, 1'b1));
      void'(llc.read(random_id(8), start, BEATS, BEAT_SIZE, AXI_BURST_INCR, 1'b1));
    end
    env.wait_idle();
    expect_counts(64, 32);
  endtask

  // Every malformed burst gets SLVERR on every beat and never reaches memory
  task burst_errors();
    longint unsigned reads_before;
    longint unsigned writes_before;
    int unsigned bursts = 0;

    cie_report::info("error bursts alone");
    reads_before  = dram.read_count;
    writes_before = dram.write_count;
    for (int write = 0; write < 2; write++) begin
      for (int beats = 1; beats <= 16; beats += 5) begin
        void'(request(write, random_id(), TEST_BASE, beats, BEAT_SIZE, AXI_BURST_FIXED));
        void'(request(write, random_id(), TEST_BASE, beats, 0, AXI_BURST_RESERVED));
        bursts += 2;
      end
      for (int size = BEAT_SIZE + 1; size <= 7; size++) begin
        void'(request(write, random_id(), TEST_BASE, 4, size));
        void'(request(write, random_id(), TEST_BASE, 200, size));
        bursts += 2;
      end
      foreach (bad_wrap_lengths[index]) begin
        void'(request(write, random_id(), TEST_BASE, bad_wrap_lengths[index], 2, AXI_BURST_WRAP));
        bursts++;
      end
      for (int size = 1; size <= BEAT_SIZE; size++) begin
        void'(request(write, random_id(), TEST_BASE + 1, 4, size, AXI_BURST_WRAP));
        bursts++;
      end
    end
    env.wait_idle();
    cie_report::check(dram.read_count == reads_before && dram.write_count == writes_before,
                      $sformatf(
                      "error bursts made %0d memory reads and %0d writes",
                      dram.read_count - reads_before,
                      dram.write_count - writes_before
                      ));
    expect_counts(bursts / 2, bursts / 2);

    cie_report::info("error bursts among good traffic");
    backpressure_on();
    for (int count = 0; count < 200; count++) begin
      if ($urandom_range(3) == 0) begin
        bit write = $urandom_range(1);
        int unsigned kind = $urandom_range(2);
        int unsigned beats = $urandom_range(16, 1);
        addr_t start = line_address(TEST_BASE, $urandom_range(31));
        bit [1:0] burst = (kind == 0) ? AXI_BURST_FIXED : AXI_BURST_WRAP;
        void'(request(write, random_id(16), start, beats, BEAT_SIZE, burst));
      end else begin
        void'(random_burst($urandom_range(1), TEST_BASE, 32, 16));
      end
      while (llc.ar_queue.size() + llc.aw_queue.size() > 16) env.wait_cycles(1);
    end
    env.wait_idle();
  endtask


  // Memory SLVERR and DECERR on chosen lines
  task mem_errors();
    line_addr_t base_line = line_of(TEST_BASE);
    cie_axi_txn txn;

    cie_report::info("read errors");
    for (int index = 0; index < 16; index += 3) begin
      dram.read_error[base_line + line_addr_t'(index)] = (index % 2) ? AXI_RESP_DECERR : AXI_RESP_SLVERR;
    end
    for (int index = 0; index < 16; index++) begin
      void'(llc.read(random_id(8), line_address(TEST_BASE, index)));
    end
    void'(llc.read(random_id(8), TEST_BASE, 16 * BEATS));
    void'(llc.read(random_id(8), TEST_BASE + 8, 40, 3));
    env.wait_idle();

    cie_report::info("write errors");
    for (int index = 32; index < 48; index += 4) begin
      dram.write_error[base_line + line_addr_t'(index)] = (index % 8) ? AXI_RESP_DECERR : AXI_RESP_SLVERR;
    end
    for (int index = 32; index < 48; index++) begin
      void'(llc.write(random_id(8), line_address(TEST_BASE, index)));
    end
    txn = llc.write(random_id(8), line_address(TEST_BASE, 32), 16 * BEATS);
    random_strobes(txn, 80);
    env.wait_idle();

    cie_report::info("good lines of failed bursts were written");
    dram.read_error.delete();
    dram.write_error.delete();
    void'(llc.read(random_id(8), line_address(TEST_BASE, 32), 16 * BEATS));
    for (int index = 0; index < 16; index++) begin
      void'(llc.read(random_id(8), line_address(TEST_BASE, index)));
    end
    env.wait_idle();

    cie_report::info("errors under backpressure");
    backpressure_on();
    for (int index = 0; index < 64; index += 5) begin
      dram.read_error[base_line+line_addr_t'(index)] = AXI_RESP_SLVERR;
      dram.write_error[base_line+line_addr_t'(index+2)] = AXI_RESP_DECERR;
    end
    random_phase(300, TEST_BASE, 64, 16);
  endtask

  function bit line_touched(addr_t address);
    return dram.accesses(line_of(address)) != 0;
  endfunction

  // Lines in an enabled metadata area get SLVERR and no memory access
  task metadata_area();
    addr_t areas[3] = '{CTR_AREA, TAG_AREA, TREE_AREA};
    int unsigned sizes_log2[3] = '{CTR_AREA_LOG2, TAG_AREA_LOG2, TREE_AREA_LOG2};
    addr_t probes[$];

    cie_report::info("areas enabled");
    env.set_area(REG_CTR_BASE_LO, CTR_AREA, 1'b1);
    env.set_area(REG_TAG_BASE_LO, TAG_AREA, 1'b1);
    env.set_area(REG_TREE_BASE_LO, TREE_AREA, 1'b1);
    env.set_area(REG_PROT_BASE_LO, PROT_WINDOW, 1'b1);
    foreach (areas[index]) begin
      addr_t size = addr_t'(1) << sizes_log2[index];
      probes.push_back(areas[index]);
      probes.push_back(areas[index] + size - LINE_BYTES);
      probes.push_back(areas[index] + (size / 2) + 40'h1C0);
    end
    foreach (probes[index]) begin
      void'(llc.read(random_id(), probes[index]));
      void'(llc.write(random_id(), probes[index]));
      void'(llc.read(random_id(), probes[index] + 8, 12, 2));
    end
    foreach (areas[index]) begin
      addr_t size = addr_t'(1) << sizes_log2[index];
      void'(llc.read(random_id(), areas[index] - LINE_BYTES, 2 * BEATS));
      void'(llc.write(random_id(), areas[index] + size - LINE_BYTES, 2 * BEATS));
      void'(llc.read(random_id(), areas[index] + size - LINE_BYTES, 2 * BEATS));
    end
    void'(llc.read(random_id(), PROT_WINDOW, 4 * BEATS));
    env.wait_idle();
    foreach (probes[index]) begin
      cie_report::check(!line_touched(probes[index]), $sformatf(
                        "metadata line %010h reached memory", probes[index]));
    end

    cie_report::info("areas disabled again");
    env.set_area(REG_CTR_BASE_LO, CTR_AREA, 1'b0);
    env.set_area(REG_TAG_BASE_LO, TAG_AREA, 1'b0);
    env.set_area(REG_TREE_BASE_LO, TREE_AREA, 1'b0);
    foreach (probes[index]) begin
      void'(llc.read(random_id(), probes[index]));
    end
    env.wait_idle();
    foreach (probes[index]) begin
      cie_report::check(line_touched(probes[index]), $sformatf(
                        "line %010h outside any enabled area was not read", probes[index]));
    end
  endtask

  // No key can be loaded, so XTS, counter and reserved lines are refused
  task keyless_lines();
    bit [31:0] page = 32'(TEST_BASE >> PAGE_OFFSET_W);
    longint unsigned reads_before;
    longint unsigned writes_before;

    cie_report::info("regions without keys");
    env.set_area(REG_PROT_BASE_LO, PROT_WINDOW, 1'b1);
    env.set_region(0, page, page, POLICY_XTS, 8'd0);
    env.set_region(1, page + 1, page + 1, POLICY_CTR, 8'd1);
    env.set_region(2, page + 2, page + 2, POLICY_RESERVED, 8'd2);
    env.set_region(3, page + 3, page + 3, POLICY_BYPASS, 8'd3);
    env.set_region(4, 32'(PROT_WINDOW >> PAGE_OFFSET_W), 32'(PROT_WINDOW >> PAGE_OFFSET_W) + 3,
                   POLICY_CTR, 8'd1);
    reads_before  = dram.read_count;
    writes_before = dram.write_count;
    for (int region = 0; region < 3; region++) begin
      addr_t start = TEST_BASE + addr_t'(region * PAGE_BYTES);
      void'(llc.read(random_id(), start, 4 * BEATS));
      void'(llc.write(random_id(), start + 8 * LINE_BYTES, 2 * BEATS));
      void'(llc.read(random_id(), start + 24, 6, 1));
    end
    void'(llc.read(random_id(), PROT_WINDOW + 40'h200, 2 * BEATS));
    void'(llc.write(random_id(), PROT_WINDOW + 40'h2000, 2 * BEATS));
    env.wait_idle();
    cie_report::check(dram.read_count == reads_before && dram.write_count == writes_before,
                      $sformatf(
                      "refused lines made %0d memory reads and %0d writes",
                      dram.read_count - reads_before,
                      dram.write_count - writes_before
                      ));

    cie_report::info("bursts across policy boundaries");
    void'(llc.read(random_id(), TEST_BASE + 3 * PAGE_BYTES - 2 * LINE_BYTES, 4 * BEATS));
    void'(llc.write(random_id(), TEST_BASE + 4 * PAGE_BYTES - 2 * LINE_BYTES, 4 * BEATS));
    void'(llc.read(random_id(), TEST_BASE + 4 * PAGE_BYTES - 2 * LINE_BYTES, 4 * BEATS));
    env.wait_idle();

    cie_report::info("default policy XTS");
    env.reg_write(REG_DEFAULT_POLICY, 32'h0000_0001);
    void'(llc.read(random_id(), TEST_BASE + 16 * PAGE_BYTES, BEATS));
    void'(llc.read(random_id(), TEST_BASE + 3 * PAGE_BYTES, BEATS));
    env.wait_idle();
    env.reg_write(REG_DEFAULT_POLICY, 32'h0000_0003);
    void'(llc.write(random_id(), TEST_BASE + 16 * PAGE_BYTES, BEATS));
    env.wait_idle();
    env.reg_write(REG_DEFAULT_POLICY, 32'h0000_0000);
    void'(llc.read(random_id(), TEST_BASE + 16 * PAGE_BYTES, BEATS));
    env.wait_idle();
    expect_counts(12, 6);
  endtask

  // Random legal and illegal traffic with backpressure on every channel
  task random_traffic();
    env.cycle_budget = 400_000;
    backpressure_on();
    cie_report::info("random traffic over 512 lines");
    random_phase(1500, TEST_BASE, 512, 256, 50, 64);
    cie_report::info("random traffic over 32 lines");
    random_phase(600, TEST_BASE + 40'h10_0000, 32, 16, 50, 16);
    cie_report::info($sformatf("%0d reads and %0d writes completed", llc.reads_done, llc.writes_done
                     ));
  endtask

  // Reads and writes that meet on a few lines
  task same_line_races();
    env.cycle_budget = 400_000;
    cie_report::info("four lines, no backpressure");
    random_phase(500, TEST_BASE, 4, 64, 50, 8);
    cie_report::info("four lines, backpressure");
    backpressure_on();
    random_phase(500, TEST_BASE, 4, 64, 50, 8);
    cie_report::info("one line, full-line and narrow accesses");
    random_phase(400, TEST_BASE + 40'h1000, 1, 256, 60, 4);
  endtask

  // Per-ID order with responses from memory out of order
  task id_order();
    env.cycle_budget = 400_000;
    dram.jitter = 80;
    cie_report::info("four IDs, many requests each");
    for (int count = 0; count < 400; count++) begin
      bit [AXI_ID_W-1:0] id = random_id(4);
      addr_t start = line_address(TEST_BASE, $urandom_range(1023));
      if ($urandom_range(1)) void'(llc.read(id, start, $urandom_range(3, 1) * BEATS));
      else void'(llc.write(id, start, $urandom_range(3, 1) * BEATS));
    end
    env.wait_idle();
    cie_report::info("all IDs with backpressure");
    backpressure_on();
    dram.jitter = 80;
    random_phase(800, TEST_BASE, 2048, 256, 40, 8);
  endtask

  // Reset in mid-traffic, then traffic again
  task reset_mid_traffic();
    bit [31:0] page = 32'(TEST_BASE >> PAGE_OFFSET_W);
    env.cycle_budget = 400_000;
    for (int round = 0; round < 4; round++) begin
      int unsigned delay = $urandom_range(400, 20);
      cie_report::info($sformatf("round %0d, reset after %0d cycles", round, delay));
      if (round % 2) backpressure_on();
      env.set_region(5, page + 100, page + 100, POLICY_XTS, 8'd2);
      env.reg_write(REG_DEFAULT_POLICY, 32'h0000_0000);
      for (int count = 0; count < 200; count++)
      void'(random_burst($urandom_range(1), TEST_BASE, 256, 64, 16));
      env.wait_cycles(delay);
      env.reset($urandom_range(12, 1));
      llc.set_backpressure(100, 100);
      dram.set_backpressure(100, 100);
      dram.jitter = 8;

      cie_report::info("registers back at reset values");
      env.reg_expect(REG_REGION_BASE + 5 * REG_REGION_STRIDE + 8, 32'd0);
      env.reg_expect(REG_REGION_BASE + 5 * REG_REGION_STRIDE, 32'd0);

      cie_report::info("traffic after reset");
      random_phase(200, TEST_BASE, 256, 64, 50, 16);
      for (int line = 0; line < 256; line += 4 * BEATS) begin
        void'(llc.read(random_id(), line_address(TEST_BASE, line), 4 * BEATS));
      end
      env.wait_idle();
    end
  endtask

  // Requests presented in the first cycle after rst_ni rises
  task first_cycle_access();
    cie_axi_txn write_txn;
    cie_axi_txn read_txn;
    bit [31:0] version;
    bit slverr;

    for (int variant = 0; variant < 3; variant++) begin
      cie_report::info(
          $sformatf(
          "first-cycle %s", (variant == 0) ? "read" : (variant == 1) ? "write" : "read and write"));
      env.assert_reset();
      env.wait_cycles(4);
      write_txn = null;
      read_txn  = null;
      if (variant != 0) write_txn = llc.write(random_id(), line_address(TEST_BASE, variant));
      if (variant != 1) read_txn = llc.read(random_id(), line_address(TEST_BASE, variant));
      env.release_reset();
      env.wait_idle();
      // The internal reset ends at the second edge with rst_ni high, so acceptance at the next edge
      if (write_txn != null) begin
        cie_report::check(write_txn.accept_cycle == env.release_cycle + 2, $sformatf(
                          "first-cycle AW accepted %0d cycles after the first edge with rst_ni high, expected 2",
                          write_txn.accept_cycle - env.release_cycle
                          ));
      end
      if (read_txn != null) begin
        longint unsigned expected = env.release_cycle + 2;
        cie_report::check(read_txn.accept_cycle == expected, $sformatf(
                          "first-cycle AR accepted %0d cycles after the first edge with rst_ni high, expected %0d",
                          read_txn.accept_cycle - env.release_cycle,
                          expected - env.release_cycle
                          ));
      end
    end

    cie_report::info("first-cycle APB read");
    env.assert_reset();
    env.wait_cycles(4);
    env.release_reset();
    env.wait_cycles(1);
    env.apb.read(REG_VERSION, version, slverr);
    cie_report::check(version == REG_VERSION_VALUE && !slverr, $sformatf(
                      "first-cycle APB read of VERSION gave %08h, PSLVERR %0d", version, slverr));
    bypass_smoke_repeat();
  endtask

  task bypass_smoke_repeat();
    for (int index = 0; index < 4; index++) begin
      void'(llc.write(random_id(), line_address(TEST_BASE, index)));
      void'(llc.read(random_id(), line_address(TEST_BASE, index)));
    end
    env.wait_idle();
  endtask

  // Short mixed traffic, the seed sets the random initial state
  task random_init();
    cie_axi_txn first;
    env.assert_reset();
    env.wait_cycles(3);
    first = llc.read(random_id(), line_address(TEST_BASE, 0));
    env.release_reset();
    env.wait_idle();
    cie_report::check(first.accept_cycle <= env.release_cycle + 2,
                      "read presented at reset release was not accepted in time");
    env.reg_expect(REG_VERSION, REG_VERSION_VALUE);
    env.reg_expect(REG_DEFAULT_POLICY, 32'd0);
    backpressure_on();
    random_phase(300, TEST_BASE, 128, 32, 50, 16);
  endtask

  // Flip, splice and replay in the DRAM model, seen through bypass reads
  task dram_hooks();
    line_addr_t base_line = line_of(TEST_BASE);
    line_addr_t saved_lines[$];
    line_t saved[line_addr_t];
    line_t value;

    env.tampered = 1'b1;
    cie_report::info("bit flips");
    for (int index = 0; index < 8; index++) begin
      line_addr_t  line = base_line + line_addr_t'(index);
      int unsigned bit_index = $urandom_range(LINE_W - 1);
      dram.flip_bit(line, bit_index);
      value = llc.shadow_line(line);
      value[bit_index] = ~value[bit_index];
      llc.shadow[line] = value;
      void'(llc.read(random_id(), line_address(TEST_BASE, index)));
    end
    env.wait_idle();

    cie_report::info("splice");
    dram.splice(base_line, base_line + 20);
    llc.shadow[base_line+20] = llc.shadow_line(base_line);
    void'(llc.read(random_id(), line_address(TEST_BASE, 20)));
    env.wait_idle();

    cie_report::info("replay");
    for (int index = 0; index < 4; index++)
      saved_lines.push_back(base_line + line_addr_t'(32 + index));
    dram.snapshot(saved_lines, saved);
    void'(llc.write(random_id(), line_address(TEST_BASE, 32), 4 * BEATS));
    void'(llc.read(random_id(), line_address(TEST_BASE, 32), 4 * BEATS));
    env.wait_idle();
    dram.restore(saved);
    foreach (saved[line]) llc.shadow[line] = saved[line];
    void'(llc.read(random_id(), line_address(TEST_BASE, 32), 4 * BEATS));
    env.wait_idle();
    expect_counts(11, 1);
  endtask

  // The checker must catch a line changed behind its back
  task tb_self_check();
    int unsigned errors_before = cie_report::errors;
    int unsigned caught;
    env.tampered = 1'b1;
    env.scoreboard_must_object = 1'b1;
    dram.flip_bit(line_of(TEST_BASE) + 3, 77);
    void'(llc.read(random_id(), line_address(TEST_BASE, 3)));
    env.wait_idle();
    caught = cie_report::errors - errors_before;
    cie_report::errors = errors_before;
    cie_report::info($sformatf("the flipped line gave %0d expected mismatch reports", caught));
    cie_report::check(caught == 1, "a corrupted read went unnoticed by the testbench");
    dram.flip_bit(line_of(TEST_BASE) + 3, 77);
    void'(llc.read(random_id(), line_address(TEST_BASE, 3)));
    env.wait_idle();
  endtask

  // Unloaded read latency through bypass
  task perf_latency();
    read_latency("bypass", TEST_BASE, 512, 64, 0);
    expect_counts(64, 0);
  endtask

  // Streaming bandwidth against the DRAM model, no backpressure
  task perf_bandwidth();
    int unsigned lines = 20_000;
    string names[3] = '{"reads", "writes", "mix"};
    env.cycle_budget = 2_000_000;
    env.stall_limit = 20_000;
    dram.jitter = 0;
    for (int phase = 0; phase < 3; phase++) begin
      addr_t base = TEST_BASE + addr_t'(phase) * 40'h100_0000;
      longint unsigned start;
      longint unsigned stop;
      longint unsigned reads_before = dram.read_count;
      longint unsigned writes_before = dram.write_count;
      real per_cycle;
      for (int line = 0; line < lines; line++) begin
        bit write = (phase == 1) || (phase == 2 && line % 2 == 1);
        bit [AXI_ID_W-1:0] id = AXI_ID_W'(line % 64);
        if (write) void'(llc.write(id, line_address(base, line)));
        else void'(llc.read(id, line_address(base, line)));
      end
      start = now_cycle();
      env.wait_idle();
      stop = (llc.last_r_cycle > llc.last_b_cycle) ? llc.last_r_cycle : llc.last_b_cycle;
      per_cycle = real'(lines) / real'(stop - start);
      $display(
          "PERF %s bypass %-6s last request accepted after %0d cycles, %0d memory reads, %0d memory writes",
          BUILD_NAME, names[phase],
          ((llc.last_ar_accept > llc.last_aw_accept) ? llc.last_ar_accept : llc.last_aw_accept) - start,
          dram.read_count - reads_before, dram.write_count - writes_before);
      $display(
          "PERF %s bypass %-6s %0d lines in %0d cycles: %0.3f lines/cycle, %0.1f%% of the channel, %0.2f GB/s",
          BUILD_NAME, names[phase], lines, stop - start, per_cycle,
          100.0 * per_cycle / CHANNEL_LINES_PER_CYCLE, per_cycle * LINE_BYTES / CLOCK_PERIOD_NS);
    end
    expect_counts(30_000, 30_000);
  endtask

  // XTS set-up

  // Start the entropy source and load fresh keys into the first slots
  task xts_keys(int unsigned count);
    env.start_entropy();
    for (int slot = 0; slot < int'(count); slot++) begin
      masters[slot] = cie_env::random_key();
      env.load_key(slot, masters[slot]);
    end
  endtask

  task xts_reload(int unsigned count);
    env.start_entropy();
    for (int slot = 0; slot < int'(count); slot++) env.load_key(slot, masters[slot]);
  endtask

  // Pairs of pages from TEST_BASE, XTS under key n for even n and bypass for odd n
  task xts_regions(int unsigned count, int unsigned keys, bit with_bypass = 1'b1);
    bit [31:0] page = 32'(TEST_BASE >> PAGE_OFFSET_W);
    for (int region = 0; region < int'(count); region++) begin
      bit bypass = with_bypass && (region % 2 == 1);
      env.set_region(region, page + 2 * region, page + 2 * region + 1,
                     bypass ? POLICY_BYPASS : POLICY_XTS, 8'(region % keys));
    end
  endtask

  function line_t line_pattern(line_addr_t line);
    line_t value;
    for (int word = 0; word < LINE_BYTES / 8; word++) begin
      value[word*64+:64] = splitmix64({24'h5A5A5A, line, 6'(word)});
    end
    return value;
  endfunction

  // Write every line of a footprint with whole-line writes
  task fill_lines(addr_t base, int unsigned lines);
    for (int line = 0; line < int'(lines); line++) begin
      cie_axi_txn txn = llc.write(random_id(16), line_address(base, line));
      line_t value = line_pattern(line_of(line_address(base, line)));
      for (int beat = 0; beat < BEATS; beat++) txn.wdata[beat] = value[beat*DATA_W+:DATA_W];
    end
    env.wait_idle();
  endtask

  task read_lines(addr_t base, int unsigned lines);
    for (int line = 0; line < int'(lines); line++) begin
      void'(llc.read(random_id(16), line_address(base, line)));
    end
    env.wait_idle();
  endtask

  // DRAM holds the ciphertext the testbench predicts for a line it wrote whole
  task check_ciphertext(addr_t address, int unsigned slot);
    line_addr_t line = line_of(address);
    line_t expected = xts_crypt(
        1'b1, env.regs.key1[slot], env.regs.key2[slot], line, line_pattern(line)
    );
    cie_report::check(
        dram.peek(line) == expected, $sformatf(
        "line %09h holds %0h in DRAM, expected XTS ciphertext %0h", line, dram.peek(line), expected
        ));
  endtask

  // XTS tests

  // Load shares, poll completion, and check the key status registers and refusals
  task key_load();
    bit [31:0] data;
    key_t master = cie_env::random_key();
    int unsigned last = KEY_IDS - 1;

    cie_report::info("no key before startup");
    env.reg_expect(REG_KEY_VALID_LO, 32'd0);
    env.reg_expect(REG_STATUS, 32'd0, 32'h10);
    env.start_entropy();
    env.reg_write(REG_IRQ_ENABLE, 32'h8);

    cie_report::info("load slot 3");
    masters[3] = master;
    env.load_key(3, master, 1'b0);
    env.reg_expect(REG_KEY_SHARE0, 32'd0);
    env.reg_expect(REG_KEY_SHARE1 + 28, 32'd0);
    env.reg_expect(REG_STATUS, 32'h10, 32'h10);
    env.wait_key(3);
    env.reg_expect(REG_IRQ_STATUS, 32'h8, 32'h8);
    env.reg_expect(REG_KEY_CTR_VALID_LO, 32'd0);
    env.reg_expect(REG_KEY_BUSY_LO, 32'd0);
    env.reg_write(REG_IRQ_STATUS, 32'h8);
    env.reg_expect(REG_IRQ_STATUS, 32'h0, 32'h8);

    cie_report::info("load the last data slot");
    masters[last] = cie_env::random_key();
    env.load_key(last, masters[last]);
    env.reg_expect((last < 32) ? REG_KEY_VALID_HI : REG_KEY_VALID_LO, 32'd0,
                   (last < 32) ? 32'hFFFF_FFFF : 32'h7FFF_FFF7);

    cie_report::info("refused key commands");
    masters[5] = cie_env::random_key();
    env.load_key(5, masters[5], 1'b0);
    env.load_key(6, cie_env::random_key(), 1'b0, 1'b1);
    env.wait_key(5);
    env.load_key(KEY_IDS, cie_env::random_key(), 1'b0, 1'b1);
    env.reg_write(REG_KEY_CMD, {22'd0, 2'd1, 8'(KEY_IDS + 1)}, 1'b1);
    env.reg_write(REG_KEY_CMD, {22'd0, 2'd3, 8'd3}, 1'b1);
    env.reg_write(REG_KEY_CMD, {22'd0, 2'd0, 8'd3}, 1'b1);
    env.reg_expect(REG_KEY_VALID_LO, 32'h28, 32'h6F);

    cie_report::info("XTS lines on the loaded keys");
    xts_regions(2, 1, 1'b0);
    env.set_region(0, 32'(TEST_BASE >> PAGE_OFFSET_W), 32'(TEST_BASE >> PAGE_OFFSET_W) + 1,
                   POLICY_XTS, 8'(last));
    env.set_region(1, 32'(TEST_BASE >> PAGE_OFFSET_W) + 2, 32'(TEST_BASE >> PAGE_OFFSET_W) + 3,
                   POLICY_XTS, 8'd3);
    fill_lines(TEST_BASE, 256);
    read_lines(TEST_BASE, 256);
    check_ciphertext(TEST_BASE, last);
    check_ciphertext(TEST_BASE + 2 * PAGE_BYTES, 3);

    cie_report::info("zeroize slot 3");
    env.zeroize_key(3);
    env.reg_expect(REG_KEY_VALID_LO, 32'h20, 32'h28);
    env.poll(REG_KEY_BUSY_LO, 32'h8, 32'h0, "KEY_BUSY of slot 3", 20_000, data);
    read_lines(TEST_BASE + 2 * PAGE_BYTES, 16);
    env.load_key(3, master);
    read_lines(TEST_BASE + 2 * PAGE_BYTES, 128);
  endtask

  // Whole, narrow and partial XTS writes read back, and DRAM holds the ciphertext
  task xts_smoke();
    cie_axi_txn txn;
    xts_keys(1);
    xts_regions(1, 1);
    cie_report::info("unwritten lines decrypt the initial DRAM contents");
    read_lines(TEST_BASE, 8);
    cie_report::info("whole-line writes");
    fill_lines(TEST_BASE, 8);
    read_lines(TEST_BASE, 8);
    for (int line = 0; line < 8; line++) check_ciphertext(line_address(TEST_BASE, line), 0);
    cie_report::info("partial and narrow writes");
    txn = llc.write(random_id(), line_address(TEST_BASE, 2));
    random_strobes(txn, 50);
    void'(llc.write(random_id(), line_address(TEST_BASE, 3) + 8, 4, 2));
    void'(llc.write(random_id(), line_address(TEST_BASE, 4) + 40, 2 * BEATS));
    env.wait_idle();
    read_lines(TEST_BASE, 8);
    expect_counts(24, 11);
  endtask

  // Random XTS and bypass traffic over many key IDs with backpressure
  // A memory faster than the tweak delivers beats before their tweak is ready
  task xts_fast_memory();
    env.dram.latency = 3;
    xts_traffic();
  endtask

  task xts_traffic();
    int unsigned keys = (KEY_IDS < 8) ? KEY_IDS : 8;
    env.cycle_budget = 600_000;
    xts_keys(keys);
    xts_regions(2 * keys, keys);
    backpressure_on();
    cie_report::info($sformatf("random traffic over %0d pages, %0d keys", 4 * keys, keys));
    random_phase(1500, TEST_BASE, 128 * keys, 256, 50, 64);
    cie_report::info("same-line races on four XTS lines");
    random_phase(500, TEST_BASE, 4, 64, 50, 8);
    cie_report::info("one XTS line, whole and narrow accesses");
    random_phase(300, TEST_BASE + 40'h40, 1, 256, 60, 4);
    cie_report::info("read back");
    llc.set_backpressure(100, 100);
    read_lines(TEST_BASE, 128 * keys);
    cie_report::info($sformatf("%0d reads and %0d writes completed", llc.reads_done, llc.writes_done
                     ));
  endtask

  // Zeroize a key under traffic, then reload it and read everything back
  task xts_zeroize_under_load();
    int unsigned lines = 4 * 64;
    env.cycle_budget = 600_000;
    xts_keys(2);
    xts_regions(4, 2, 1'b0);
    fill_lines(TEST_BASE, 2 * lines);
    for (int round = 0; round < 3; round++) begin
      int unsigned delay = $urandom_range(300, 30);
      cie_report::info($sformatf("round %0d, zeroize of key 0 after %0d cycles", round, delay));
      if (round > 0) backpressure_on();
      for (int count = 0; count < 150; count++) begin
        void'(random_burst($urandom_range(1), TEST_BASE, 2 * lines, 64, 8));
      end
      env.wait_cycles(delay);
      env.zeroize_key(0);
      cie_report::info("traffic after the zeroize");
      for (int count = 0; count < 60; count++) begin
        void'(random_burst($urandom_range(1), TEST_BASE, 2 * lines, 64, 8));
      end
      env.wait_idle();
      llc.set_backpressure(100, 100);
      dram.set_backpressure(100, 100);
      cie_report::info("reload key 0 and read back");
      env.load_key(0, masters[0]);
      read_lines(TEST_BASE, 2 * lines);
    end
  endtask

  // Reset under XTS traffic, first-cycle access, then reload the keys and read back
  task xts_reset();
    int unsigned lines = 2 * 64;
    cie_axi_txn  first;
    env.cycle_budget = 600_000;
    xts_keys(2);
    xts_regions(4, 2);
    fill_lines(TEST_BASE, 4 * lines);
    for (int round = 0; round < 3; round++) begin
      int unsigned delay = $urandom_range(300, 20);
      cie_report::info($sformatf("round %0d, reset after %0d cycles", round, delay));
      if (round % 2) backpressure_on();
      for (int count = 0; count < 150; count++) begin
        void'(random_burst($urandom_range(1), TEST_BASE, 4 * lines, 64, 16));
      end
      env.wait_cycles(delay);
      env.assert_reset();
      env.wait_cycles($urandom_range(10, 1));

      // drop what the reset pushed back to the queues, so that this read comes first
      llc.drop_queued();
      first = llc.read(random_id(), line_address(TEST_BASE, $urandom_range(lines - 1)));
      env.release_reset();
      llc.set_backpressure(100, 100);
      dram.set_backpressure(100, 100);
      dram.jitter = 8;
      env.wait_idle();
      cie_report::check(first.accept_cycle == env.release_cycle + 2, $sformatf(
                        "first-cycle AR accepted %0d cycles after the first edge with rst_ni high, expected 2",
                        first.accept_cycle - env.release_cycle
                        ));
      cie_report::info("keys are gone after reset");
      env.reg_expect(REG_KEY_VALID_LO, 32'd0);
      cie_report::info("reload the keys and read back");
      xts_reload(2);
      xts_regions(4, 2);
      read_lines(TEST_BASE, 4 * lines);
    end
  endtask

  // A stuck raw bit during a derivation: cached keys work, new ones wait, then resume
  task health_alarm();
    int unsigned wait_limit = 600;
    bit [31:0] data;
    cie_axi_txn waiting[$];
    int unsigned refused = 0;
    env.cycle_budget = 600_000;
    xts_keys(2);
    env.set_region(0, 32'(TEST_BASE >> PAGE_OFFSET_W), 32'(TEST_BASE >> PAGE_OFFSET_W), POLICY_XTS,
                   8'd0);
    env.set_region(1, 32'(TEST_BASE >> PAGE_OFFSET_W) + 1, 32'(TEST_BASE >> PAGE_OFFSET_W) + 1,
                   POLICY_XTS, 8'd1);
    env.set_region(2, 32'(TEST_BASE >> PAGE_OFFSET_W) + 2, 32'(TEST_BASE >> PAGE_OFFSET_W) + 2,
                   POLICY_XTS, 8'd2);
    env.reg_write(REG_KEY_WAIT_LIMIT, wait_limit);
    env.reg_write(REG_IRQ_ENABLE, 32'h1);
    cie_report::info("key 0 in use before the alarm");
    fill_lines(TEST_BASE, 64);

    cie_report::info("stuck raw bit during the activation of key 2");
    masters[2] = cie_env::random_key();
    env.load_key(2, masters[2], 1'b0);
    cie_entropy::stuck_value = $urandom_range(1);
    cie_entropy::stuck = 1'b1;
    env.poll(REG_STATUS, 32'h4, 32'h4, "health alarm", 20_000, data);
    env.reg_expect(REG_HEALTH_STATUS, 32'h1, 32'h1);
    env.reg_expect(REG_IRQ_STATUS, 32'h1, 32'h1);
    env.reg_expect(REG_STATUS, 32'h18, 32'h18 & ~32'h8);

    cie_report::info("cached key 0 keeps working");
    read_lines(TEST_BASE, 64);
    fill_lines(TEST_BASE, 16);

    cie_report::info("key 1 was never used, so its lines may wait and fail");
    env.regs.key_state[1] = cie_reg_model::KEY_EITHER;
    llc.keep_finished = 1'b1;
    for (int line = 0; line < 8; line++) begin
      void'(llc.read(random_id(16), line_address(TEST_BASE + PAGE_BYTES, line)));
    end
    env.wait_idle();
    foreach (llc.finished[index]) begin
      cie_axi_txn txn = llc.finished[index];
      if (txn.exp_rresp.size() == 0) continue;
      waiting.push_back(txn);
    end
    llc.finished.delete();
    llc.keep_finished = 1'b0;
    env.wait_cycles(2 * wait_limit);
    env.reg_expect(REG_STATUS, 32'h10, 32'h10);
    env.reg_read(REG_FAULT_COUNT, data);
    cie_report::info(
        $sformatf("%0d key-1 reads done, fault log holds %0d entries", waiting.size(), data[4:0]));
    foreach (waiting[index]) begin
      cie_report::check(waiting[index].done_cycle > waiting[index].accept_cycle, "read not timed");
    end
    while (data[4:0] != 0) begin
      bit [31:0] details;
      env.reg_read(REG_FAULT_DATA1, details);
      cie_report::check(details[27:24] == 4'd8 && details[31], $sformatf(
                        "fault log entry %08h during the alarm, expected type 8", details));
      if (details[27:24] == 4'd8) refused++;
      env.reg_write(REG_FAULT_POP, 32'h1);
      env.reg_read(REG_FAULT_COUNT, data);
    end
    cie_report::info($sformatf("%0d reads of key 1 refused at the key-wait limit", refused));

    cie_report::info("clear the alarm and reseed");
    cie_entropy::stuck = 1'b0;
    env.reg_write(REG_HEALTH_CTRL, 32'h1);
    env.reg_write(REG_IRQ_STATUS, 32'h1);
    env.poll(REG_STATUS, 32'hC, 32'h8, "reseed after the alarm clear", 50_000, data);
    env.wait_key(2);
    env.regs.key_state[1] = cie_reg_model::KEY_READY;
    read_lines(TEST_BASE + PAGE_BYTES, 64);
    read_lines(TEST_BASE + 2 * PAGE_BYTES, 64);
    read_lines(TEST_BASE, 64);
  endtask

  // Measurements

  // Streaming bandwidth of one policy: reads, writes and an even mix over distinct lines
  task stream_phases(string policy, addr_t base, int unsigned lines, output real rate[3]);
    string names[3] = '{"reads", "writes", "mix"};
    for (int phase = 0; phase < 3; phase++) begin
      addr_t start_addr = base + addr_t'(phase) * 40'h100_0000;
      longint unsigned start;
      longint unsigned stop;
      for (int line = 0; line < int'(lines); line++) begin
        bit write = (phase == 1) || (phase == 2 && line % 2 == 1);
        bit [AXI_ID_W-1:0] id = AXI_ID_W'(line % 64);
        if (write) void'(llc.write(id, line_address(start_addr, line)));
        else void'(llc.read(id, line_address(start_addr, line)));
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

  // XTS against bypass on the same footprint shape, 20,000 distinct lines per phase
  task perf_xts_bandwidth();
    int unsigned lines = 20_000;
    string names[3] = '{"reads", "writes", "mix"};
    real bypass_rate[3];
    real xts_rate[3];
    addr_t xts_base = TEST_BASE + 40'h1000_0000;
    bit [31:0] first_page = 32'(xts_base >> PAGE_OFFSET_W);
    env.cycle_budget = 3_000_000;
    env.stall_limit = 20_000;
    dram.jitter = 0;
    xts_keys(1);
    env.set_region(0, first_page, first_page + 32'h3FFF, POLICY_XTS, 8'd0);
    stream_phases("bypass", TEST_BASE, lines, bypass_rate);
    stream_phases("XTS", xts_base, lines, xts_rate);
    for (int phase = 0; phase < 3; phase++) begin
      real share = 100.0 * xts_rate[phase] / bypass_rate[phase];
      $display("PERF %s XTS %-6s bandwidth %0.1f%% of bypass (target at least 90%%)", BUILD_NAME,
               names[phase], share);
      cie_report::check(
          share >= 90.0, $sformatf(
          "XTS %s bandwidth %0.1f%% of bypass, below the 90%% target", names[phase], share));
    end
    expect_counts(60_000, 60_000);
  endtask

  // Unloaded read latency through XTS, held to the specification's limit
  task perf_xts_latency();
    xts_keys(1);
    xts_regions(1, 1, 1'b0);
    read_latency("XTS", TEST_BASE, 128, 64, XTS_READ_LATENCY_LIMIT);
    expect_counts(64, 0);
  endtask

  // Region lookup

  line_addr_t probe_lines[$];
  bit probe_reaches[$];
  int unsigned probe_before[$];
  cie_axi_txn probe_txns[$];

  function addr_t page_address(bit [31:0] page);
    return addr_t'(page) << PAGE_OFFSET_W;
  endfunction

  // Queue a read and a full-line write of one line, noting whether memory must see them
  function void probe_line(addr_t address, bit reaches);
    line_addr_t line = line_of(address);
    probe_lines.push_back(line);
    probe_reaches.push_back(reaches);
    probe_before.push_back(dram.accesses(line));
    probe_txns.push_back(llc.read(random_id(), address));
    probe_txns.push_back(llc.write(random_id(), address));
  endfunction

  function void probe_page(bit [31:0] page, bit reaches);
    probe_line(page_address(page), reaches);
    probe_line(page_address(page) + PAGE_BYTES - LINE_BYTES, reaches);
  endfunction

  // Wait for the probes, then check memory traffic and the expected responses
  task check_probes(string step);
    bit [1:0] intended;
    int unsigned reaching = 0;
    env.wait_idle();
    foreach (probe_reaches[index]) reaching += probe_reaches[index];
    cie_report::info(
        $sformatf("%s: %0d of %0d probed lines reach memory", step, reaching, probe_lines.size()));
    foreach (probe_lines[index]) begin
      bit touched = dram.accesses(probe_lines[index]) != probe_before[index];
      cie_report::check(touched == probe_reaches[index], $sformatf(
                        "%s: line %010h %s memory",
                        step,
                        addr_t'(probe_lines[index]) << LINE_OFFSET_W,
                        probe_reaches[index] ? "never reached" : "reached"
                        ));
    end
    foreach (probe_txns[index]) begin
      cie_axi_txn txn = probe_txns[index];
      intended = probe_reaches[index/2] ? AXI_RESP_OKAY : AXI_RESP_SLVERR;
      cie_report::check((txn.write ? txn.exp_bresp : txn.exp_rresp[0]) == intended, $sformatf(
                        "%s: %s expected %s by the register shadow",
                        step,
                        txn.describe(),
                        resp_name(
                            txn.write ? txn.exp_bresp : txn.exp_rresp[0]
                        )
                        ));
    end
    probe_lines.delete();
    probe_reaches.delete();
    probe_before.delete();
    probe_txns.delete();
  endtask

  task region_lookup();
    bit [31:0] base = 32'(TEST_BASE >> PAGE_OFFSET_W);
    bit [31:0] window = base + 128;
    int unsigned middle = REGIONS / 2;
    longint unsigned reads_before;
    longint unsigned writes_before;
    bit [1:0] defaults[3] = '{POLICY_XTS, POLICY_CTR, POLICY_RESERVED};
    bit [APB_ADDR_W-1:0] region_six_cfg = REG_REGION_BASE + 6 * REG_REGION_STRIDE + 8;
    bit [31:0] edges[$];

    cie_report::info("unmatched lines under default policy XTS");
    env.reg_write(REG_DEFAULT_POLICY, {16'd0, 8'(KEY_IDS - 1), 6'd0, POLICY_XTS});
    reads_before  = dram.read_count;
    writes_before = dram.write_count;
    for (int page = 0; page < 3; page++) probe_page(base + page, 1'b0);
    void'(llc.read(random_id(), page_address(base) + 40'h88, 24, 2));
    void'(llc.write(random_id(), page_address(base + 1) - 2 * LINE_BYTES, 4 * BEATS));
    check_probes("default XTS");
    cie_report::check(dram.read_count == reads_before && dram.write_count == writes_before,
                      $sformatf(
                      "unmatched lines made %0d memory reads and %0d writes",
                      dram.read_count - reads_before,
                      dram.write_count - writes_before
                      ));

    cie_report::info("first and last page of bypass regions");
    env.set_region(0, base + 4, base + 7, POLICY_BYPASS, 8'd0);
    env.set_region(REGIONS - 1, base + 12, base + 12, POLICY_BYPASS, 8'd1);
    env.set_region(1, base + 21, base + 20, POLICY_BYPASS, 8'd2);
    env.set_region(middle, 32'h7FF_FFFE, 32'h800_0001, POLICY_BYPASS, 8'd3);
    env.set_region(middle + 1, 32'hFFF_FFF0, 32'hFFF_FFFF, POLICY_BYPASS, 8'd4);
    probe_page(base + 3, 1'b0);
    probe_page(base + 4, 1'b1);
    probe_page(base + 5, 1'b1);
    probe_page(base + 7, 1'b1);
    probe_page(base + 8, 1'b0);
    probe_page(base + 11, 1'b0);
    probe_page(base + 12, 1'b1);
    probe_page(base + 13, 1'b0);
    probe_page(base + 20, 1'b0);
    probe_page(base + 21, 1'b0);
    probe_page(32'h7FF_FFFD, 1'b0);
    probe_page(32'h7FF_FFFE, 1'b1);
    probe_page(32'h800_0001, 1'b1);
    probe_page(32'h800_0002, 1'b0);
    probe_page(32'hFFF_FFEF, 1'b0);
    probe_page(32'hFFF_FFF0, 1'b1);
    probe_page(32'hFFF_FFFF, 1'b1);
    check_probes("region bounds");

    cie_report::info("bursts across region bounds");
    void'(llc.read(random_id(), page_address(base + 4) - 2 * LINE_BYTES, 4 * BEATS));
    void'(llc.write(random_id(), page_address(base + 4) - 2 * LINE_BYTES, 4 * BEATS));
    void'(llc.write(random_id(), page_address(base + 8) - 2 * LINE_BYTES, 4 * BEATS));
    void'(llc.read(random_id(), page_address(base + 8) - 2 * LINE_BYTES, 4 * BEATS));
    void'(llc.read(random_id(), page_address(base + 8) - 40'h30, 40, 2));
    env.wait_idle();

    cie_report::info("overlapping regions, the lowest number decides");
    env.set_region(2, base + 32, base + 39, POLICY_BYPASS, 8'd0);
    env.set_region(5, base + 36, base + 43, POLICY_XTS, 8'd0);
    env.set_region(3, base + 50, base + 53, POLICY_XTS, 8'd0);
    env.set_region(6, base + 48, base + 57, POLICY_BYPASS, 8'd0);
    env.set_region(4, base + 80, base + 83, POLICY_XTS, 8'd0);
    env.set_region(REGIONS - 2, base + 78, base + 85, POLICY_BYPASS, 8'd0);
    probe_page(base + 36, 1'b1);
    probe_page(base + 39, 1'b1);
    probe_page(base + 40, 1'b0);
    probe_page(base + 43, 1'b0);
    probe_page(base + 44, 1'b0);
    probe_page(base + 49, 1'b1);
    probe_page(base + 50, 1'b0);
    probe_page(base + 53, 1'b0);
    probe_page(base + 54, 1'b1);
    probe_page(base + 57, 1'b1);
    probe_page(base + 58, 1'b0);
    probe_page(base + 79, 1'b1);
    probe_page(base + 80, 1'b0);
    probe_page(base + 83, 1'b0);
    probe_page(base + 84, 1'b1);
    check_probes("overlapping regions");

    cie_report::info("disabled regions are ignored");
    env.set_region(1, base + 48, base + 57, POLICY_XTS, 8'd0, 1'b0);
    env.set_region(7, base + 64, base + 67, POLICY_BYPASS, 8'd0, 1'b0);
    probe_page(base + 48, 1'b1);
    probe_page(base + 57, 1'b1);
    probe_page(base + 64, 1'b0);
    probe_page(base + 67, 1'b0);
    check_probes("disabled regions");

    cie_report::info("an enabled region refuses changes");
    env.reg_write(REG_REGION_BASE, base + 5, 1'b1);
    env.reg_write(REG_REGION_BASE + 4, base + 9, 1'b1);
    env.reg_write(REG_REGION_BASE + 8, cie_env::region_cfg(POLICY_XTS, 8'd0, 1'b1), 1'b1);
    env.reg_expect(REG_REGION_BASE, base + 4);
    env.reg_expect(REG_REGION_BASE + 4, base + 7);
    probe_page(base + 4, 1'b1);
    probe_page(base + 7, 1'b1);
    probe_page(base + 8, 1'b0);
    probe_page(base + 9, 1'b0);
    check_probes("refused region writes");

    cie_report::info("regions rewritten after disabling");
    env.reg_write(REG_REGION_BASE + 8, cie_env::region_cfg(POLICY_BYPASS, 8'd0, 1'b0));
    probe_page(base + 4, 1'b0);
    check_probes("region 0 disabled");
    env.reg_write(REG_REGION_BASE, base + 70);
    env.reg_write(REG_REGION_BASE + 4, base + 71);
    env.reg_write(REG_REGION_BASE + 8, cie_env::region_cfg(POLICY_BYPASS, 8'd0, 1'b1));
    probe_page(base + 4, 1'b0);
    probe_page(base + 7, 1'b0);
    probe_page(base + 69, 1'b0);
    probe_page(base + 70, 1'b1);
    probe_page(base + 71, 1'b1);
    probe_page(base + 72, 1'b0);
    check_probes("region 0 moved");
    env.reg_write(region_six_cfg, cie_env::region_cfg(POLICY_XTS, 8'd2, 1'b0));
    env.reg_expect(region_six_cfg, cie_env::region_cfg(POLICY_XTS, 8'd2, 1'b0));
    env.reg_write(region_six_cfg, cie_env::region_cfg(POLICY_XTS, 8'd2, 1'b1));
    probe_page(base + 48, 1'b0);
    probe_page(base + 57, 1'b0);
    check_probes("region 6 turned to XTS");
    env.set_region(6, base + 48, base + 57, POLICY_BYPASS, 8'd0);
    env.set_region(3, base + 50, base + 53, POLICY_BYPASS, 8'd0);
    probe_page(base + 47, 1'b0);
    probe_page(base + 48, 1'b1);
    probe_page(base + 51, 1'b1);
    probe_page(base + 57, 1'b1);
    check_probes("regions 3 and 6 back to bypass");

    cie_report::info("default policy counter mode and reserved");
    env.reg_write(REG_DEFAULT_POLICY, {16'd0, 8'd0, 6'd0, POLICY_CTR});
    probe_page(base + 69, 1'b0);
    probe_page(base + 70, 1'b1);
    probe_page(base + 72, 1'b0);
    check_probes("default counter mode, window disabled");
    env.set_area(REG_PROT_BASE_LO, TEST_BASE & ~((addr_t'(1) << PROT_WINDOW_LOG2) - 1), 1'b1);
    probe_page(base + 69, 1'b0);
    probe_page(base + 71, 1'b1);
    probe_page(base + 72, 1'b0);
    check_probes("default counter mode, window enabled");
    env.reg_write(REG_DEFAULT_POLICY, {16'd0, 8'd1, 6'd0, POLICY_RESERVED});
    probe_page(base + 69, 1'b0);
    probe_page(base + 70, 1'b1);
    probe_page(base + 72, 1'b0);
    check_probes("default reserved");

    // Random tables reuse every region on a small page window, so most pages see overlaps
    for (int round = 0; round < 4; round++) begin
      bit [1:0] fallback = defaults[$urandom_range(2)];
      cie_report::info($sformatf("random region table %0d, default policy %0d", round, fallback));
      env.reg_write(REG_DEFAULT_POLICY, {16'd0, 8'(KEY_IDS - 1), 6'd0, fallback});
      for (int region = 0; region < REGIONS; region++) begin
        bit [31:0] first = window + $urandom_range(23);
        bit [31:0] last = first + $urandom_range(6) - 1;
        bit [ 1:0] policy = ($urandom_range(1) == 0) ? POLICY_BYPASS : 2'($urandom_range(3));
        env.set_region(region, first, last, policy, 8'($urandom_range(KEY_IDS - 1)),
                       ($urandom_range(9) < 7));
      end
      for (int page = -1; page <= 24; page++) begin
        line_addr_t first_line = line_of(page_address(window + page));
        line_addr_t last_line = line_of(page_address(window + page) + PAGE_BYTES - LINE_BYTES);
        probe_line(page_address(window + page), !regs_refused(first_line));
        probe_line(page_address(window + page) + PAGE_BYTES - LINE_BYTES, !regs_refused(last_line));
      end
      check_probes($sformatf("random table %0d", round));
    end

    // Bounds that differ from their neighbours in high or low page bits alone
    for (int round = 0; round < 3; round++) begin
      bit [31:0] anchor = 32'h100 + $urandom_range(32'hFFF_FC00);
      cie_report::info($sformatf("region bounds spread around page %07h", anchor));
      if (round == 2) backpressure_on();
      for (int region = 0; region < REGIONS; region++) begin
        bit [31:0] first = anchor + $urandom_range(255) - 128;
        bit [31:0] last = first + (32'd1 << $urandom_range(4)) - 1;
        if ($urandom_range(1)) begin
          first = anchor ^ (32'd1 << $urandom_range(27));
          last  = first | ((32'd1 << $urandom_range(20)) - 1);
        end
        first &= 32'hFFF_FFFF;
        last &= 32'hFFF_FFFF;
        env.set_region(region, first, last, ($urandom_range(2) == 0) ? POLICY_XTS : POLICY_BYPASS,
                       8'd0, ($urandom_range(9) < 8));
        edges.push_back((first - 1) & 32'hFFF_FFFF);
        edges.push_back(first);
        edges.push_back(last);
        edges.push_back((last + 1) & 32'hFFF_FFFF);
      end
      foreach (edges[index]) begin
        probe_line(page_address(edges[index]), !regs_refused(line_of(page_address(edges[index]))));
      end
      edges.delete();
      check_probes($sformatf("spread bounds round %0d", round));
    end
    llc.set_backpressure(100, 100);
    dram.set_backpressure(100, 100);

    cie_report::info("a metadata area under a bypass region");
    env.set_area(REG_CTR_BASE_LO, CTR_AREA, 1'b1);
    env.set_region($urandom_range(REGIONS - 1), 32'(CTR_AREA >> PAGE_OFFSET_W) - 2,
                   32'(CTR_AREA >> PAGE_OFFSET_W) + 2, POLICY_BYPASS, 8'd0);
    probe_page(32'(CTR_AREA >> PAGE_OFFSET_W) - 2, 1'b1);
    probe_page(32'(CTR_AREA >> PAGE_OFFSET_W) - 1, 1'b1);
    probe_page(32'(CTR_AREA >> PAGE_OFFSET_W), 1'b0);
    probe_page(32'(CTR_AREA >> PAGE_OFFSET_W) + 2, 1'b0);
    check_probes("metadata area under a bypass region");

    // A reset clears the table and the default policy, so the first requests pass
    cie_report::info("lookups right after a reset");
    env.set_region(0, base, base + 3, POLICY_XTS, 8'd0);
    env.assert_reset();
    env.wait_cycles(3);
    probe_page(base, 1'b1);
    probe_page(base + 3, 1'b1);
    probe_page(base + 200, 1'b1);
    env.release_reset();
    check_probes("after reset");
  endtask

  function bit regs_refused(line_addr_t line);
    return env.regs.refused(line);
  endfunction

  // Key commands

  localparam bit [1:0] KEY_OP_LOAD = 2'd1;
  localparam bit [1:0] KEY_OP_ZEROIZE = 2'd2;
  localparam bit [31:0] STATUS_TREE_READY = 32'h01;
  localparam bit [31:0] STATUS_TREE_FAILED = 32'h02;
  localparam bit [31:0] STATUS_STARTUP_DONE = 32'h08;
  localparam bit [31:0] STATUS_KEY_BUSY = 32'h10;
  localparam bit [31:0] STATUS_TREE_INIT_BUSY = 32'h20;

  function bit [31:0] key_command(bit [1:0] operation, int unsigned slot);
    return {22'd0, operation, 8'(slot)};
  endfunction

  // Poll a register until the masked value appears or the cycles run out
  task expect_within(bit [APB_ADDR_W-1:0] address, bit [31:0] expected, bit [31:0] mask,
                     int unsigned cycles);
    bit [31:0] data;
    longint unsigned deadline = now_cycle() + cycles;
    do
      env.reg_read(address, data);
    while ((data & mask) != (expected & mask) && now_cycle() < deadline);
    cie_report::check((data & mask) == (expected & mask), $sformatf(
                      "register %03h reads %08h after %0d cycles, expected %08h (mask %08h)",
                      address,
                      data,
                      cycles,
                      expected,
                      mask
                      ));
  endtask

  task expect_no_keys();
    env.reg_expect(REG_KEY_VALID_LO, 32'd0);
    env.reg_expect(REG_KEY_VALID_HI, 32'd0);
    env.reg_expect(REG_KEY_CTR_VALID_LO, 32'd0);
    env.reg_expect(REG_KEY_CTR_VALID_HI, 32'd0);
    env.reg_expect(REG_KEY_LOCKED_LO, 32'd0);
    env.reg_expect(REG_KEY_LOCKED_HI, 32'd0);
  endtask

  task key_cmd_refusals();
    int unsigned slot_width = $clog2(KEY_IDS + 1);
    int unsigned edge_slots[3] = '{0, KEY_IDS - 1, KEY_IDS};
    int unsigned bad_slots[$];
    int unsigned data_slots[$];
    bit [31:0] status;
    bit [31:0] quiet_status = STATUS_TREE_READY | STATUS_TREE_FAILED | STATUS_STARTUP_DONE |
        STATUS_KEY_BUSY | STATUS_TREE_INIT_BUSY;

    // Slow the sampling so that the DRBG stays unseeded and no tree initialization can end
    cie_report::info("reset state of the key registers");
    env.reg_write(REG_ENTROPY_CFG, 32'h0000_08FF);
    env.reg_expect(REG_KEY_STATUS, 32'd0);
    env.reg_expect(REG_STATUS, 32'd0, quiet_status);
    expect_no_keys();
    env.reg_expect(REG_KEY_BUSY_LO, 32'd0);
    env.reg_expect(REG_KEY_BUSY_HI, 32'd0);

    cie_report::info("operations 0 and 3 are refused");
    foreach (edge_slots[index]) begin
      env.reg_write(REG_KEY_CMD, key_command(2'd0, edge_slots[index]), 1'b1);
      env.reg_write(REG_KEY_CMD, key_command(2'd3, edge_slots[index]), 1'b1);
    end

    // Slots that alias a data slot or the tree slot when cut to the slot width are included
    cie_report::info("slots above the tree key slot are refused");
    bad_slots = '{KEY_IDS + 1, KEY_IDS + 2, 2 * KEY_IDS, 2 * KEY_IDS + 1, 255};
    bad_slots.push_back(1 << slot_width);
    bad_slots.push_back((1 << slot_width) + KEY_IDS);
    foreach (bad_slots[index]) begin
      env.reg_write(REG_KEY_CMD, key_command(KEY_OP_LOAD, bad_slots[index]), 1'b1);
      env.reg_write(REG_KEY_CMD, key_command(KEY_OP_ZEROIZE, bad_slots[index]), 1'b1);
    end

    cie_report::info("tree key LOAD before the tree is ready is refused");
    env.reg_write(REG_KEY_CMD, key_command(KEY_OP_LOAD, KEY_IDS), 1'b1);

    // A command byte without its strobe is taken as zero
    cie_report::info("command bytes without strobes");
    env.reg_write(REG_KEY_CMD, key_command(KEY_OP_ZEROIZE, 0), 1'b1, 4'b0001);
    env.reg_write(REG_KEY_CMD, key_command(KEY_OP_ZEROIZE, KEY_IDS - 1), 1'b1, 4'b1101);
    env.reg_write(REG_KEY_CMD, key_command(KEY_OP_LOAD, KEY_IDS), 1'b1, 4'b0000);

    cie_report::info("nothing changed after the refusals");
    env.reg_expect(REG_KEY_STATUS, 32'd0);
    env.reg_expect(REG_STATUS, 32'd0, quiet_status);
    env.reg_expect(REG_KEY_CMD, 32'd0);
    env.reg_expect(REG_IRQ_STATUS, 32'd0, 32'h1E);
    env.reg_expect(REG_FAULT_COUNT, 32'd0);
    expect_no_keys();

    cie_report::info("data slot zeroize is accepted");
    data_slots = '{0, KEY_IDS - 1, $urandom_range(KEY_IDS - 2, 1)};
    foreach (data_slots[index]) begin
      env.reg_write(REG_KEY_CMD, key_command(KEY_OP_ZEROIZE, data_slots[index]));
    end
    env.reg_write(REG_KEY_CMD, key_command(KEY_OP_ZEROIZE, 255), 1'b0, 4'b0010);
    env.reg_write(REG_KEY_CMD, 32'hFFFF_FE00 | 32'(KEY_IDS - 1));
    expect_within(REG_KEY_BUSY_LO, 32'd0, '1, 2000);
    expect_within(REG_KEY_BUSY_HI, 32'd0, '1, 2000);
    expect_no_keys();
    env.reg_expect(REG_KEY_STATUS, 32'd0);
    env.reg_expect(REG_STATUS, 32'd0, quiet_status);
    env.reg_write(REG_KEY_CMD, key_command(KEY_OP_LOAD, KEY_IDS), 1'b1);
    env.reg_write(REG_KEY_CMD, key_command(2'd3, 0), 1'b1);

    cie_report::info("tree key LOAD with the metadata areas set is still refused");
    env.set_area(REG_CTR_BASE_LO, CTR_AREA, 1'b1);
    env.set_area(REG_TAG_BASE_LO, TAG_AREA, 1'b1);
    env.set_area(REG_TREE_BASE_LO, TREE_AREA, 1'b1);
    env.set_area(REG_PROT_BASE_LO, PROT_WINDOW, 1'b1);
    env.reg_write(REG_KEY_CMD, key_command(KEY_OP_LOAD, KEY_IDS), 1'b1);
    env.reg_expect(REG_STATUS, 32'd0, quiet_status);

    cie_report::info("tree slot zeroize is accepted");
    env.reg_write(REG_KEY_CMD, key_command(KEY_OP_ZEROIZE, KEY_IDS));
    env.reg_write(REG_KEY_CMD, key_command(KEY_OP_LOAD, KEY_IDS), 1'b1);
    env.reg_write(REG_KEY_CMD, key_command(KEY_OP_LOAD, KEY_IDS + 1), 1'b1);
    expect_within(REG_KEY_STATUS, 32'd0, '1, 2000);
    expect_no_keys();

    cie_report::info("bypass traffic during the tree initialization");
    bypass_smoke_repeat();

    cie_report::info("tree slot zeroize again");
    env.reg_write(REG_KEY_CMD, key_command(KEY_OP_ZEROIZE, KEY_IDS));
    expect_within(REG_KEY_STATUS, 32'd0, '1, 2000);
    env.reg_expect(REG_IRQ_STATUS, 32'd0, 32'h1E);
    env.reg_expect(REG_FAULT_COUNT, 32'd0);

  endtask

  // A tree slot zeroize starts a tree initialization, which waits for its epoch while the DRBG is unseeded
  task tree_slot_zeroize_starts_init();
    bit [31:0] status;

    cie_report::info("tree slot zeroize with the DRBG held unseeded");
    env.reg_write(REG_ENTROPY_CFG, 32'h0000_08FF);
    env.set_area(REG_CTR_BASE_LO, CTR_AREA, 1'b1);
    env.set_area(REG_TAG_BASE_LO, TAG_AREA, 1'b1);
    env.set_area(REG_TREE_BASE_LO, TREE_AREA, 1'b1);
    env.set_area(REG_PROT_BASE_LO, PROT_WINDOW, 1'b1);
    env.reg_write(REG_KEY_CMD, key_command(KEY_OP_ZEROIZE, KEY_IDS));
    expect_within(REG_KEY_STATUS, 32'd0, '1, 2000);

    cie_report::info("tree initialization waits for its epoch");
    env.reg_read(REG_STATUS, status);
    cie_report::check((status & (STATUS_STARTUP_DONE | STATUS_TREE_READY)) == 0, $sformatf(
                      "STATUS %08h: startup_done or tree_ready set with the DRBG unseeded", status
                      ));
    cie_report::check((status & (STATUS_KEY_BUSY | STATUS_TREE_FAILED)) == 0, $sformatf(
                      "STATUS %08h: key_busy or tree_failed set with no LOAD run", status));
    cie_report::check((status & STATUS_TREE_INIT_BUSY) != 0, $sformatf(
                      "STATUS %08h: tree_init_busy clear after a tree slot zeroize", status));
    tree_slot_init_completes();
  endtask

  // Read latency

  localparam int unsigned XTS_READ_LATENCY_LIMIT = 16;

  // Unloaded single-line reads, from the last memory R beat of a line to its last LLC R beat.
  // A limit of zero prints the figure without a check.
  task read_latency(string mode, addr_t base, int unsigned lines, int unsigned samples,
                    int unsigned limit);
    longint unsigned total = 0;
    longint unsigned best = '1;
    longint unsigned worst = 0;
    bit fetched;
    dram.jitter = 0;
    for (int index = 0; index < int'(samples); index++) begin
      cie_axi_txn txn = llc.read(random_id(), line_address(base, (index * 7) % lines));
      line_addr_t line = line_of(txn.addr);
      longint unsigned latency;
      env.wait_idle();
      fetched = dram.last_rbeat_cycle.exists(line) &&
          dram.last_rbeat_cycle[line] > txn.accept_cycle;
      cie_report::check(fetched, $sformatf("%s read of line %09h made no memory read", mode, line));
      latency = txn.done_cycle - dram.last_rbeat_cycle[line];
      total += latency;
      if (latency > worst) worst = latency;
      if (latency < best) best = latency;
    end
    $display("PERF %s %s read latency: min %0d, mean %0.1f, max %0d cycles over %0d reads (%s)",
             BUILD_NAME, mode, best, real'(total) / samples, worst, samples,
             (limit > 0) ? $sformatf("limit %0d", limit) : "no limit");
    if (limit > 0) begin
      cie_report::check(
          worst <= limit, $sformatf(
          "%s read latency reaches %0d cycles, above the specification's %0d", mode, worst, limit));
    end
  endtask

  // Mixed return paths

  localparam int unsigned MIX_KINDS = 4;
  localparam int unsigned MIX_BYPASS_READ = 0;
  localparam int unsigned MIX_XTS_READ = 1;
  localparam int unsigned MIX_XTS_WRITE = 2;
  localparam int unsigned MIX_XTS_PARTIAL = 3;
  localparam int unsigned MIX_MIN_RUNS = 500;
  localparam int unsigned MIX_MIN_CROWDED = 500;

  string mix_names[MIX_KINDS] = '{
      "bypass read",
      "XTS read",
      "whole XTS write",
      "partial XTS write"
  };
  int unsigned mix_runs[MIX_KINDS];
  longint unsigned mix_rbeats;
  longint unsigned mix_reads;
  longint unsigned mix_writes;

  // Page pair 2k holds XTS lines under key k, page pair 2k + 1 bypass lines
  task mixed_regions(int unsigned keys);
    bit [31:0] page = 32'(TEST_BASE >> PAGE_OFFSET_W);
    for (int region = 0; region < int'(2 * keys); region++) begin
      env.set_region(region, page + 2 * region, page + 2 * region + 1,
                     (region % 2 == 0) ? POLICY_XTS : POLICY_BYPASS, 8'(region / 2));
    end
  endtask

  // Count the line runs of a burst by kind, and the R beats it returns
  function void count_mixed(cie_axi_txn txn);
    line_mask_t written[line_addr_t];
    line_addr_t touched[$];
    txn.lines(touched);
    if (!txn.write) begin
      mix_reads++;
      mix_rbeats += txn.beats();
      foreach (touched[index]) begin
        if (env.regs.xts(touched[index])) mix_runs[MIX_XTS_READ]++;
        else mix_runs[MIX_BYPASS_READ]++;
      end
      return;
    end
    mix_writes++;
    foreach (touched[index]) written[touched[index]] = '0;
    foreach (txn.beat_addr[beat]) begin
      line_addr_t line = line_of(txn.beat_addr[beat]);
      strb_t lanes = txn.wstrb[beat] & txn.beat_lanes[beat];
      written[line] |= line_mask_t'(lanes) << (chunk_of(txn.beat_addr[beat]) * STRB_W);
    end
    foreach (written[line]) begin
      if (written[line] == '1) mix_runs[MIX_XTS_WRITE]++;
      else mix_runs[MIX_XTS_PARTIAL]++;
    end
  endfunction

  // A read anywhere in the footprint, or a whole or partial write inside an XTS page pair
  function void mixed_burst(int unsigned keys, int unsigned ids);
    int unsigned pair_lines = 2 * PAGE_BYTES / LINE_BYTES;
    int unsigned lines = $urandom_range(4, 1);
    int unsigned shape = $urandom_range(3);
    int unsigned narrow_beats = $urandom_range(8, 1);
    int unsigned narrow_size = $urandom_range(BEAT_SIZE - 1);
    addr_t offset = addr_t'($urandom_range(LINE_BYTES - 1));
    bit [AXI_ID_W-1:0] id = random_id(ids);
    cie_axi_txn txn;
    if ($urandom_range(99) < 60) begin
      addr_t addr = line_address(TEST_BASE, $urandom_range(2 * keys * pair_lines - 5));
      if (shape == 0) txn = llc.read(id, addr + offset, narrow_beats, narrow_size);
      else txn = llc.read(id, addr, lines * BEATS);
    end else begin
      int unsigned pair = $urandom_range(keys - 1);
      addr_t addr = line_address(TEST_BASE, 2 * pair * pair_lines + $urandom_range(pair_lines - 5));
      if (shape == 0) begin
        txn = llc.write(id, addr + offset, narrow_beats, narrow_size);
      end else begin
        txn = llc.write(id, addr, lines * BEATS);
        if (shape == 1) random_strobes(txn, 70);
      end
    end
    count_mixed(txn);
  endfunction

  task mixed_phase(string name, int unsigned bursts, int unsigned keys, int unsigned ids);
    cie_report::info($sformatf("%s, %0d bursts over %0d IDs", name, bursts, ids));
    for (int count = 0; count < int'(bursts); count++) begin
      mixed_burst(keys, ids);
      // keep enough queued that the trackers stay full
      while (llc.ar_queue.size() + llc.aw_queue.size() > 32) env.wait_cycles(1);
    end
    env.wait_idle();
  endtask

  // Cycles with a memory W beat in which read lines of both policies have also landed
  // within the window
  function int unsigned crowded_cycles(int unsigned window);
    longint unsigned last_bypass = 0;
    longint unsigned last_xts = 0;
    bit bypass_seen = 1'b0;
    bit xts_seen = 1'b0;
    int unsigned crowded = 0;
    int index = 0;
    while (index < dram.beat_log.size()) begin
      longint unsigned cycle = dram.beat_log[index].cycle;
      bit write_seen = 1'b0;
      while (index < dram.beat_log.size() && dram.beat_log[index].cycle == cycle) begin
        if (dram.beat_log[index].write) begin
          write_seen = 1'b1;
        end else if (env.regs.xts(dram.beat_log[index].line)) begin
          last_xts = cycle;
          xts_seen = 1'b1;
        end else begin
          last_bypass = cycle;
          bypass_seen = 1'b1;
        end
        index++;
      end
      if (write_seen && bypass_seen && xts_seen && cycle < last_bypass + window &&
          cycle < last_xts + window) begin
        crowded++;
      end
    end
    return crowded;
  endfunction

  // Bypass reads, XTS reads and XTS writes to many lines and IDs, under random memory timing
  task mixed_return_paths();
    int unsigned keys = 4;
    int unsigned footprint = 4 * keys * PAGE_BYTES / LINE_BYTES;
    int unsigned rbeats_before;
    int unsigned wbeats_before;
    int unsigned responses_before;
    longint unsigned writes_before;
    longint unsigned memory_writes;
    int unsigned write_runs;
    int unsigned crowded;

    env.cycle_budget = 1_500_000;
    foreach (mix_runs[kind]) mix_runs[kind] = 0;
    mix_rbeats = 0;
    mix_reads  = 0;
    mix_writes = 0;
    xts_keys(keys);
    mixed_regions(keys);
    dram.keep_beats = 1'b1;
    env.wait_cycles(4);
    rbeats_before = cie_scoreboard_totals::rbeats;
    wbeats_before = cie_scoreboard_totals::mem_wbeats;
    responses_before = cie_scoreboard_totals::responses;
    writes_before = dram.write_count;

    dram.jitter = 40;
    llc.set_backpressure(70, 100);
    mixed_phase("memory jitter, LLC R and B backpressure", 2000, keys, 64);
    dram.jitter = 60;
    dram.set_backpressure(80, 85);
    llc.set_backpressure(40, 90);
    mixed_phase("backpressure on every channel", 1200, keys, 256);
    dram.jitter = 12;
    dram.set_backpressure(100, 100);
    llc.set_backpressure(100, 100);
    mixed_phase("dense returns, no backpressure", 2000, keys, 64);

    // check the mix before the read-back adds plain reads
    write_runs = mix_runs[MIX_XTS_WRITE] + mix_runs[MIX_XTS_PARTIAL];
    for (int kind = 0; kind < int'(MIX_KINDS); kind++) begin
      cie_report::info($sformatf("%0d %s runs", mix_runs[kind], mix_names[kind]));
      cie_report::check(
          mix_runs[kind] >= MIX_MIN_RUNS, $sformatf(
          "%0d %s runs, expected at least %0d", mix_runs[kind], mix_names[kind], MIX_MIN_RUNS));
    end
    crowded = crowded_cycles(XTS_READ_LATENCY_LIMIT);
    cie_report::info($sformatf(
                     "%0d cycles with a memory W beat and bypass and XTS lines landed within %0d cycles",
                     crowded,
                     XTS_READ_LATENCY_LIMIT
                     ));
    cie_report::check(crowded >= MIX_MIN_CROWDED, $sformatf(
                      "%0d crowded cycles, expected at least %0d", crowded, MIX_MIN_CROWDED));
    cie_report::info($sformatf(
                     "memory returned %0d reads ahead of older ones, %0d B ahead of older ones, %0d interleaved R beats",
                     dram.reads_passed,
                     dram.bresps_passed,
                     dram.interleaved_beats
                     ));
    cie_report::check(dram.reads_passed > 0 && dram.bresps_passed > 0,
                      "memory returned every read and write in issue order");
    if (BEATS > 1) begin
      cie_report::check(dram.interleaved_beats > 0, "memory never interleaved R beats across IDs");
    end

    cie_report::info("read back the footprint");
    dram.keep_beats = 1'b0;
    for (int line = 0; line < int'(footprint); line += 4) begin
      count_mixed(llc.read(random_id(64), line_address(TEST_BASE, line), 4 * BEATS));
    end
    env.wait_idle();
    env.wait_cycles(4);

    // every R beat, memory write and response went through the scoreboard
    memory_writes = dram.write_count - writes_before;
    cie_report::info($sformatf(
                     "scoreboard took %0d R beats, %0d memory W beats and %0d responses",
                     cie_scoreboard_totals::rbeats - rbeats_before,
                     cie_scoreboard_totals::mem_wbeats - wbeats_before,
                     cie_scoreboard_totals::responses - responses_before
                     ));
    expect_counts(mix_reads, mix_writes);
    cie_report::check(cie_scoreboard_totals::rbeats - rbeats_before == mix_rbeats, $sformatf(
                      "scoreboard took %0d R beats, expected %0d",
                      cie_scoreboard_totals::rbeats - rbeats_before,
                      mix_rbeats
                      ));
    cie_report::check(cie_scoreboard_totals::mem_wbeats - wbeats_before == BEATS * memory_writes,
                      $sformatf(
                      "scoreboard took %0d memory W beats for %0d line writes",
                      cie_scoreboard_totals::mem_wbeats - wbeats_before,
                      memory_writes
                      ));
    cie_report::check(cie_scoreboard_totals::responses - responses_before == mix_reads + mix_writes,
                      $sformatf(
                      "scoreboard took %0d responses for %0d bursts",
                      cie_scoreboard_totals::responses - responses_before,
                      mix_reads + mix_writes
                      ));
    cie_report::check(
        memory_writes == write_runs, $sformatf(
        "memory took %0d line writes for %0d XTS write runs", memory_writes, write_runs));
  endtask

  // Zeroize during activation and derivation

  typedef enum bit [1:0] {
    OUTCOME_OKAY,
    OUTCOME_SLVERR,
    OUTCOME_REFUSED,
    OUTCOME_EITHER
  } outcome_e;

  // IDs below this limit are watched one request at a time, the others carry background reads
  localparam int unsigned WATCH_IDS = 192;

  cie_axi_txn watched[$];
  outcome_e watched_outcome[$];
  line_t watched_before[$];
  int unsigned watched_touches[$];
  int unsigned next_watch_id;
  bit [1:0] answer[int unsigned];
  bit [1:0] read_answer[int unsigned];

  // outcome totals of the test
  int unsigned total_expected_okay;
  int unsigned total_expected_slverr;
  int unsigned total_open;
  int unsigned total_okay;
  int unsigned total_slverr;

  // Record the response of every AXI ID, the worst beat for a read
  task watch_responses();
    forever begin
      @(posedge llc.vif.clk);
      if (!llc.vif.rst_n) continue;
      if (llc.vif.rvalid && llc.vif.rready) begin
        int unsigned id = int'(llc.vif.rid);
        if (!read_answer.exists(id) || llc.vif.rresp != AXI_RESP_OKAY) begin
          read_answer[id] = llc.vif.rresp;
        end
        if (llc.vif.rlast) begin
          answer[id] = read_answer[id];
          read_answer.delete(id);
        end
      end
      if (llc.vif.bvalid && llc.vif.bready) answer[int'(llc.vif.bid)] = llc.vif.bresp;
    end
  endtask

  // Start a new set of watched requests, with none of the last set in flight
  function void watch_begin();
    watched.delete();
    watched_outcome.delete();
    watched_before.delete();
    watched_touches.delete();
    answer.delete();
    next_watch_id = 0;
  endfunction

  // Issue a one-line request under its own ID, a partial write when keep_pct is below 100
  function cie_axi_txn watch_request(bit write, addr_t address, outcome_e outcome,
                                     int unsigned keep_pct = 100);
    line_addr_t line = line_of(address);
    line_t value = line_pattern(line);
    cie_axi_txn txn;
    if (next_watch_id >= WATCH_IDS) cie_report::error("too many watched requests in one set");
    txn = request(write, AXI_ID_W'(next_watch_id), address, BEATS);
    next_watch_id++;
    if (write) begin
      for (int beat = 0; beat < BEATS; beat++) txn.wdata[beat] = value[beat*DATA_W+:DATA_W];
      if (keep_pct < 100) begin
        random_strobes(txn, keep_pct);
        txn.wstrb[0][0] = 1'b0;
        txn.wstrb[0][1] = 1'b1;
      end
    end
    watched.push_back(txn);
    watched_outcome.push_back(outcome);
    watched_before.push_back(dram.peek(line));
    watched_touches.push_back(dram.accesses(line));
    return txn;
  endfunction

  // Random read, whole write or partial write of one line
  function cie_axi_txn watch_random(addr_t address, outcome_e outcome);
    case ($urandom_range(
        2
    ))
      0: return watch_request(1'b0, address, outcome);
      1: return watch_request(1'b1, address, outcome);
      default: return watch_request(1'b1, address, outcome, 50);
    endcase
  endfunction

  // A watched write left its line unchanged on SLVERR and wrote the merged line on OKAY
  function void check_write_effect(string phase, cie_axi_txn txn, line_t previous, bit failed,
                                   key_t key1, key_t key2);
    line_addr_t line = line_of(txn.addr);
    line_t expected = previous;
    if (!failed) begin
      line_t plain = xts_crypt(1'b0, key1, key2, line, previous);
      for (int beat = 0; beat < BEATS; beat++) begin
        for (int lane = 0; lane < STRB_W; lane++) begin
          if (txn.wstrb[beat][lane]) begin
            plain[(beat*STRB_W+lane)*8+:8] = txn.wdata[beat][lane*8+:8];
          end
        end
      end
      expected = xts_crypt(1'b1, key1, key2, line, plain);
    end
    cie_report::check(dram.peek(line) == expected, $sformatf(
                      "%s: %s answered %s, line %09h holds %0h, expected %0h",
                      phase,
                      txn.describe(),
                      failed ? "SLVERR" : "OKAY",
                      line,
                      dram.peek(
                          line
                      ),
                      expected
                      ));
  endfunction

  // Wait for the watched set, then check every outcome and count both kinds
  task watch_check(string phase, key_t key1 = '0, key_t key2 = '0);
    int unsigned expected_okay = 0;
    int unsigned expected_slverr = 0;
    int unsigned open = 0;
    int unsigned okay = 0;
    int unsigned slverr = 0;
    int unsigned strict_slverr = 0;
    int unsigned strict_okay = 0;

    // let the response monitor see the last handshake
    env.wait_idle();
    env.wait_cycles(1);
    foreach (watched[index]) begin
      cie_axi_txn txn = watched[index];
      outcome_e outcome = watched_outcome[index];
      int unsigned id = int'(txn.id);
      bit failed;
      if (!answer.exists(id)) begin
        cie_report::error($sformatf("%s: %s has no response", phase, txn.describe()));
        continue;
      end
      failed = answer[id] != AXI_RESP_OKAY;
      if (failed) slverr++;
      else okay++;
      case (outcome)
        OUTCOME_OKAY: begin
          expected_okay++;
          if (!failed) strict_okay++;
        end
        OUTCOME_EITHER: open++;
        default: begin
          expected_slverr++;
          if (answer[id] == AXI_RESP_SLVERR) strict_slverr++;
        end
      endcase
      if (outcome != OUTCOME_EITHER) begin
        cie_report::check(
            answer[id] == ((outcome == OUTCOME_OKAY) ? AXI_RESP_OKAY : AXI_RESP_SLVERR), $sformatf(
            "%s: %s answered %s, expected %s",
            phase,
            txn.describe(),
            resp_name(
                answer[id]
            ),
            outcome.name()
            ));
      end
      if (outcome == OUTCOME_REFUSED) begin
        cie_report::check(
            dram.accesses(line_of(txn.addr)) == watched_touches[index], $sformatf(
            "%s: %s refused, but its line was accessed in memory", phase, txn.describe()));
      end
      if (txn.write) check_write_effect(phase, txn, watched_before[index], failed, key1, key2);
    end
    cie_report::check(strict_okay == expected_okay && strict_slverr == expected_slverr, $sformatf(
                      "%s: %0d OKAY and %0d SLVERR as expected, of %0d and %0d",
                      phase,
                      strict_okay,
                      strict_slverr,
                      expected_okay,
                      expected_slverr
                      ));
    cie_report::info($sformatf(
                     "%s: %0d requests, %0d OKAY and %0d SLVERR, expected %0d OKAY, %0d SLVERR, %0d open",
                     phase,
                     watched.size(),
                     okay,
                     slverr,
                     expected_okay,
                     expected_slverr,
                     open
                     ));
    total_expected_okay += expected_okay;
    total_expected_slverr += expected_slverr;
    total_open += open;
    total_okay += okay;
    total_slverr += slverr;
  endtask

  task report_outcomes();
    cie_report::info($sformatf(
                     "outcomes: %0d OKAY and %0d SLVERR, expected %0d OKAY, %0d SLVERR and %0d open",
                     total_okay,
                     total_slverr,
                     total_expected_okay,
                     total_expected_slverr,
                     total_open
                     ));
    cie_report::check(total_expected_slverr > 0 && total_expected_okay > 0,
                      "no strict OKAY or SLVERR outcome was expected");
  endtask

  function bit [APB_ADDR_W-1:0] key_vector(bit [APB_ADDR_W-1:0] low_register, int unsigned slot);
    return (slot < 32) ? low_register : low_register + 4;
  endfunction

  function bit [31:0] key_bit(int unsigned slot);
    return 32'd1 << (slot % 32);
  endfunction

  // Background reads of another key, which must keep working
  function void other_key_reads(addr_t base, int unsigned lines, int unsigned count);
    for (int index = 0; index < int'(count); index++) begin
      void'(llc.read(
          AXI_ID_W'($urandom_range(
              2 ** AXI_ID_W - 1, WATCH_IDS
          )),
          line_address(
              base, $urandom_range(lines - 1))
      ));
    end
  endfunction

  // Lines in random order, so that each request of a set has a line of its own
  function void shuffled_lines(int unsigned lines, ref int unsigned order[$]);
    order.delete();
    for (int line = 0; line < int'(lines); line++) order.push_back(line);
    order.shuffle();
  endfunction

  // Requests on a key ID while its LOAD runs, which must be refused
  task requests_during_load(string phase, int unsigned slot, addr_t base, int unsigned lines,
                            int unsigned count);
    int unsigned order[$];
    shuffled_lines(lines, order);
    watch_begin();
    for (int index = 0; index < int'(count); index++) begin
      void'(watch_random(line_address(base, order[index]), OUTCOME_REFUSED));
    end
    env.wait_idle();
    env.reg_expect(key_vector(REG_KEY_VALID_LO, slot), 32'd0, key_bit(slot));
    cie_report::info($sformatf("%s: the LOAD still runs after the requests", phase));
    env.reg_expect(REG_STATUS, STATUS_KEY_BUSY, STATUS_KEY_BUSY);
    watch_check(phase);
  endtask

  // Whole, partial and read accesses on every line of a footprint under the loaded key
  task access_after_reload(string phase, int unsigned slot, addr_t base, int unsigned lines);
    watch_begin();
    for (int line = 0; line < int'(lines); line++) begin
      addr_t address = line_address(base, line);
      case (line % 4)
        0: void'(watch_request(1'b1, address, OUTCOME_OKAY));
        1: void'(watch_request(1'b1, address, OUTCOME_OKAY, 50));
        2: void'(watch_request(1'b0, address, OUTCOME_OKAY));
        default: ;
      endcase
    end
    watch_check(phase, env.regs.key1[slot], env.regs.key2[slot]);
    cie_report::info("rewrite the footprint whole and check the ciphertext");
    fill_lines(base, lines);
    read_lines(base, lines);
    for (int line = 0; line < int'(lines); line++) check_ciphertext(line_address(base, line), slot);
  endtask

  // Zeroize a key ID while its LOAD runs the activation, then reload it and use the same pages
  task xts_zeroize_during_activation();
    int unsigned slot = $urandom_range(KEY_IDS - 1, 1);
    int unsigned lines = 2 * LINES_PER_PAGE;
    bit [31:0] page = 32'(TEST_BASE >> PAGE_OFFSET_W);
    addr_t other_base = TEST_BASE + 2 * PAGE_BYTES;
    bit [31:0] data;
    string reload_when[2] = '{"at once", "late"};
    env.cycle_budget = 600_000;
    fork
      watch_responses();
    join_none

    cie_report::info("no LOAD has run or been aborted since reset");
    env.reg_expect(REG_KEY_STATUS, 32'd0);
    env.reg_expect(REG_STATUS, 32'd0, STATUS_KEY_BUSY);
    env.reg_expect(REG_IRQ_STATUS, 32'd0, 32'h8);

    cie_report::info($sformatf("keys in slots %0d and 0, and their pages written", slot));
    env.start_entropy();
    masters[slot] = cie_env::random_key();
    masters[0] = cie_env::random_key();
    env.load_key(slot, masters[slot]);
    env.load_key(0, masters[0]);
    env.set_region(0, page, page + 1, POLICY_XTS, 8'(slot));
    env.set_region(1, page + 2, page + 3, POLICY_XTS, 8'd0);
    fill_lines(TEST_BASE, 2 * lines);

    for (int round = 0; round < 2; round++) begin
      int unsigned delay = $urandom_range(300, 150);
      longint unsigned load_cycle;
      longint unsigned zeroize_cycle;
      int unsigned touches[line_addr_t];
      line_t contents[line_addr_t];
      key_t fresh = cie_env::random_key();
      int unsigned order[$];

      cie_report::info($sformatf(
                       "round %0d, LOAD into slot %0d, zeroize after %0d cycles, reload %s",
                       round,
                       slot,
                       delay,
                       reload_when[round]
                       ));
      for (int line = 0; line < int'(lines); line++) begin
        line_addr_t address = line_of(line_address(TEST_BASE, line));
        touches[address]  = dram.accesses(address);
        contents[address] = dram.peek(address);
      end
      env.reg_write(REG_IRQ_STATUS, 32'h8);
      env.load_key(slot, cie_env::random_key(), 1'b0);
      load_cycle = now_cycle();
      env.regs.key_state[slot] = cie_reg_model::KEY_NONE;
      requests_during_load("requests during the activation", slot, TEST_BASE, lines, 6);

      cie_report::info("zeroize while the activation runs");
      while (now_cycle() < load_cycle + delay) env.wait_cycles(1);
      env.reg_expect(REG_STATUS, STATUS_KEY_BUSY, STATUS_KEY_BUSY);
      env.zeroize_key(slot);
      zeroize_cycle = now_cycle();

      watch_begin();
      shuffled_lines(lines, order);
      for (int index = 0; index < 8; index++) begin
        void'(watch_random(line_address(TEST_BASE, order[index]), OUTCOME_REFUSED));
      end
      other_key_reads(other_base, lines, 16);
      env.reg_expect(key_vector(REG_KEY_VALID_LO, slot), 32'd0, key_bit(slot));
      env.poll(REG_STATUS, STATUS_KEY_BUSY, 32'd0, "LOAD end after the zeroize", 3000, data);
      cie_report::info(
          $sformatf(
          "STATUS.key_busy clear %0d cycles after the zeroize", now_cycle() - zeroize_cycle));
      env.reg_expect(REG_KEY_STATUS, {16'd0, 8'(slot), 8'h04}, 32'h0000_FF04);
      env.reg_expect(REG_IRQ_STATUS, 32'h8, 32'h8);
      env.reg_write(REG_IRQ_STATUS, 32'h8);
      env.reg_expect(key_vector(REG_KEY_VALID_LO, slot), 32'd0, key_bit(slot));
      env.reg_expect(key_vector(REG_KEY_CTR_VALID_LO, slot), 32'd0, key_bit(slot));
      env.reg_expect(key_vector(REG_KEY_LOCKED_LO, slot), 32'd0, key_bit(slot));
      expect_within(key_vector(REG_KEY_BUSY_LO, slot), 32'd0, key_bit(slot), 3000);
      watch_check("requests after the zeroize");

      // The aborted activation would have ended by now, and nothing may show its result
      if (round == 1) begin
        cie_report::info("wait past the end of the aborted activation");
        watch_begin();
        shuffled_lines(lines, order);
        while (now_cycle() < load_cycle + 2000) begin
          void'(watch_random(line_address(TEST_BASE, order[next_watch_id]), OUTCOME_REFUSED));
          env.reg_expect(key_vector(REG_KEY_VALID_LO, slot), 32'd0, key_bit(slot));
          env.reg_expect(REG_STATUS, 32'd0, STATUS_KEY_BUSY);
          env.reg_expect(REG_IRQ_STATUS, 32'd0, 32'h8);
          env.wait_cycles(100);
        end
        watch_check("requests after the aborted activation");
      end

      cie_report::info("the footprint was not touched since the LOAD");
      foreach (touches[line]) begin
        cie_report::check(dram.accesses(line) == touches[line] && dram.peek(line) == contents[line],
                          $sformatf("line %09h accessed or changed while its key was gone", line));
      end

      cie_report::info("reload the slot with a new key");
      env.load_key(slot, fresh, 1'b0);
      env.regs.key_state[slot] = cie_reg_model::KEY_NONE;
      requests_during_load("requests during the reload", slot, TEST_BASE, lines, 4);
      env.wait_key(slot);
      masters[slot] = fresh;
      access_after_reload("same pages under the new key", slot, TEST_BASE, lines);
      read_lines(other_base, lines);
      env.reg_expect(REG_FAULT_COUNT, 32'd0, 32'h1F);
    end
    report_outcomes();
  endtask

  // Zeroize a key ID while its XTS pair derivation runs with requests waiting, then reload it
  task xts_zeroize_during_derivation();
    int unsigned slot = $urandom_range(KEY_IDS - 1, 1);
    int unsigned lines = 2 * LINES_PER_PAGE;
    bit [31:0] page = 32'(TEST_BASE >> PAGE_OFFSET_W);
    addr_t other_base = TEST_BASE + 2 * PAGE_BYTES;
    string reload_when[2] = '{"at once", "late"};
    env.cycle_budget = 600_000;
    fork
      watch_responses();
    join_none

    cie_report::info($sformatf("key in slot 0 in use, slot %0d under test", slot));
    env.start_entropy();
    masters[0] = cie_env::random_key();
    env.load_key(0, masters[0]);
    env.set_region(0, page, page + 1, POLICY_XTS, 8'(slot));
    env.set_region(1, page + 2, page + 3, POLICY_XTS, 8'd0);
    fill_lines(other_base, lines);

    for (int round = 0; round < 2; round++) begin
      int unsigned delay = $urandom_range(400, 150);
      int unsigned order[$];
      int unsigned queued = 19;
      int unsigned first_reads[line_addr_t];
      longint unsigned first_cycle;
      longint unsigned zeroize_start;
      longint unsigned zeroize_end;
      key_t key1;
      key_t key2;
      cie_axi_txn first;

      cie_report::info($sformatf(
                       "round %0d, fresh key in slot %0d, zeroize %0d cycles into its derivation, reload %s",
                       round,
                       slot,
                       delay,
                       reload_when[round]
                       ));
      masters[slot] = cie_env::random_key();
      env.load_key(slot, masters[slot]);
      key1 = env.regs.key1[slot];
      key2 = env.regs.key2[slot];

      // first access starts the derivation, more requests queue behind it
      watch_begin();
      shuffled_lines(lines, order);
      for (int index = 0; index <= int'(queued); index++) begin
        line_addr_t line = line_of(line_address(TEST_BASE, order[index]));
        first_reads[line] = dram.line_reads.exists(line) ? dram.line_reads[line] : 0;
      end
      first = watch_request(1'b0, line_address(TEST_BASE, order[0]), OUTCOME_EITHER);
      while (first.accept_cycle == 0) env.wait_cycles(1);
      first_cycle = first.accept_cycle;
      for (int index = 1; index <= int'(queued); index++) begin
        void'(watch_random(line_address(TEST_BASE, order[index]), OUTCOME_EITHER));
      end
      other_key_reads(other_base, lines, 8);
      while (now_cycle() < first_cycle + delay) env.wait_cycles(1);

      cie_report::info("zeroize while the derivation runs");
      foreach (watched[index]) begin
        cie_report::check(
            !answer.exists(int'(watched[index].id)), $sformatf(
            "%s answered before the zeroize, so the derivation had ended", watched[index].describe()
            ));
      end
      zeroize_start = now_cycle();
      env.zeroize_key(slot);
      zeroize_end = now_cycle();

      // A read or partial write whose line memory had not read by the zeroize cannot have
      // released data or started its encryption, so it must fail. A whole write stays open.
      foreach (watched[index]) begin
        cie_axi_txn txn = watched[index];
        line_addr_t line = line_of(txn.addr);
        int unsigned reads = dram.line_reads.exists(line) ? dram.line_reads[line] : 0;
        bit partial = txn.write && txn.wstrb[0][0] == 1'b0;
        if (txn.accept_cycle == 0 || txn.accept_cycle > zeroize_end) begin
          watched_outcome[index] = OUTCOME_REFUSED;
        end else if (txn.accept_cycle >= zeroize_start) begin
          watched_outcome[index] = OUTCOME_EITHER;
        end else if ((!txn.write || partial) && reads == first_reads[line]) begin
          watched_outcome[index] = OUTCOME_SLVERR;
        end
      end

      cie_report::info("requests after the zeroize");
      for (int index = int'(queued) + 1; index <= int'(queued) + 8; index++) begin
        void'(watch_random(line_address(TEST_BASE, order[index]), OUTCOME_REFUSED));
      end
      env.reg_expect(key_vector(REG_KEY_VALID_LO, slot), 32'd0, key_bit(slot));
      env.reg_expect(REG_STATUS, 32'd0, STATUS_KEY_BUSY);
      watch_check("requests around the zeroize", key1, key2);

      if (round == 1) begin
        cie_report::info("wait past the end of the zeroized derivation");
        expect_within(key_vector(REG_KEY_BUSY_LO, slot), 32'd0, key_bit(slot), 3000);
        watch_begin();
        shuffled_lines(lines, order);
        while (now_cycle() < first_cycle + 2500) begin
          void'(watch_random(line_address(TEST_BASE, order[next_watch_id]), OUTCOME_REFUSED));
          env.reg_expect(key_vector(REG_KEY_VALID_LO, slot), 32'd0, key_bit(slot));
          env.wait_cycles(100);
        end
        watch_check("requests after the zeroized derivation", key1, key2);
      end

      cie_report::info("reload the slot with a new key");
      masters[slot] = cie_env::random_key();
      env.load_key(slot, masters[slot], 1'b0);
      env.regs.key_state[slot] = cie_reg_model::KEY_NONE;
      requests_during_load("requests during the reload", slot, TEST_BASE, lines, 4);
      env.wait_key(slot);
      expect_within(key_vector(REG_KEY_BUSY_LO, slot), 32'd0, key_bit(slot), 3000);
      access_after_reload("same pages under the new key", slot, TEST_BASE, lines);
      read_lines(other_base, lines);
      env.reg_expect(REG_FAULT_COUNT, 32'd0, 32'h1F);
    end
    report_outcomes();
  endtask

  `include "cie_tests_fault.svh"
  `include "cie_tests_ctr.svh"
  `include "cie_tests_ovf.svh"
  `include "cie_tests_ovf_paths.svh"
  `include "cie_tests_meta.svh"
  `include "cie_tests_concurrency.svh"
  `include "cie_tests_path.svh"
  `include "cie_tests_coverage.svh"
  `include "cie_tests_pkc.svh"

endclass
