// Register file unit testbench

module cie_regs_tb;
  import cie_pkg::*;
  import cie_rng_pkg::*;

  localparam int unsigned FAULT_DEPTH = 16;
  localparam int unsigned LOST_MAX = 65535;
  localparam int unsigned COUNTERS = 13;
  localparam int unsigned APB_TIMEOUT = 8;
  localparam int unsigned LOCK_WAIT = KEY_IDS + 4;

  // counter offsets in table order
  localparam int unsigned CNT_READ = 0;
  localparam int unsigned CNT_WRITE = 1;
  localparam int unsigned CNT_ERROR = 2;
  localparam int unsigned CNT_BYPASS = 3;
  localparam int unsigned CNT_XTS = 4;
  localparam int unsigned CNT_CTR = 5;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  // APB
  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [APB_ADDR_W-1:0] apb_paddr;
  logic [APB_DATA_W-1:0] apb_pwdata;
  logic [3:0] apb_pstrb;
  logic apb_pready;
  logic [APB_DATA_W-1:0] apb_prdata;
  logic apb_pslverr;

  // engine inputs driven by the testbench
  rng_status_t rng_status;
  ks_status_t ks_status;
  logic tree_ready;
  logic tree_init_busy;
  logic tree_failed;
  logic trk_fault_valid;
  fault_event_t trk_fault;
  logic mde_fault_valid;
  fault_event_t mde_fault;
  logic read_valid;
  run_event_t read_run;
  logic write_valid;
  run_event_t write_run;
  mde_count_t mde_count;
  logic key_miss;
  logic overflow;

  // outputs watched by the testbench
  logic tree_cmd;
  logic lock_valid;
  key_id_t lock_key_id;
  logic irq;
  logic ks_cmd_valid;
  key_cmd_t ks_cmd;

  // checks and results
  int unsigned errors;
  int unsigned checks;
  int unsigned passed;
  int unsigned failed;
  longint unsigned cycle;
  int unsigned tree_cmds;
  int unsigned tree_loads;
  key_id_t locks[$];

  // independent model
  fault_event_t log_model[$];
  int unsigned lost_model;
  longint unsigned counter_model[COUNTERS];

  cie_regfile u_regfile (
      .clk_i                     (clk),
      .rst_ni                    (rst_n),
      .apb_ime_psel_i            (apb_psel),
      .apb_ime_penable_i         (apb_penable),
      .apb_ime_pwrite_i          (apb_pwrite),
      .apb_ime_paddr_i           (apb_paddr),
      .apb_ime_pwdata_i          (apb_pwdata),
      .apb_ime_pstrb_i           (apb_pstrb),
      .apb_ime_pprot_i           (3'b000),
      .ime_apb_pready_o          (apb_pready),
      .ime_apb_prdata_o          (apb_prdata),
      .ime_apb_pslverr_o         (apb_pslverr),
      .regs_lkp_region_o         (),
      .regs_lkp_cfg_o            (),
      .regs_rng_divider_o        (),
      .regs_rng_min_entropy_o    (),
      .regs_rng_rct_cutoff_o     (),
      .regs_rng_apt_cutoff_o     (),
      .regs_rng_reseed_interval_o(),
      .regs_rng_alarm_clear_o    (),
      .rng_regs_status_i         (rng_status),
      .rng_regs_alarm_event_i    (1'b0),
      .regs_ks_share_we_o        (),
      .regs_ks_share_word_o      (),
      .regs_ks_share_data_o      (),
      .regs_ks_cmd_valid_o       (ks_cmd_valid),
      .regs_ks_cmd_o             (ks_cmd),
      .ks_regs_status_i          (ks_status),
      .ks_regs_load_done_i       (1'b0),
      .regs_pkc_key_wait_limit_o (),
      .pkc_cnt_key_miss_i        (key_miss),
      .regs_mde_tree_cmd_o       (tree_cmd),
      .mde_regs_tree_ready_i     (tree_ready),
      .mde_regs_tree_init_busy_i (tree_init_busy),
      .mde_regs_tree_failed_i    (tree_failed),
      .mde_count_i               (mde_count),
      .reenc_cnt_overflow_i      (overflow),
      .reenc_regs_done_i         (1'b0),
      .trk_fault_valid_i         (trk_fault_valid),
      .trk_fault_i               (trk_fault),
      .mde_fault_valid_i         (mde_fault_valid),
      .mde_fault_i               (mde_fault),
      .trk_cnt_read_valid_i      (read_valid),
      .trk_cnt_read_i            (read_run),
      .trk_cnt_write_valid_i     (write_valid),
      .trk_cnt_write_i           (write_run),
      .flt_ks_lock_valid_o       (lock_valid),
      .flt_ks_lock_key_id_o      (lock_key_id),
      .ime_irq_o                 (irq)
  );

  always #1 clk = !clk;

  // count cycles, lock pulses and tree commands
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && lock_valid) locks.push_back(lock_key_id);
    if (rst_n && tree_cmd) tree_cmds++;
    if (rst_n && ks_cmd_valid && ks_cmd.op == KEY_CMD_LOAD && ks_cmd.slot == slot_t'(KEY_IDS)) begin
      tree_loads++;
    end
  end

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endfunction

  // APB transfers

  task automatic apb(bit write, logic [APB_ADDR_W-1:0] address, logic [31:0] wdata,
                     logic [3:0] strobes, output logic [31:0] rdata, output bit slverr);
    int unsigned waited = 0;
    @(posedge clk);
    apb_psel <= 1'b1;
    apb_penable <= 1'b0;
    apb_pwrite <= write;
    apb_paddr <= address;
    apb_pwdata <= write ? wdata : '0;
    apb_pstrb <= write ? strobes : '0;
    @(posedge clk);
    apb_penable <= 1'b1;
    do begin
      @(posedge clk);
      waited++;
    end while (!apb_pready && waited < APB_TIMEOUT);
    check(apb_pready, $sformatf("no PREADY for %03h", address));
    rdata  = apb_prdata;
    slverr = apb_pslverr;
    apb_psel <= 1'b0;
    apb_penable <= 1'b0;
    apb_pwrite <= 1'b0;
  endtask

  task automatic reg_write(logic [APB_ADDR_W-1:0] address, logic [31:0] data, bit refused = 1'b0,
                           logic [3:0] strobes = 4'hF);
    logic [31:0] unused;
    bit slverr;
    apb(1'b1, address, data, strobes, unused, slverr);
    check(slverr == refused, $sformatf(
          "write %03h = %08h: PSLVERR %0b, expected %0b", address, data, slverr, refused));
  endtask

  task automatic reg_read(logic [APB_ADDR_W-1:0] address, output logic [31:0] data);
    bit slverr;
    apb(1'b0, address, '0, '0, data, slverr);
    check(!slverr, $sformatf("read %03h refused", address));
  endtask

  task automatic reg_expect(logic [APB_ADDR_W-1:0] address, logic [31:0] expected,
                            logic [31:0] mask = '1);
    logic [31:0] data;
    reg_read(address, data);
    check((data & mask) == (expected & mask), $sformatf(
          "read %03h = %08h, expected %08h under %08h", address, data, expected, mask));
  endtask

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // event drivers

  function automatic fault_event_t random_fault(bit from_tracker);
    fault_event_t fault;
    fault.line_addr = line_addr_t'({$urandom(), $urandom()});
    if (from_tracker) begin
      fault_type_e kinds[3] = '{FAULT_DATA_TAG, FAULT_DATA_MEM, FAULT_KEY_WAIT};
      fault.kind = kinds[$urandom_range(2)];
      fault.slot = slot_t'($urandom_range(KEY_IDS - 1));
      fault.id = axi_id_t'($urandom());
      fault.write = 1'($urandom());
      fault.internal = 1'b0;
    end else begin
      fault.kind = fault_type_e'($urandom_range(7, 1));
      fault.slot = slot_t'($urandom_range(KEY_IDS));
      fault.internal = 1'($urandom());
      fault.id = fault.internal ? '0 : axi_id_t'($urandom());
      fault.write = fault.internal ? 1'b0 : 1'($urandom());
    end
    return fault;
  endfunction

  function automatic void log_event(fault_event_t fault);
    if (log_model.size() < FAULT_DEPTH) begin
      log_model.push_back(fault);
    end else if (lost_model < LOST_MAX) begin
      lost_model++;
    end
  endfunction

  // Drive one cycle of fault events and record them in the model, tracker first.
  task automatic faults(bit trk_valid, fault_event_t trk_event, bit mde_valid,
                        fault_event_t mde_event);
    @(posedge clk);
    trk_fault_valid <= trk_valid;
    trk_fault <= trk_event;
    mde_fault_valid <= mde_valid;
    mde_fault <= mde_event;
    if (trk_valid) log_event(trk_event);
    if (mde_valid) log_event(mde_event);
    @(posedge clk);
    trk_fault_valid <= 1'b0;
    mde_fault_valid <= 1'b0;
  endtask

  function automatic logic [31:0] data0_of(fault_event_t fault);
    logic [ADDR_W-1:0] address = {fault.line_addr, 6'b0};
    return address[31:0];
  endfunction

  function automatic logic [31:0] data1_of(fault_event_t fault);
    logic [ADDR_W-1:0] address = {fault.line_addr, 6'b0};
    return 32'(address[39:32]) | (32'(fault.id) << 8) | (32'(fault.slot) << 16)
        | (32'(fault.write) << 23) | (32'(fault.kind) << 24) | (32'(fault.internal) << 30)
        | 32'h8000_0000;
  endfunction

  // Read the log until it is empty and compare every entry with the model.
  task automatic drain_log();
    logic [31:0] data;
    reg_expect(REG_FAULT_COUNT, (32'(lost_model) << 16) | 32'(log_model.size()));
    while (log_model.size() != 0) begin
      fault_event_t expected = log_model.pop_front();
      reg_read(REG_FAULT_DATA0, data);
      check(data == data0_of(expected), $sformatf(
            "FAULT_DATA0 %08h, expected %08h", data, data0_of(expected)));
      reg_read(REG_FAULT_DATA1, data);
      check(data == data1_of(expected), $sformatf(
            "FAULT_DATA1 %08h, expected %08h", data, data1_of(expected)));
      reg_write(REG_FAULT_POP, 32'h1);
    end
    reg_expect(REG_FAULT_COUNT, 32'(lost_model) << 16);
    reg_expect(REG_FAULT_DATA0, 32'd0);
    reg_expect(REG_FAULT_DATA1, 32'd0);
  endtask

  // Drive one cycle of counter events and record them in the model.
  task automatic count_events();
    run_event_t runs[2];
    bit valid[2];
    mde_count_t metadata = mde_count_t'($urandom());
    bit miss = 1'($urandom());
    bit overflowed = 1'($urandom());
    foreach (runs[r]) begin
      valid[r] = 1'($urandom());
      runs[r]  = run_event_t'($urandom());
      if (!valid[r]) continue;
      counter_model[r]++;
      if (runs[r].error) counter_model[CNT_ERROR]++;
      if (runs[r].attributed) begin
        case (runs[r].policy)
          POLICY_BYPASS: counter_model[CNT_BYPASS]++;
          POLICY_XTS: counter_model[CNT_XTS]++;
          POLICY_CTR: counter_model[CNT_CTR]++;
          default: ;
        endcase
      end
    end
    counter_model[6] += metadata.ctr_hit;
    counter_model[7] += metadata.ctr_miss;
    counter_model[8] += metadata.meta_fetch;
    counter_model[9] += metadata.tag_fetch;
    counter_model[10] += metadata.meta_write;
    counter_model[11] += miss;
    counter_model[12] += overflowed;
    @(posedge clk);
    read_valid <= valid[0];
    read_run <= runs[0];
    write_valid <= valid[1];
    write_run <= runs[1];
    mde_count <= metadata;
    key_miss <= miss;
    overflow <= overflowed;
    @(posedge clk);
    read_valid <= 1'b0;
    write_valid <= 1'b0;
    mde_count <= '0;
    key_miss <= 1'b0;
    overflow <= 1'b0;
  endtask

  task automatic reset();
    rst_n <= 1'b0;
    apb_psel <= 1'b0;
    apb_penable <= 1'b0;
    apb_pwrite <= 1'b0;
    apb_paddr <= '0;
    apb_pwdata <= '0;
    apb_pstrb <= '0;
    rng_status <= '0;
    ks_status <= '0;
    tree_ready <= 1'b0;
    tree_init_busy <= 1'b0;
    tree_failed <= 1'b0;
    trk_fault_valid <= 1'b0;
    trk_fault <= '0;
    mde_fault_valid <= 1'b0;
    mde_fault <= '0;
    read_valid <= 1'b0;
    read_run <= '0;
    write_valid <= 1'b0;
    write_run <= '0;
    mde_count <= '0;
    key_miss <= 1'b0;
    overflow <= 1'b0;
    log_model.delete();
    lost_model = 0;
    foreach (counter_model[c]) counter_model[c] = 0;
    locks.delete();
    tree_cmds  = 0;
    tree_loads = 0;
    wait_cycles(4);
    rst_n <= 1'b1;
    wait_cycles(2);
  endtask

  // Tests

  task automatic reset_values();
    $display("[regs] reset values of the new registers");
    reg_expect(REG_FAULT_COUNT, 32'd0);
    reg_expect(REG_FAULT_DATA0, 32'd0);
    reg_expect(REG_FAULT_DATA1, 32'd0);
    reg_expect(REG_IRQ_STATUS, 32'd0);
    reg_expect(REG_STATUS, 32'd0);
    for (int c = 0; c < COUNTERS; c++) begin
      reg_expect(REG_COUNTER_BASE + APB_ADDR_W'(4 * c), 32'd0);
    end
    reg_write(REG_FAULT_COUNT, 32'h0, 1'b1);
    reg_write(REG_FAULT_DATA1, 32'h0, 1'b1);
    reg_write(REG_COUNTER_BASE, 32'h0, 1'b1);
    reg_write(REG_FAULT_POP, 32'h1);
    reg_expect(REG_FAULT_COUNT, 32'd0);
    reg_expect(REG_FAULT_POP, 32'd0);
    reg_expect(REG_TREE_CMD, 32'd0);
  endtask

  task automatic fault_order();
    $display("[regs] random faults from both sources, read in order");
    reg_write(REG_IRQ_ENABLE, 32'h2);
    for (int round = 0; round < 20; round++) begin
      int unsigned events = $urandom_range(FAULT_DEPTH / 2, 1);
      for (int e = 0; e < events; e++) begin
        int unsigned pick = $urandom_range(2);
        faults(pick != 1, random_fault(1'b1), pick != 0, random_fault(1'b0));
      end
      wait_cycles(2);
      check(irq, "fault logged without an interrupt");
      reg_expect(REG_IRQ_STATUS, 32'h2, 32'h6);
      reg_write(REG_IRQ_STATUS, 32'h2);
      wait_cycles(2);
      check(!irq, "interrupt still high after the clear");
      drain_log();
    end
    reg_write(REG_IRQ_ENABLE, 32'h0);
  endtask

  task automatic fault_overflow();
    fault_event_t first = random_fault(1'b1);
    $display("[regs] overflow, lost count and its clear");
    reg_write(REG_IRQ_STATUS, 32'h1F);
    faults(1'b1, first, 1'b1, random_fault(1'b0));
    for (int e = 0; e < FAULT_DEPTH + 3; e++) begin
      faults(1'b1, random_fault(1'b1), 1'b0, '0);
    end
    wait_cycles(2);
    reg_expect(REG_IRQ_STATUS, 32'h6, 32'h1F);
    reg_expect(REG_FAULT_COUNT, (32'(lost_model) << 16) | 32'(FAULT_DEPTH));
    reg_expect(REG_FAULT_DATA0, data0_of(first));
    reg_write(REG_FAULT_POP, 32'h2);
    lost_model = 0;
    reg_expect(REG_FAULT_COUNT, 32'(FAULT_DEPTH));
    reg_write(REG_FAULT_POP, 32'h1, 1'b0, 4'h0);
    reg_expect(REG_FAULT_COUNT, 32'(FAULT_DEPTH));

    $display("[regs] lost count saturates");
    @(posedge clk);
    trk_fault_valid <= 1'b1;
    trk_fault <= random_fault(1'b1);
    mde_fault_valid <= 1'b1;
    mde_fault <= random_fault(1'b0);
    wait_cycles(LOST_MAX / 2 + 8);
    trk_fault_valid <= 1'b0;
    mde_fault_valid <= 1'b0;
    lost_model = LOST_MAX;
    drain_log();
    reg_write(REG_FAULT_POP, 32'h2);
    lost_model = 0;
    reg_expect(REG_FAULT_COUNT, 32'd0);
    reg_write(REG_IRQ_STATUS, 32'h1F);
    reg_expect(REG_IRQ_STATUS, 32'd0);
  endtask

  task automatic counters();
    $display("[regs] counters against random events");
    for (int round = 0; round < 8; round++) begin
      repeat ($urandom_range(200, 20)) count_events();
      for (int c = 0; c < COUNTERS; c++) begin
        reg_expect(REG_COUNTER_BASE + APB_ADDR_W'(4 * c), 32'(counter_model[c]));
      end
    end
    reg_write(REG_COUNTER_BASE + 12'h00C, 32'h0, 1'b1);
    reg_write(REG_COUNTER_BASE + APB_ADDR_W'(4 * COUNTERS), 32'h0, 1'b1);
  endtask

  task automatic lockdown();
    key_id_t locked = key_id_t'($urandom_range(KEY_IDS - 1, 1));
    key_id_t open_key = locked - 1'b1;
    fault_event_t mismatch = random_fault(1'b1);
    logic [63:0] enable = 64'd1 << locked;
    logic [31:0] load = 32'h100 | 32'(locked);
    $display("[regs] lockdown of key ID %0d", locked);
    reg_write(REG_LOCKDOWN_EN_LO, enable[31:0]);
    reg_write(REG_LOCKDOWN_EN_HI, enable[63:32]);
    reg_write(REG_IRQ_ENABLE, 32'h10);

    mismatch.kind = FAULT_DATA_TAG;
    mismatch.slot = slot_t'(open_key);
    faults(1'b1, mismatch, 1'b0, '0);
    mismatch.kind = FAULT_DATA_MEM;
    mismatch.slot = slot_t'(locked);
    faults(1'b1, mismatch, 1'b0, '0);
    wait_cycles(LOCK_WAIT);
    check(locks.size() == 0, "lock without an enabled data tag mismatch");
    check(!irq, "lockdown interrupt without a lock");

    mismatch.kind = FAULT_DATA_TAG;
    faults(1'b1, mismatch, 1'b1, mismatch);
    faults(1'b0, '0, 1'b1, mismatch);
    wait_cycles(LOCK_WAIT);
    check(locks.size() == 1 && locks[0] == locked, $sformatf(
          "%0d locks after three mismatches on key ID %0d", locks.size(), locked));
    check(irq, "no lockdown interrupt");
    reg_expect(REG_IRQ_STATUS, 32'h10, 32'h10);

    $display("[regs] LOAD of the locked key ID is refused until its zeroize");
    reg_write(REG_KEY_CMD, load, 1'b1);
    reg_write(REG_KEY_CMD, 32'h200 | 32'(locked));
    reg_write(REG_KEY_CMD, load);
    reg_write(REG_IRQ_STATUS, 32'h10);

    $display("[regs] two key IDs locked in one cycle, lowest first");
    begin
      key_id_t high = key_id_t'(KEY_IDS - 1);
      key_id_t low = key_id_t'($urandom_range(KEY_IDS - 2));
      fault_event_t other = random_fault(1'b0);
      enable = (64'd1 << high) | (64'd1 << low);
      reg_write(REG_LOCKDOWN_EN_LO, enable[31:0]);
      reg_write(REG_LOCKDOWN_EN_HI, enable[63:32]);
      locks.delete();
      mismatch.slot = slot_t'(high);
      other.kind = FAULT_DATA_TAG;
      other.slot = slot_t'(low);
      faults(1'b1, mismatch, 1'b1, other);
      wait_cycles(LOCK_WAIT);
      check(locks.size() == 2 && locks[0] == low && locks[1] == high, $sformatf(
            "%0d locks after mismatches on key IDs %0d and %0d", locks.size(), low, high));
      reg_write(REG_KEY_CMD, 32'h100 | 32'(high), 1'b1);
      reg_write(REG_KEY_CMD, 32'h100 | 32'(low), 1'b1);
    end
    reg_write(REG_IRQ_STATUS, 32'h10);
    reg_write(REG_LOCKDOWN_EN_LO, 32'd0);
    reg_write(REG_LOCKDOWN_EN_HI, 32'd0);
    reg_write(REG_IRQ_ENABLE, 32'h0);
    drain_log();
  endtask

  task automatic tree_command();
    logic [APB_ADDR_W-1:0] bases[4] = '{
        REG_CTR_BASE_LO,
        REG_TAG_BASE_LO,
        REG_TREE_BASE_LO,
        REG_PROT_BASE_LO
    };
    $display("[regs] tree command and its refusals");
    reg_write(REG_TREE_CMD, 32'h1, 1'b1);
    rng_status.startup_done <= 1'b1;
    reg_write(REG_TREE_CMD, 32'h1, 1'b1);
    foreach (bases[b]) reg_write(bases[b], 32'h1);
    tree_init_busy <= 1'b1;
    reg_write(REG_TREE_CMD, 32'h1, 1'b1);
    tree_init_busy <= 1'b0;
    ks_status.load_busy <= 1'b1;
    reg_write(REG_TREE_CMD, 32'h1, 1'b1);
    ks_status.load_busy <= 1'b0;
    check(tree_cmds == 0, "tree command from a refused write");
    reg_write(REG_TREE_CMD, 32'h0);
    reg_write(REG_TREE_CMD, 32'h1, 1'b0, 4'h0);
    check(tree_cmds == 0, "tree command without bit 0");
    reg_write(REG_TREE_CMD, 32'h1);
    wait_cycles(1);
    check(tree_cmds == 1, $sformatf("%0d tree commands, expected 1", tree_cmds));

    $display("[regs] tree state in STATUS");
    tree_init_busy <= 1'b1;
    reg_expect(REG_STATUS, 32'h20, 32'h23);
    tree_init_busy <= 1'b0;
    tree_ready <= 1'b1;
    reg_expect(REG_STATUS, 32'h01, 32'h23);
    reg_write(REG_CTR_BASE_LO, 32'h0, 1'b1);
    tree_failed <= 1'b1;
    reg_expect(REG_STATUS, 32'h03, 32'h23);
    tree_failed <= 1'b0;

    $display("[regs] LOAD into the tree key slot while it holds a key");
    reg_write(REG_KEY_CMD, 32'h100 | 32'(KEY_IDS));
    wait_cycles(1);
    check(tree_loads == 1, $sformatf("%0d tree key LOADs passed on, expected 1", tree_loads));
    ks_status.tree_key_valid <= 1'b1;
    reg_write(REG_KEY_CMD, 32'h100 | 32'(KEY_IDS), 1'b1);
    wait_cycles(1);
    check(tree_loads == 1, "LOAD into an occupied tree key slot reached the key store");
    reg_write(REG_KEY_CMD, 32'h200 | 32'(KEY_IDS));
    ks_status.tree_key_valid <= 1'b0;
    tree_ready <= 1'b0;
  endtask

  `include "dv/regs/cie_regs_strobe_tests.svh"

  // Run one test on a fresh reset and count its verdict
  task automatic run(string name);
    int unsigned errors_before = errors;
    int unsigned checks_before = checks;
    reset();
    case (name)
      "reset_values": reset_values();
      "fault_order": fault_order();
      "fault_overflow": fault_overflow();
      "counters": counters();
      "lockdown": lockdown();
      "tree_command": tree_command();
      "partial_strobes": partial_strobes();
      default: check(1'b0, $sformatf("unknown test %s", name));
    endcase
    if (errors == errors_before) begin
      passed++;
      $display("PASS %s (%0d checks)", name, checks - checks_before);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", name, errors - errors_before);
    end
  endtask

  initial begin
    int unsigned seed;
    string seed_name;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("seed_name=%s", seed_name)) seed_name = "default";
    void'($urandom(seed));
    $display("[regs] seed %s (%0d), %0d key IDs", seed_name, seed, KEY_IDS);
    cycle  = 0;
    errors = 0;
    checks = 0;
    passed = 0;
    failed = 0;
    run("reset_values");
    run("fault_order");
    run("fault_overflow");
    run("counters");
    run("lockdown");
    run("tree_command");
    run("partial_strobes");
    $display("[regs] %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
