// Models, reset and watchdog of one test

class cie_env;

  localparam bit [1:0] KEY_OP_LOAD = 2'd1;
  localparam bit [1:0] KEY_OP_ZEROIZE = 2'd2;

  virtual cie_reset_if sys;
  cie_reg_model regs;
  cie_dram_model dram;
  cie_llc_master llc;
  cie_apb_master apb;

  string test_name;
  string seed_name;
  longint unsigned cycle_budget = 400_000;
  int unsigned stall_limit = 5_000;
  longint unsigned cycle_cap;
  longint unsigned release_cycle;
  bit done;

  // DRAM lines changed through the hooks, which the scoreboard is not told about
  bit tampered;
  bit scoreboard_must_object;

  function new(virtual cie_reset_if sys, virtual cie_axi_if #(.ID_W(AXI_ID_W)) llc_bus,
               virtual cie_axi_if #(.ID_W(MEM_ID_W)) mem_bus, virtual cie_apb_if apb_bus);
    this.sys = sys;
    if (!$value$plusargs("CYCLE_CAP=%d", cycle_cap)) cycle_cap = 0;
    regs = new();
    dram = new(mem_bus);
    llc  = new(llc_bus, regs, dram);
    apb  = new(apb_bus);
  endfunction

  // Give rst_ni a falling edge before the first clock edge, whatever its random initial value
  task start();
    sys.rst_n = 1'b1;
    apb.idle();
    #0.1;
    sys.rst_n = 1'b0;
    fork
      dram.run();
      llc.run();
      watchdog();
    join_none
  endtask

  task assert_reset(bit drop_queued = 1'b1);
    @(negedge sys.clk);
    sys.rst_n = 1'b0;
    regs.reset();
    if (drop_queued) llc.drop_queued();
  endtask

  // Release away from the clock edge, the engine synchronizes it
  task release_reset();
    @(negedge sys.clk);
    sys.rst_n = 1'b1;
    release_cycle = now_cycle();
  endtask

  task reset(int unsigned cycles = 8);
    assert_reset();
    repeat (cycles) @(negedge sys.clk);
    release_reset();
  endtask

  function longint unsigned last_progress();
    return (llc.last_progress > apb.last_progress) ? llc.last_progress : apb.last_progress;
  endfunction

  // Count a stall from the later of the last progress and the last cycle with
  // nothing pending, so that a quiet wait is not charged to the next request.
  // While counter-mode requests are outstanding, the limit is the specification's longest wait
  // of such a request, because a test may hold them to no shorter limit.
  task watchdog();
    longint unsigned quiet_cycle = 0;
    while (!done) begin
      longint unsigned limit = 64'(stall_limit);
      @(posedge sys.clk);
      if (llc.ctr_outstanding > 0 && llc.ctr_limit > limit) limit = llc.ctr_limit;
      if (llc.pending() == 0) quiet_cycle = now_cycle();
      if (llc.pending() > 0 && now_cycle() > last_progress() + limit &&
          now_cycle() > quiet_cycle + limit) begin
        cie_report::error($sformatf(
                          "no progress for %0d cycles, %0d reads and %0d writes outstanding",
                          limit,
                          llc.reads_outstanding,
                          llc.writes_outstanding
                          ));
        finish();
      end
      if (cycle_cap != 0 && now_cycle() > cycle_cap) begin
        cie_report::error($sformatf("stopped at the known-failure cycle cap of %0d", cycle_cap));
        finish();
      end
      if (now_cycle() > cycle_budget) begin
        cie_report::error($sformatf("cycle budget of %0d exceeded", cycle_budget));
        finish();
      end
      if (cie_report::errors >= cie_report::max_errors) begin
        cie_report::info("too many errors, stopping");
        finish();
      end
    end
  endtask

  // Stop the test, the testbench top then prints the verdict
  function void finish();
    done = 1'b1;
  endfunction

  function void report(int unsigned scoreboard_errors);
    string verdict;
    if (cie_report::checks == 0) cie_report::error("test made no checks");
    if (tampered) begin
      cie_report::info(
          $sformatf(
          "scoreboard reported %0d errors on DRAM lines changed behind it", scoreboard_errors));
      if (scoreboard_must_object) begin
        cie_report::check(scoreboard_errors > 0, "scoreboard missed a corrupted read");
      end
    end else if (scoreboard_errors > 0) begin
      cie_report::error($sformatf("scoreboard found %0d errors", scoreboard_errors));
    end
    verdict = (cie_report::errors == 0) ? "PASSED" : "FAILED";
    $display("RESULT %s %s seed %s: %s (%0d checks, %0d errors, %0d cycles)", test_name,
             BUILD_NAME, seed_name, verdict, cie_report::checks, cie_report::errors, now_cycle());
  endfunction

  task wait_cycles(int unsigned cycles);
    repeat (cycles) @(posedge sys.clk);
  endtask

  // Wait until every queued and accepted request has its response
  task wait_idle();
    while (llc.pending() > 0) @(posedge sys.clk);
  endtask

  task reg_write(bit [APB_ADDR_W-1:0] address, bit [31:0] data, bit expect_error = 1'b0,
                 bit [3:0] strobes = 4'hF);
    bit slverr;
    apb.write(address, data, slverr, strobes);
    cie_report::check(slverr == expect_error, $sformatf(
                      "APB write %03h = %08h strobes %b: PSLVERR %0d, expected %0d",
                      address,
                      data,
                      strobes,
                      slverr,
                      expect_error
                      ));
    if (!slverr && strobes == 4'hF) regs.write(address, data);
  endtask

  task reg_read(bit [APB_ADDR_W-1:0] address, output bit [31:0] data,
                input bit expect_error = 1'b0);
    bit slverr;
    apb.read(address, data, slverr);
    cie_report::check(slverr == expect_error, $sformatf(
                      "APB read %03h: PSLVERR %0d, expected %0d", address, slverr, expect_error));
  endtask

  task reg_expect(bit [APB_ADDR_W-1:0] address, bit [31:0] expected, bit [31:0] mask = '1);
    bit [31:0] data;
    reg_read(address, data);
    cie_report::check(
        (data & mask) == (expected & mask), $sformatf(
        "register %03h reads %08h, expected %08h (mask %08h)", address, data, expected, mask));
  endtask

  // Disable the region first, because an enabled region refuses changes
  task set_region(int unsigned index, bit [31:0] base_page, bit [31:0] limit_page, bit [1:0] policy,
                  bit [7:0] key_id, bit enable = 1'b1);
    bit [APB_ADDR_W-1:0] address = REG_REGION_BASE + APB_ADDR_W'(index * REG_REGION_STRIDE);
    reg_write(address + 8, 32'd0);
    reg_write(address, base_page);
    reg_write(address + 4, limit_page);
    reg_write(address + 8, region_cfg(policy, key_id, enable));
  endtask

  static function bit [31:0] region_cfg(bit [1:0] policy, bit [7:0] key_id, bit enable);
    return {16'd0, key_id, 2'b00, policy, 3'b000, enable};
  endfunction

  // Poll a register until the masked bits read as expected
  task poll(bit [APB_ADDR_W-1:0] address, bit [31:0] mask, bit [31:0] expected, string what,
            int unsigned timeout = 100_000, output bit [31:0] data);
    longint unsigned start = now_cycle();
    do begin
      reg_read(address, data);
      if ((data & mask) == expected) break;
      wait_cycles(32);
    end while (now_cycle() < start + timeout);
    cie_report::check((data & mask) == expected, $sformatf(
                      "%s: register %03h reads %08h after %0d cycles", what, address, data, timeout
                      ));
  endtask

  // Sample the raw bit every cycle and wait for the DRBG seed
  task start_entropy();
    bit [31:0] status;
    cie_entropy::stuck = 1'b0;
    reg_write(REG_ENTROPY_CFG, 32'h0000_0801);
    poll(REG_STATUS, 32'h8, 32'h8, "startup test and seeding", 100_000, status);
    cie_report::info($sformatf("DRBG seeded after %0d cycles", now_cycle() - release_cycle));
  endtask

  static function key_t random_key();
    key_t value;
    for (int word = 0; word < 8; word++) value[word*32+:32] = $urandom();
    return value;
  endfunction

  // Load a key as two random shares
  task load_key(int unsigned slot, key_t master, bit wait_done = 1'b1, bit expect_error = 1'b0);
    key_t share0 = random_key();
    key_t share1 = share0 ^ master;
    for (int word = 0; word < 8; word++) begin
      reg_write(REG_KEY_SHARE0 + APB_ADDR_W'(4 * word), share0[word*32+:32]);
    end
    for (int word = 0; word < 8; word++) begin
      reg_write(REG_KEY_SHARE1 + APB_ADDR_W'(4 * word), share1[word*32+:32]);
    end
    if (!expect_error && slot < KEY_IDS) begin
      regs.set_key(slot, master);
      regs.key_state[slot] = cie_reg_model::KEY_EITHER;
    end
    reg_write(REG_KEY_CMD, {22'd0, KEY_OP_LOAD, 8'(slot)}, expect_error);
    if (wait_done && !expect_error) wait_key(slot);
  endtask

  // Wait for the LOAD to end, then check that it installed the key
  task wait_key(int unsigned slot, int unsigned timeout = 100_000);
    bit [31:0] data;
    poll(REG_STATUS, 32'h10, 32'h0, $sformatf("LOAD of slot %0d", slot), timeout, data);
    reg_expect(REG_KEY_STATUS, {16'd0, 8'(slot), 8'd0}, 32'h0000_FF04);
    reg_expect((slot < 32) ? REG_KEY_VALID_LO : REG_KEY_VALID_HI, 32'd1 << (slot % 32),
               32'd1 << (slot % 32));
    if (slot < KEY_IDS) regs.key_state[slot] = cie_reg_model::KEY_READY;
  endtask

  // Zeroize a key slot. Requests in flight may complete or fail, later ones must fail.
  task zeroize_key(int unsigned slot);
    regs.key_state[slot] = cie_reg_model::KEY_EITHER;
    llc.key_dropped(8'(slot));
    reg_write(REG_KEY_CMD, {22'd0, KEY_OP_ZEROIZE, 8'(slot)});

    // a request accepted in the cycle of the APB write may count as in flight
    wait_cycles(1);
    regs.key_state[slot] = cie_reg_model::KEY_NONE;
  endtask

  task set_area(bit [APB_ADDR_W-1:0] low_register, bit [ADDR_W-1:0] base, bit enable);
    reg_write(low_register + 4, 32'(base[ADDR_W-1:32]));
    reg_write(low_register, {base[31:1], enable});
  endtask

endclass
