// Metadata engine testbench

module cie_mde_tb;
  import cie_pkg::*;
  import cie_mdc_pkg::*;

  localparam int unsigned ERROR_LIMIT = 100;
  localparam longint unsigned CYCLE_LIMIT = 2_000_000;
  localparam int unsigned HIT_LATENCY = 5;
  localparam int unsigned ENTRIES = (TRACKERS < 16) ? TRACKERS : 16;
  localparam addr_t TAG_BASE = addr_t'(1) << 36;
  localparam addr_t CTR_BASE = addr_t'(1) << 37;
  localparam addr_t TREE_BASE = addr_t'(1) << 38;

  logic clk;
  logic rst_n;

  // ports
  logic lookup_valid;
  logic lookup_ready;
  ctr_lookup_t lookup_req;
  logic answer_valid;
  ctr_answer_t answer;
  logic incr_valid;
  logic incr_ready;
  ctr_incr_t incr_req;
  logic incr_answer_valid;
  ctr_incr_answer_t incr_answer;
  logic tag_valid;
  logic tag_ready;
  ctr_tag_write_t tag_req;
  logic ctr_held;
  logic commit_valid;
  logic commit_ready;
  ctr_commit_t commit_req;
  logic commit_answer_valid;
  ctr_commit_answer_t commit_answer;
  logic tag_read_valid;
  logic tag_read_ready;
  ctr_tag_read_t tag_read_req;
  logic tag_read_answer_valid;
  ctr_tag_read_answer_t tag_read_answer;
  logic mem_req_valid;
  mem_req_t mem_req;
  logic mem_req_ready;
  logic mem_wbeat_valid;
  mem_wbeat_t mem_wbeat;
  logic mem_wbeat_ready;
  logic mem_rbeat_valid;
  mem_rbeat_t mem_rbeat;
  logic mem_bresp_valid;
  mem_bresp_t mem_bresp;
  logic meta_tag_req_valid;
  logic key_req_valid;
  logic key_req_ready;
  meta_key_req_t key_req;
  meta_tag_req_t meta_tag_req;
  logic meta_tag_ready;
  logic meta_tag_answer_valid;
  meta_tag_answer_t meta_tag_answer;
  lookup_cfg_t cfg;
  logic tree_cmd;
  logic zeroize_valid;
  slot_t zeroize_slot;
  logic tree_ready;
  logic tree_busy;
  logic tree_failed;
  logic ctr_open;
  logic ctr_open_q;
  logic tree_init;
  logic [95:0] ks_epoch;
  logic epoch_req;
  logic epoch_valid;
  logic [95:0] epoch;
  logic fault_valid;
  fault_event_t fault;
  mde_count_t count;
  logic [31:0] key_wait_limit;
  logic stalled;

  cie_mde u_dut (
      .clk_i                          (clk),
      .rst_ni                         (rst_n),
      .trk_mde_lookup_valid_i         (lookup_valid),
      .mde_trk_lookup_ready_o         (lookup_ready),
      .trk_mde_lookup_i               (lookup_req),
      .mde_trk_answer_valid_o         (answer_valid),
      .mde_trk_answer_o               (answer),
      .trk_mde_incr_valid_i           (incr_valid),
      .mde_trk_incr_ready_o           (incr_ready),
      .trk_mde_incr_i                 (incr_req),
      .mde_trk_incr_answer_valid_o    (incr_answer_valid),
      .mde_trk_incr_answer_o          (incr_answer),
      .trk_mde_tag_valid_i            (tag_valid),
      .mde_trk_tag_ready_o            (tag_ready),
      .trk_mde_tag_i                  (tag_req),
      .trk_mde_ctr_held_i             (ctr_held),
      .trk_mde_commit_valid_i         (commit_valid),
      .mde_trk_commit_ready_o         (commit_ready),
      .trk_mde_commit_i               (commit_req),
      .mde_trk_commit_answer_valid_o  (commit_answer_valid),
      .mde_trk_commit_answer_o        (commit_answer),
      .trk_mde_tag_read_valid_i       (tag_read_valid),
      .mde_trk_tag_read_ready_o       (tag_read_ready),
      .trk_mde_tag_read_i             (tag_read_req),
      .mde_trk_tag_read_answer_valid_o(tag_read_answer_valid),
      .mde_trk_tag_read_answer_o      (tag_read_answer),
      .mde_mem_req_valid_o            (mem_req_valid),
      .mde_mem_req_o                  (mem_req),
      .mem_mde_req_ready_i            (mem_req_ready),
      .mde_mem_wbeat_valid_o          (mem_wbeat_valid),
      .mde_mem_wbeat_o                (mem_wbeat),
      .mem_mde_wbeat_ready_i          (mem_wbeat_ready),
      .mem_mde_rbeat_valid_i          (mem_rbeat_valid),
      .mem_mde_rbeat_i                (mem_rbeat),
      .mem_mde_bresp_valid_i          (mem_bresp_valid),
      .mem_mde_bresp_i                (mem_bresp),
      .mde_tag_req_valid_o            (meta_tag_req_valid),
      .tag_mde_req_ready_i            (meta_tag_ready),
      .mde_tag_req_o                  (meta_tag_req),
      .tag_mde_answer_valid_i         (meta_tag_answer_valid),
      .tag_mde_answer_i               (meta_tag_answer),
      .mde_key_req_valid_o            (key_req_valid),
      .key_mde_req_ready_i            (key_req_ready),
      .mde_key_req_o                  (key_req),
      .regs_mde_key_wait_limit_i      (key_wait_limit),
      .rng_mde_stalled_i              (stalled),
      .regs_mde_cfg_i                 (cfg),
      .regs_mde_tree_cmd_i            (tree_cmd),
      .ks_zeroize_valid_i             (zeroize_valid),
      .ks_zeroize_slot_i              (zeroize_slot),
      .mde_tree_ready_o               (tree_ready),
      .mde_tree_init_busy_o           (tree_busy),
      .mde_tree_failed_o              (tree_failed),
      .mde_ctr_open_o                 (ctr_open),
      .mde_tree_init_o                (tree_init),
      .mde_ks_epoch_o                 (ks_epoch),
      .mde_rng_epoch_req_o            (epoch_req),
      .rng_mde_epoch_valid_i          (epoch_valid),
      .rng_mde_epoch_i                (epoch),
      .mde_fault_valid_o              (fault_valid),
      .mde_fault_o                    (fault),
      .mde_count_o                    (count)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // bookkeeping
  longint unsigned cycle;
  int unsigned errors;
  int unsigned test_errors;
  int unsigned checks;
  int unsigned passed;
  int unsigned failed;
  bit trace;

  function automatic void stop_run(string reason);
    $display("[mde] ERROR cycle %0d: %s", cycle, reason);
    $display("FAIL run stopped: %s", reason);
    $display("[mde] %0d passed, %0d failed", passed, failed + 1);
    $finish;
  endfunction

  function automatic void fail(string message);
    errors++;
    test_errors++;
    if (errors >= ERROR_LIMIT) begin
      stop_run($sformatf("more than %0d errors", ERROR_LIMIT));
    end
    if (errors <= 30) begin
      $display("[mde] ERROR cycle %0d: %s", cycle, message);
    end
  endfunction

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      fail(message);
    end
  endfunction

  // counter and tag model
  typedef struct packed {
    major_t major;
    minor_t minor;
  } counter_t;

  counter_t counter_model[page_idx_t][line_idx_t];
  data_tag_t tag_model[page_idx_t][line_idx_t];
  bit tag_unknown[page_idx_t][line_idx_t];

  function automatic counter_t counter_of(page_idx_t page, line_idx_t line);
    if (counter_model.exists(page) && counter_model[page].exists(line)) begin
      return counter_model[page][line];
    end
    return '0;
  endfunction

  function automatic line_addr_t tag_line_of(page_idx_t page, line_idx_t line);
    return line_addr_t'(TAG_BASE >> LINE_OFFSET_W) | line_addr_t'({page, line[5:3]});
  endfunction

  // tracker entries
  typedef enum int {
    ENTRY_IDLE,
    ENTRY_LOOKUP,
    ENTRY_ANSWER,
    ENTRY_HOLD,
    ENTRY_INCR,
    ENTRY_INCR_ANSWER,
    ENTRY_TAG
  } entry_state_e;

  typedef struct {
    entry_state_e state;
    bit write;
    page_idx_t page;
    line_idx_t line;
    major_t major;
    major_t incr_major;
    minor_t minor;
    int unsigned hold_cycles;
    longint unsigned start;
    data_tag_t tag;
    ctr_status_e status;
  } entry_t;

  entry_t entry[ENTRIES];
  bit line_busy[page_idx_t][line_idx_t];
  int unsigned done_ops;
  int unsigned unavailable;
  int unsigned faults_seen;
  int unsigned fault_answers;
  int unsigned increments;
  int unsigned incr_retries;
  int unsigned major_answers;
  int unsigned overflows;
  major_t major_offset;
  int unsigned last_latency;
  bit allow_unavailable;
  bit allow_fault;
  bit init_seen;
  fault_event_t fault_log[$];

  // memory model: counter blocks and nodes by line, tags by line and slot
  line_data_t meta_image[line_addr_t];
  int unsigned meta_reads;
  int unsigned meta_writes;
  bit meta_written[line_addr_t];
  data_tag_t memory[line_addr_t][SLICES];
  int unsigned reads_out[line_addr_t];
  int unsigned writes_out[line_addr_t];
  int unsigned mem_reads;
  int unsigned mem_writes;
  int unsigned read_error_once[line_addr_t];
  int unsigned bresp_error_once[line_addr_t];
  int unsigned meta_reads_of[line_addr_t];
  int unsigned mem_ready_percent;
  int unsigned read_delay;
  int unsigned bresp_delay;

  typedef struct {
    mem_id_t id;
    line_addr_t line_addr;
    longint unsigned due;
    int unsigned beat;
    bit error;
  } mem_read_t;

  typedef struct {
    mem_id_t id;
    line_addr_t line_addr;
    int unsigned beat;
    longint unsigned due;
    bit error;
  } mem_write_t;

  // memory traffic as the engine counts it
  int unsigned counted_meta_fetches;
  int unsigned counted_tag_fetches;
  int unsigned counted_meta_writes;

  mem_read_t mem_read_q[$];
  mem_write_t mem_write_q[$];
  mem_write_t mem_bresp_q[$];

  function automatic data_tag_t memory_tag(line_addr_t line_addr, int unsigned slot);
    if (!memory.exists(line_addr)) begin
      for (int s = 0; s < SLICES; s++) begin
        memory[line_addr][s] = {$urandom(), $urandom()};
      end
    end
    return memory[line_addr][slot];
  endfunction

  // Behavioural tagger: any keyed function serves, because the engine only
  // compares its answers with parent slots built here with the same function.
  typedef struct {
    meta_tag_answer_t answer;
    longint unsigned  due;
  } tag_pending_t;

  tag_pending_t tag_pending[$];
  bit tagger_no_key;
  bit tagger_hold;
  int unsigned tag_requests;

  // Health alarm: the tagger holds as many ops as the cache's tagger, and
  // answers each no_key once its own stopped count passes the limit.
  localparam int unsigned ALARM_TAG_SLOTS = (TRACKERS >= 64) ? 4 : 2;
  bit tagger_alarm;
  bit alarm_no_key_ops[logic [META_TAG_OP_W-1:0]];
  int unsigned alarm_walk_ops;
  int unsigned alarm_chain_retries;

  function automatic logic [NODE_TAG_W-1:0] tag_function(
      meta_kind_e kind, logic [47:0] object, logic [63:0] epoch_value, logic [15:0] nonce,
      logic [LINE_W-1:0] content);
    logic [63:0] h = 64'hcbf2_9ce4_8422_2325 ^ {ks_epoch[31:0], ks_epoch[95:64]};
    h = (h ^ 64'(kind)) * 64'h0000_0100_0000_01b3;
    h = (h ^ 64'(object)) * 64'h0000_0100_0000_01b3;
    h = (h ^ epoch_value) * 64'h0000_0100_0000_01b3;
    h = (h ^ 64'(nonce)) * 64'h0000_0100_0000_01b3;
    for (int k = 0; k < LINE_W / 64; k++) begin
      h = (h ^ content[k*64+:64]) * 64'h0000_0100_0000_01b3;
      h = h ^ (h >> 29);
    end
    return h[NODE_TAG_W-1:0] == '0 ? NODE_TAG_W'(1) : h[NODE_TAG_W-1:0];
  endfunction

  // Key requests are hints: each is kept until a tag op under the same key
  // arrives, and a test without faults expects none left over.
  int unsigned key_requests;
  int unsigned key_chain_requests;
  int unsigned keys_waiting[string];

  function automatic string key_name(meta_kind_e kind, logic [47:0] object,
                                     logic [63:0] epoch_value);
    return $sformatf("%0d/%h/%h", kind, object, epoch_value);
  endfunction

  function automatic int unsigned keys_unused();
    int unsigned count = 0;
    foreach (keys_waiting[name]) count += keys_waiting[name];
    return count;
  endfunction

  task automatic tagger_step();
    key_req_ready = $urandom_range(99) < 70;
    meta_tag_answer_valid = 1'b0;
    if (tag_pending.size() > 0 && tag_pending[0].due <= cycle && !tagger_hold) begin
      meta_tag_answer_valid = 1'b1;
      meta_tag_answer = tag_pending[0].answer;
      if (tagger_alarm && meta_tag_answer.no_key) alarm_no_key_ops[meta_tag_answer.op] = 1'b1;
      void'(tag_pending.pop_front());
    end
    meta_tag_ready = $urandom_range(99) < 70;
    if (tagger_alarm) begin
      meta_tag_ready = tag_pending.size() < ALARM_TAG_SLOTS;
    end
  endtask

  task automatic tagger_accept();
    if (key_req_valid && key_req_ready) begin
      string name = key_name(key_req.kind, key_req.object, key_req.epoch);
      keys_waiting[name] = (keys_waiting.exists(name) ? keys_waiting[name] : 0) + 1;
      key_requests++;
      key_chain_requests += 32'(key_req.chain);
    end
    if (meta_tag_req_valid && meta_tag_ready) begin
      tag_pending_t pending;
      string name = key_name(meta_tag_req.kind, meta_tag_req.object, meta_tag_req.epoch);
      if (keys_waiting.exists(name)) keys_waiting.delete(name);
      pending.answer = '{
          op: meta_tag_req.op,
          no_key: tagger_no_key,
          value:
          tagger_no_key
          ?
          '0
          :
          tag_function
          (
              meta_tag_req.kind,
              meta_tag_req.object,
              meta_tag_req.epoch,
              meta_tag_req.nonce,
              meta_tag_req.content
          )
      };
      pending.due = cycle + longint'($urandom_range(2, 8));
      if (tagger_alarm) begin
        pending.answer.no_key = 1'b1;
        pending.answer.value = '0;
        pending.due = cycle + longint'(key_wait_limit) + 2;
        if (!meta_tag_req.chain) alarm_walk_ops++;
        else if (alarm_no_key_ops.exists(meta_tag_req.op)) alarm_chain_retries++;
      end
      if (tag_pending.size() > 0 && tag_pending[$].due > pending.due) begin
        pending.due = tag_pending[$].due;
      end
      tag_pending.push_back(pending);
      tag_requests++;
      if (trace) begin
        $display("[mde] %0d tag op %h kind %0d object %h epoch %h nonce %h: %h", cycle,
                 meta_tag_req.op, meta_tag_req.kind, meta_tag_req.object, meta_tag_req.epoch,
                 meta_tag_req.nonce, pending.answer.value);
      end
    end
  endtask

  function automatic line_addr_t block_addr(page_idx_t page);
    return line_addr_t'(CTR_BASE >> LINE_OFFSET_W) | line_addr_t'(page);
  endfunction

  function automatic longint unsigned level_first_line(int level);
    longint unsigned base = 0;
    for (int l = 1; l < level; l++) begin
      base += longint'(1) << (PAGES_LOG2 - 3 * l);
    end
    return base;
  endfunction

  function automatic line_addr_t node_addr(int level, page_idx_t page);
    return line_addr_t'(TREE_BASE >> LINE_OFFSET_W) |
        line_addr_t'(level_first_line(level) + (longint'(page) >> (3 * level)));
  endfunction

  // Write a tree image for the given pages into DRAM, with random counters,
  // and return the root slots. Nodes off the pages' paths stay pristine.
  typedef logic [NODE_TAG_W-1:0] root_t[TREE_ARITY];

  task automatic build_image(page_idx_t image_pages[$], output root_t root);
    logic [LINE_W-1:0] lines[line_addr_t];
    for (int s = 0; s < TREE_ARITY; s++) begin
      root[s] = '0;
    end
    foreach (image_pages[i]) begin
      page_idx_t page = image_pages[i];
      logic [LINE_W-1:0] block = '0;
      block[63:0] = 64'($urandom_range(3));
      for (int n = 0; n < LINES_PER_PAGE; n++) begin
        minor_t minor = minor_t'($urandom_range(100));
        block[64+7*n+:7] = minor;
        counter_model[page][line_idx_t'(n)] = '{major: block[63:0], minor: minor};
        tag_unknown[page][line_idx_t'(n)] = 1'b1;
      end
      lines[block_addr(page)] = block;
    end
    // nodes bottom-up, each holding the tags of its children in the image
    for (int level = 1; level <= TREE_LEVELS; level++) begin
      foreach (image_pages[i]) begin
        page_idx_t  page = image_pages[i];
        line_addr_t addr = node_addr(level, page);
        if (!lines.exists(addr)) begin
          logic [LINE_W-1:0] node = '0;
          node[63:0]  = 64'($urandom_range(300));
          lines[addr] = node;
        end
      end
      foreach (image_pages[i]) begin
        page_idx_t page = image_pages[i];
        line_addr_t child = level == 1 ? block_addr(page) : node_addr(level - 1, page);
        logic [NODE_TAG_W-1:0] child_tag;
        int unsigned slot = int'((longint'(page) >> (3 * (level - 1))) & 7);
        if (level == 1) begin
          child_tag = tag_function(META_BLOCK, 48'(page), lines[child][63:0],
                                   minor_sum(lines[child]), lines[child]);
        end else begin
          child_tag = tag_function(
              META_NODE,
              (48'(level - 1) << 40) | 48'(longint'(page) >> (3 * (level - 1))),
              64'(lines[child][63:7]),
              16'(lines[child][6:0]),
              lines[child]
          );
        end
        lines[node_addr(level, page)][64+56*slot+:56] = child_tag;
      end
    end
    foreach (image_pages[i]) begin
      page_idx_t  page = image_pages[i];
      line_addr_t top = node_addr(TREE_LEVELS, page);
      root[int'((longint'(page)>>(3*TREE_LEVELS))&7)] = tag_function(
          META_NODE,
          (48'(TREE_LEVELS) << 40) | 48'(longint'(page) >> (3 * TREE_LEVELS)),
          64'(lines[top][63:7]),
          16'(lines[top][6:0]),
          lines[top]
      );
    end
    foreach (lines[addr]) begin
      meta_image[addr] = lines[addr];
    end
  endtask

  function automatic logic [15:0] minor_sum(logic [LINE_W-1:0] block);
    logic [15:0] sum = '0;
    for (int n = 0; n < LINES_PER_PAGE; n++) begin
      sum += 16'(block[64+7*n+:7]);
    end
    return sum;
  endfunction

  // RNG
  int unsigned epoch_delay;
  logic [95:0] epoch_drawn;
  int unsigned epoch_draws;
  int unsigned init_pulses;

  // one tracker cycle: answers first, then new requests
  task automatic tracker_step(int unsigned write_percent, int unsigned pages, bit new_ops);
    // counter answers
    if (answer_valid) begin
      int unsigned e = int'(answer.idx);
      if (e >= ENTRIES || entry[e].state != ENTRY_ANSWER) begin
        fail($sformatf("answer for entry %0d that waits for none", answer.idx));
      end else begin
        counter_t expected = counter_of(entry[e].page, entry[e].line);
        last_latency = int'(cycle - entry[e].start);
        if (trace) begin
          $display("[mde] %0d answer %0d status %0d %0d/%0d tag %h", cycle, e, answer.status,
                   answer.major, answer.minor, answer.tag);
        end
        if (answer.status == CTR_OK) begin
          check(ctr_open || ctr_open_q || tree_busy, "OK answer while the tree is not open");
          check(answer.major == expected.major && answer.minor == expected.minor, $sformatf(
                "page %0d line %0d counter %0d/%0d, expected %0d/%0d",
                entry[e].page,
                entry[e].line,
                answer.major,
                answer.minor,
                expected.major,
                expected.minor
                ));
          if (!entry[e].write && expected != '0 && !tag_unknown[entry[e].page][entry[e].line]) begin
            check(answer.tag == tag_model[entry[e].page][entry[e].line], $sformatf(
                  "page %0d line %0d tag %h, expected %h",
                  entry[e].page,
                  entry[e].line,
                  answer.tag,
                  tag_model[entry[e].page][entry[e].line]
                  ));
          end
          entry[e].major = answer.major;
          entry[e].minor = answer.minor;
          if (entry[e].write) begin
            entry[e].state = ENTRY_INCR;
          end else begin
            entry[e].state = ENTRY_HOLD;
            entry[e].hold_cycles = $urandom_range(6);
          end
        end else begin
          entry[e].status = answer.status;
          if (answer.status == CTR_UNAVAILABLE) begin
            unavailable++;
            check(allow_unavailable, "CTR_UNAVAILABLE outside a tree initialization");
          end else begin
            fault_answers++;
            check(allow_fault, $sformatf(
                  "unexpected answer status %0d for page %0d line %0d",
                  answer.status,
                  entry[e].page,
                  entry[e].line
                  ));
          end
          line_busy[entry[e].page][entry[e].line] = 1'b0;
          entry[e].state = ENTRY_IDLE;
          done_ops++;
        end
      end
    end

    // increment answers, exactly CTR_INCR_LATENCY cycles after acceptance
    if (incr_answer_valid) begin
      int unsigned e = int'(incr_answer.idx);
      if (e >= ENTRIES || entry[e].state != ENTRY_INCR_ANSWER) begin
        fail($sformatf("increment answer for entry %0d that waits for none", incr_answer.idx));
      end else begin
        check(cycle - entry[e].start == longint'(CTR_INCR_LATENCY), $sformatf(
              "increment answered after %0d cycles", cycle - entry[e].start));
        if (incr_answer.status == CTR_INCR_OK) begin
          counter_t now = counter_of(entry[e].page, entry[e].line);
          check(now.minor != 7'h7F, "increment at minor 127 answered OK");
          check(incr_answer.minor == now.minor + 1'b1, $sformatf(
                "increment gave minor %0d, expected %0d", incr_answer.minor, now.minor + 1));
          counter_model[entry[e].page][entry[e].line] = '{
              major: now.major,
              minor: now.minor + 1'b1
          };
          increments++;
          entry[e].state = ENTRY_TAG;
          entry[e].tag   = {$urandom(), $urandom()};
        end else if (incr_answer.status == CTR_INCR_OVERFLOW) begin
          counter_t now = counter_of(entry[e].page, entry[e].line);
          check(now.minor == 7'h7F, "overflow below minor 127");
          overflows++;
          line_busy[entry[e].page][entry[e].line] = 1'b0;
          entry[e].state = ENTRY_IDLE;
          done_ops++;
        end else if (incr_answer.status == CTR_INCR_MAJOR) begin
          // increment again at the answered major, as a whole-line write does
          counter_t now = counter_of(entry[e].page, entry[e].line);
          check(incr_answer.major == now.major && incr_answer.major != entry[e].incr_major,
                $sformatf(
                "MAJOR answer gave %0d for an increment at %0d, block at %0d",
                incr_answer.major,
                entry[e].incr_major,
                now.major
                ));
          major_answers++;
          major_offset   = '0;
          entry[e].major = incr_answer.major;
          entry[e].state = ENTRY_INCR;
        end else begin
          incr_retries++;
          major_offset   = '0;
          entry[e].state = ENTRY_LOOKUP;
        end
      end
    end

    // requests: one lookup, one increment and one tag write per cycle
    lookup_valid = 1'b0;
    incr_valid = 1'b0;
    tag_valid = 1'b0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (entry[e].state == ENTRY_HOLD) begin
        if (entry[e].hold_cycles == 0) begin
          line_busy[entry[e].page][entry[e].line] = 1'b0;
          entry[e].state = ENTRY_IDLE;
          done_ops++;
        end else begin
          entry[e].hold_cycles--;
        end
      end
    end
    for (int e = 0; e < ENTRIES; e++) begin
      if (entry[e].state == ENTRY_IDLE && new_ops && $urandom_range(99) < 30) begin
        page_idx_t page = page_base + page_idx_t'($urandom_range(pages - 1));
        line_idx_t line = line_idx_t'($urandom_range(LINES_PER_PAGE - 1));
        if (!(line_busy.exists(
                page
            ) && line_busy[page].exists(
                line
            ) && line_busy[page][line])) begin
          line_busy[page][line] = 1'b1;
          entry[e].state = ENTRY_LOOKUP;
          entry[e].write = $urandom_range(99) < write_percent;
          entry[e].page = page;
          entry[e].line = line;
        end
      end
    end
    for (int e = 0; e < ENTRIES; e++) begin
      if (!lookup_valid && entry[e].state == ENTRY_LOOKUP) begin
        lookup_valid = 1'b1;
        lookup_req = '{
            idx: trk_idx_t'(e),
            page: entry[e].page,
            line: entry[e].line,
            write: entry[e].write
        };
      end
      if (!incr_valid && entry[e].state == ENTRY_INCR) begin
        incr_valid = 1'b1;
        incr_req = '{
            idx: trk_idx_t'(e),
            page: entry[e].page,
            line: entry[e].line,
            major: entry[e].major + major_offset
        };
      end
      if (!tag_valid && entry[e].state == ENTRY_TAG) begin
        tag_valid = 1'b1;
        tag_req   = '{page: entry[e].page, line: entry[e].line, tag: entry[e].tag};
      end
    end
    ctr_held = 1'b0;
    for (int e = 0; e < ENTRIES; e++) begin
      ctr_held |= entry[e].state inside {ENTRY_HOLD, ENTRY_INCR, ENTRY_INCR_ANSWER, ENTRY_TAG};
    end
  endtask

  // acceptances, sampled after the inputs settle
  task automatic tracker_accept();
    if (lookup_valid && lookup_ready) begin
      entry[int'(lookup_req.idx)].state = ENTRY_ANSWER;
      entry[int'(lookup_req.idx)].start = cycle;
    end
    if (incr_valid && incr_ready) begin
      entry[int'(incr_req.idx)].state = ENTRY_INCR_ANSWER;
      entry[int'(incr_req.idx)].start = cycle;
      entry[int'(incr_req.idx)].incr_major = incr_req.major;
    end
    if (tag_valid && tag_ready) begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (entry[e].state == ENTRY_TAG && entry[e].page == tag_req.page
            && entry[e].line == tag_req.line) begin
          tag_model[tag_req.page][tag_req.line] = tag_req.tag;
          tag_unknown[tag_req.page][tag_req.line] = 1'b0;
          line_busy[tag_req.page][tag_req.line] = 1'b0;
          entry[e].state = ENTRY_IDLE;
          done_ops++;
        end
      end
    end
  endtask

  // memory: address handshakes, write beats, read beats and responses
  task automatic memory_step();
    mem_req_ready   = $urandom_range(99) < mem_ready_percent;
    mem_wbeat_ready = $urandom_range(99) < mem_ready_percent;
    mem_rbeat_valid = 1'b0;
    mem_bresp_valid = 1'b0;
    if (mem_read_q.size() > 0) begin
      int unsigned pick = $urandom_range(mem_read_q.size() - 1);
      if (mem_read_q[pick].due <= cycle) begin
        mem_read_t read = mem_read_q[pick];
        data_t data;
        for (int k = 0; k < DATA_W / 64; k++) begin
          if (read.id[MEM_ID_W-1-:2] == MEM_CLASS_META) begin
            if (!meta_image.exists(read.line_addr)) begin
              meta_image[read.line_addr] = line_data_t'({
                $urandom(), $urandom(), $urandom(), $urandom()
              });
            end
            data[k*64+:64] = meta_image[read.line_addr][read.beat*(DATA_W/64)+k];
          end else begin
            data[k*64+:64] = memory_tag(read.line_addr, read.beat * (DATA_W / 64) + k);
          end
        end
        mem_rbeat_valid = 1'b1;
        mem_rbeat = '{id: read.id, beat: beat_idx_t'(read.beat), data: data, error: read.error};
        if (read.beat == BEATS - 1) begin
          reads_out[read.line_addr]--;
          mem_read_q.delete(pick);
        end else begin
          mem_read_q[pick].beat++;
        end
      end
    end
    if (mem_bresp_q.size() > 0 && mem_bresp_q[0].due <= cycle) begin
      mem_bresp_valid = 1'b1;
      mem_bresp = '{id: mem_bresp_q[0].id, error: mem_bresp_q[0].error};
      writes_out[mem_bresp_q[0].line_addr]--;
      void'(mem_bresp_q.pop_front());
    end
  endtask

  task automatic memory_accept();
    counted_meta_fetches += 32'(count.meta_fetch);
    counted_tag_fetches += 32'(count.tag_fetch);
    counted_meta_writes += 32'(count.meta_write);
    if (mem_req_valid && mem_req_ready) begin
      line_addr_t addr = mem_req.line_addr;
      check(mem_req.id[MEM_ID_W-1-:2] inside {MEM_CLASS_TAG, MEM_CLASS_META},
            "memory access outside the tag and metadata classes");
      if (mem_req.id[MEM_ID_W-1-:2] == MEM_CLASS_META) begin
        if (trace) begin
          $display("[mde] %0d metadata %s %h id %h", cycle, mem_req.write ? "write" : "fetch",
                   mem_req.line_addr, mem_req.id);
        end
        if (mem_req.write) begin
          meta_writes++;
          check(mem_req.line_addr >= line_addr_t'(CTR_BASE >> LINE_OFFSET_W),
                "metadata write below the counter area");
        end else begin
          meta_reads++;
        end
      end
      check((writes_out.exists(addr) ? writes_out[addr] : 0) == 0, $sformatf(
            "access to line %h while a write to it is outstanding", addr));
      if (mem_req.write) begin
        check((reads_out.exists(addr) ? reads_out[addr] : 0) == 0, $sformatf(
              "write to tag line %h while a read of it is outstanding", addr));
        writes_out[addr] = (writes_out.exists(addr) ? writes_out[addr] : 0) + 1;
        mem_write_q.push_back('{id: mem_req.id, line_addr: addr, beat: 0, due: 0,
                              error: bresp_error_once.exists(addr) && bresp_error_once[addr] > 0});
        if (bresp_error_once.exists(addr) && bresp_error_once[addr] > 0) begin
          bresp_error_once[addr]--;
        end
        mem_writes++;
      end else begin
        reads_out[addr] = (reads_out.exists(addr) ? reads_out[addr] : 0) + 1;
        meta_reads_of[addr] = (meta_reads_of.exists(addr) ? meta_reads_of[addr] : 0) + 1;
        mem_read_q.push_back('{id: mem_req.id, line_addr: addr,
                             due: cycle + longint'($urandom_range(4, 30)) + longint'(read_delay),
                             beat: 0,
                             error: read_error_once.exists(addr) && read_error_once[addr] > 0});
        if (read_error_once.exists(addr) && read_error_once[addr] > 0) begin
          read_error_once[addr]--;
        end
        mem_reads++;
      end
    end
    if (mem_wbeat_valid && mem_wbeat_ready) begin
      if (mem_write_q.size() == 0) begin
        fail("write beat without a write address");
      end else begin
        mem_write_t write = mem_write_q[0];
        if (write.id[MEM_ID_W-1-:2] == MEM_CLASS_META) begin
          check(&mem_wbeat.strb, "metadata write beat without every strobe");
          if (trace) begin
            $display("[mde] %0d metadata data %h: %h", cycle, write.line_addr, mem_wbeat.data);
          end
          if (!write.error) begin
            meta_written[write.line_addr] = 1'b1;
            if (!meta_image.exists(write.line_addr)) begin
              meta_image[write.line_addr] = '0;
            end
            for (int k = 0; k < DATA_W / 64; k++) begin
              meta_image[write.line_addr][write.beat*(DATA_W/64)+k] = mem_wbeat.data[k*64+:64];
            end
          end
        end else
          for (int k = 0; k < DATA_W / 64; k++) begin
            int unsigned slot = write.beat * (DATA_W / 64) + k;
            void'(memory_tag(write.line_addr, slot));
            check(mem_wbeat.strb[k*8+:8] == 8'h00 || mem_wbeat.strb[k*8+:8] == 8'hFF,
                  "tag strobes not whole tags");
            if (mem_wbeat.strb[k*8] && !write.error) begin
              memory[write.line_addr][slot] = mem_wbeat.data[k*64+:64];
            end
          end
        if (write.beat == BEATS - 1) begin
          write.due = cycle + longint'($urandom_range(3, 20)) + longint'(bresp_delay);
          mem_bresp_q.push_back(write);
          void'(mem_write_q.pop_front());
        end else begin
          mem_write_q[0].beat++;
        end
      end
    end
  endtask

  // RNG epoch and tree events
  task automatic rng_step();
    epoch_valid = 1'b0;
    if (epoch_req) begin
      if (epoch_delay == 0) begin
        epoch_valid = 1'b1;
        epoch = {$urandom(), $urandom(), $urandom()};
        epoch_drawn = epoch;
        epoch_draws++;
        epoch_delay = $urandom_range(1, 12);
      end else begin
        epoch_delay--;
      end
    end
    if (tree_init) begin
      init_pulses++;
      check(!ctr_held, "tree initialization pulse while a counter value is held");
      check(mem_read_q.size() == 0 && mem_write_q.size() == 0 && mem_bresp_q.size() == 0,
            "tree initialization pulse with memory accesses outstanding");
    end
    if (fault_valid) begin
      fault_log.push_back(fault);
      faults_seen++;
      if (trace) begin
        $display("[mde] %0d fault type %0d at %h", cycle, fault.kind, fault.line_addr);
      end
    end
  endtask

  // every cycle: outputs of this cycle, inputs of this cycle, acceptances
  int unsigned write_percent;
  int unsigned pages;
  page_idx_t page_base;
  bit new_ops;

  always @(negedge clk) begin
    if (rst_n) begin
      cycle++;
      if (cycle > CYCLE_LIMIT) begin
        stop_run("cycle watchdog");
      end
      rng_step();
      memory_step();
      tagger_step();
      tracker_step(write_percent, pages, new_ops);
      #1;
      tracker_accept();
      memory_accept();
      tagger_accept();
    end
  end

  task automatic tick(int unsigned n = 1);
    repeat (n) @(negedge clk);
  endtask

  // An answer is formed in the cycle before it is given, so a tree that
  // fails at that edge may still answer it OK.
  always @(posedge clk) begin
    ctr_open_q <= ctr_open;
  end

  // walk and chain slots in use, and eviction buffer hits of walks and lookups
  int unsigned walks_busy_max;
  int unsigned chains_busy_max;
  int unsigned evb_walk_hits;
  int unsigned evb_lookup_hits;
  int unsigned evb_installs;
  int unsigned evb_install_refusals;
  bit install_refused_seen;
  int unsigned walk_node_holds;
  int unsigned walk_starts_of_page;
  int unsigned evb_increments;
  page_idx_t watched_page;

  always @(negedge clk) begin
    if (rst_n) begin
      if (WALK_SLOTS - $countones(u_dut.u_walks.idle) > walks_busy_max) begin
        walks_busy_max = WALK_SLOTS - $countones(u_dut.u_walks.idle);
      end
      if (CHAIN_SLOTS - $countones(u_dut.u_evb.chain_idle) > chains_busy_max) begin
        chains_busy_max = CHAIN_SLOTS - $countones(u_dut.u_evb.chain_idle);
      end
      if (u_dut.evb_hit && u_dut.walk_lookup_q) evb_walk_hits++;
      if (u_dut.u_lookup.p1_buffer) evb_lookup_hits++;
      if (u_dut.u_evb.u_entries.incr_write) evb_increments++;
      if (u_dut.evb_install_valid) install_refused_seen = 1'b0;
      if (u_dut.install_pending_q && u_dut.mdc_fill_refused) begin
        evb_install_refusals++;
        install_refused_seen = 1'b1;
      end
      if (u_dut.install_pending_q && u_dut.mdc_fill_ready && !install_refused_seen) evb_installs++;
      if (u_dut.evb_install_valid && u_dut.mdc_fill_ready
          && u_dut.u_evb.u_entries.entry_gen_q[u_dut.u_evb.u_entries.install_entry] != u_dut.generation) begin
        fail("eviction buffer entry of an older tree installed");
      end
      if ((|u_dut.u_evb.alloc_grant || |u_dut.u_evb.take) && u_dut.u_evb.u_entries.free_vec == '0) begin
        fail("eviction buffer entry taken with no entry free");
      end
      if (u_dut.p1_walk_start && u_dut.u_lookup.p1_req_q.page == watched_page)
        walk_starts_of_page++;
    end
  end

  // count cycles of walks held on a node entry that is not filled yet
  for (genvar s = 0; s < WALK_SLOTS; s++) begin : gen_walk_watch
    always @(negedge clk) begin
      if (rst_n && u_dut.u_walks.gen_slot[s].u_walk.state_q == cie_mde_pkg::WALK_HELD
          && u_dut.u_walks.gen_slot[s].u_walk.level_q != '0) begin
        walk_node_holds++;
      end
    end
  end

  // The line store always has a free row for a new fetch of a level.
  always @(negedge clk) begin
    if (rst_n && (u_dut.u_walks.fetch_issue && u_dut.u_walks.fetch_taker
                  || u_dut.u_walks.fetch_join && !u_dut.u_walks.u_lines.join_shared)
        && &u_dut.u_walks.u_lines.used) begin
      fail("walk fetch taken with every line store row of its level in use");
    end
  end

  // state of each walk slot, for tests that wait on one
  cie_mde_pkg::walk_state_e walk_states[WALK_SLOTS];

  for (genvar s = 0; s < WALK_SLOTS; s++) begin : gen_walk_state
    assign walk_states[s] = u_dut.u_walks.gen_slot[s].u_walk.state_q;
  end

  function automatic cie_mde_pkg::walk_state_e walk_state(int slot);
    return walk_states[slot];
  endfunction

  // A walk of an older tree never installs a line. Count the cycles in
  // which a tree initialization starts while a walk is filling.
  int unsigned walk_fills;
  int unsigned init_fill_overlaps;
  int unsigned init_restart_overlaps;

  for (genvar s = 0; s < WALK_SLOTS; s++) begin : gen_walk_fill_watch
    cie_mde_pkg::tree_gen_t generation_seen;
    always @(negedge clk) begin
      if (rst_n && u_dut.u_walks.gen_slot[s].u_walk.fill_valid_o
          && u_dut.u_walks.gen_slot[s].u_walk.fill_ready_i) begin
        walk_fills++;
        if (u_dut.u_walks.gen_slot[s].u_walk.generation_q != u_dut.generation) begin
          fail($sformatf("walk %0d of an older tree installed a line", s));
        end
      end
      if (rst_n && u_dut.generation != generation_seen
          && u_dut.u_walks.gen_slot[s].u_walk.state_q == cie_mde_pkg::WALK_FILL) begin
        init_fill_overlaps++;
      end
      if (rst_n && u_dut.generation != generation_seen
          && u_dut.u_walks.gen_slot[s].u_walk.state_q == cie_mde_pkg::WALK_RESTART) begin
        init_restart_overlaps++;
      end
      generation_seen = u_dut.generation;
    end
  end

  // start a lookup on an idle entry without waiting for it
  bit launched[ENTRIES];

  task automatic launch(page_idx_t page, line_idx_t line, bit write);
    for (int e = 0; e < ENTRIES; e++) begin
      if (entry[e].state == ENTRY_IDLE) begin
        launched[e] = 1'b1;
        entry[e].state = ENTRY_LOOKUP;
        entry[e].write = write;
        entry[e].page = page;
        entry[e].line = line;
        entry[e].status = CTR_OK;
        line_busy[page][line] = 1'b1;
        return;
      end
    end
    fail("no idle entry to launch a lookup");
  endtask

  // wait until every launched lookup has ended, and count the failed ones
  task automatic wait_entries(string what, output int unsigned not_ok);
    longint unsigned start = cycle;
    while (!entries_idle()) begin
      tick();
      if (cycle - start > 20000) begin
        fail($sformatf("%s: lookups still open after 20000 cycles", what));
        break;
      end
    end
    not_ok = 0;
    for (int e = 0; e < ENTRIES; e++) begin
      not_ok += 32'(launched[e] && entry[e].status != CTR_OK);
      launched[e] = 1'b0;
    end
  endtask

  function automatic int unsigned reads_of(line_addr_t line_addr);
    return meta_reads_of.exists(line_addr) ? meta_reads_of[line_addr] : 0;
  endfunction

  function automatic bit entries_idle();
    for (int e = 0; e < ENTRIES; e++) begin
      if (entry[e].state != ENTRY_IDLE) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic drain(string what);
    longint unsigned start = cycle;
    new_ops = 1'b0;
    while (!entries_idle() || mem_read_q.size() > 0 || mem_write_q.size() > 0
           || mem_bresp_q.size() > 0) begin
      tick();
      if (cycle - start > 20000) begin
        fail($sformatf("%s: requests still in flight after 20000 cycles", what));
        $display("[mde] walk %0d, chains idle %b, %0d entries free, commit %0d, tag read %0d",
                 u_dut.u_walks.idle, u_dut.u_evb.chain_idle, u_dut.u_evb.u_entries.free_count,
                 u_dut.u_job.commit_state_q, u_dut.u_job.read_state_q);
        for (int e = 0; e < ENTRIES; e++) begin
          $display("[mde] entry %0d state %0d page %0d wait %0d", e, entry[e].state, entry[e].page,
                   u_dut.u_lookup.wait_state_q[e]);
        end
        return;
      end
    end
  endtask

  task automatic model_reset();
    counter_model.delete();
    tag_model.delete();
    tag_unknown.delete();
  endtask

  task automatic tree_initialize(bit by_zeroize);
    int unsigned pulses = init_pulses;
    longint unsigned start = cycle;
    allow_unavailable = 1'b1;
    @(posedge clk);
    #1;
    if (by_zeroize) begin
      zeroize_valid = 1'b1;
      zeroize_slot  = slot_t'(KEY_IDS);
    end else begin
      tree_cmd = 1'b1;
    end
    @(posedge clk);
    #1;
    zeroize_valid = 1'b0;
    tree_cmd = 1'b0;
    tick();
    check(tree_busy && !ctr_open, "tree initialization did not start");
    allow_unavailable = 1'b1;
    while (!tree_ready || tree_busy) begin
      tick();
      if (cycle - start > 50000) begin
        fail("tree initialization did not end");
        return;
      end
    end
    check(init_pulses == pulses + 1, "not exactly one initialization pulse");
    check(ks_epoch == epoch_drawn, "epoch output differs from the drawn epoch");
    check(ctr_open && !tree_failed, "tree not open after initialization");
    model_reset();
    // lookups that entered the pipeline during the initialization still answer unavailable
    tick(HIT_LATENCY + 1);
    allow_unavailable = 1'b0;
  endtask

  // lookup of one line with the other entries idle, returns the status
  task automatic one_op(page_idx_t page, line_idx_t line, bit write, output ctr_status_e status);
    longint unsigned start = cycle;
    entry[0].state = ENTRY_LOOKUP;
    entry[0].write = write;
    entry[0].page = page;
    entry[0].line = line;
    entry[0].status = CTR_OK;
    line_busy[page][line] = 1'b1;
    while (entry[0].state != ENTRY_IDLE) begin
      tick();
      if (cycle - start > 5000) begin
        fail($sformatf("operation on page %0d line %0d did not end", page, line));
        break;
      end
    end
    status = entry[0].status;
  endtask

  // tests
  task automatic test_begin(string name);
    test_errors = 0;
    keys_waiting.delete();
    $display("[mde] running %s", name);
  endtask

  task automatic test_end(string name, int unsigned checks_before);
    // Compare the engine's fetch and write counts with the requests taken
    // here. Both are sampled in the cycle of the address handshake.
    check(counted_meta_fetches == meta_reads, $sformatf(
          "%0d metadata fetches counted, %0d issued", counted_meta_fetches, meta_reads));
    check(counted_tag_fetches == mem_reads - meta_reads, $sformatf(
          "%0d tag fetches counted, %0d issued", counted_tag_fetches, mem_reads - meta_reads));
    check(counted_meta_writes == mem_writes, $sformatf(
          "%0d metadata and tag writes counted, %0d issued", counted_meta_writes, mem_writes));
    if (test_errors == 0) begin
      passed++;
      $display("PASS %s (%0d checks)", name, checks - checks_before);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", name, test_errors);
    end
  endtask

  task automatic test_not_ready_after_reset();
    int unsigned checks_before = checks;
    ctr_status_e status;
    test_begin("not_ready_after_reset");
    check(!tree_ready && !tree_busy && !ctr_open, "tree ready or busy after reset");
    allow_unavailable = 1'b1;
    one_op(3, 5, 1'b0, status);
    check(status == CTR_UNAVAILABLE,
          "lookup checks_before the first initialization not unavailable");
    tree_initialize(1'b0);
    allow_unavailable = 1'b0;
    test_end("not_ready_after_reset", checks_before);
  endtask

  task automatic test_hit_latency();
    int unsigned checks_before = checks;
    ctr_status_e status;
    test_begin("hit_latency");
    one_op(2, 9, 1'b1, status);
    one_op(2, 9, 1'b1, status);
    check(last_latency == HIT_LATENCY, $sformatf(
          "write lookup hit after %0d cycles, expected %0d", last_latency, HIT_LATENCY));
    one_op(2, 9, 1'b0, status);
    check(last_latency == HIT_LATENCY, $sformatf(
          "read lookup hit after %0d cycles, expected %0d", last_latency, HIT_LATENCY));
    one_op(2, 10, 1'b0, status);
    check(last_latency == HIT_LATENCY, $sformatf(
          "read of a zero counter after %0d cycles, expected %0d", last_latency, HIT_LATENCY));
    $display("[mde] hit latency %0d cycles, increment %0d cycles", last_latency, CTR_INCR_LATENCY);
    test_end("hit_latency", checks_before);
  endtask

  task automatic test_random(string name, int unsigned ops, int unsigned percent_writes,
                             int unsigned page_count, int unsigned line_step = 3);
    int unsigned checks_before = checks;
    int unsigned meta_reads_before = meta_reads;
    int unsigned meta_writes_before = meta_writes;
    int unsigned target = done_ops + ops;
    longint unsigned start = cycle;
    int unsigned reads_before = mem_reads;
    int unsigned writes_before = mem_writes;
    test_begin(name);
    write_percent = percent_writes;
    pages = page_count;
    new_ops = 1'b1;
    while (done_ops < target) begin
      tick();
      if (cycle - start > 400000) begin
        fail("random traffic did not finish");
        break;
      end
    end
    drain(name);
    // read back lines of every page in the footprint
    write_percent = 0;
    for (int p = 0; p < page_count; p++) begin
      for (int l = p % line_step; l < LINES_PER_PAGE; l += line_step) begin
        ctr_status_e status;
        one_op(page_idx_t'(p), line_idx_t'(l), 1'b0, status);
        check(status == CTR_OK, $sformatf("read-back of page %0d line %0d failed", p, l));
      end
    end
    $display(
        "[mde] %s: %0d operations, %0d increments, %0d tag fetches, %0d tag writes, %0d cycles",
        name, ops, increments, mem_reads - reads_before, mem_writes - writes_before, cycle - start);
    $display("[mde] %s: %0d metadata fetches, %0d metadata write-backs", name,
             meta_reads - meta_reads_before, meta_writes - meta_writes_before);
    test_end(name, checks_before);
  endtask

  // fill one counter set with dirty blocks, then one more block evicts one of them
  task automatic test_no_space();
    int unsigned checks_before = checks;
    int unsigned faults = faults_seen;
    int unsigned writes = meta_writes;
    ctr_status_e status;
    test_begin("dirty_set_full");
    tree_initialize(1'b0);
    for (int w = 0; w < MDC_WAYS; w++) begin
      one_op(page_idx_t'(5 + w * MDC_SETS), 1, 1'b1, status);
      check(status == CTR_OK, $sformatf("write to way %0d failed", w));
    end
    one_op(page_idx_t'(5 + MDC_WAYS * MDC_SETS), 1, 1'b0, status);
    check(status == CTR_OK, "lookup that needs a dirty eviction not answered CTR_OK");
    drain("dirty eviction");
    tick(50);
    check(meta_writes > writes, "no metadata write-back for a dirty eviction");
    check(faults_seen == faults, "a fault was logged for a full set");
    for (int w = 0; w < MDC_WAYS; w++) begin
      one_op(page_idx_t'(5 + w * MDC_SETS), 1, 1'b0, status);
      check(status == CTR_OK, $sformatf("read of way %0d after the eviction failed", w));
    end
    $display("[mde] dirty_set_full: %0d metadata write-backs", meta_writes - writes);
    test_end("dirty_set_full", checks_before);
  endtask

  // evict a dirty tag line, then fail its fetch and its next write-back
  task automatic test_tag_errors();
    int unsigned checks_before = checks;
    ctr_status_e status;
    line_addr_t  target = tag_line_of(7, 8);
    int unsigned faults;
    test_begin("tag_memory_errors");
    tree_initialize(1'b1);
    one_op(7, 8, 1'b1, status);
    // other tag lines of the same tag set push it out
    for (
        int k = 1; k < 24 && (!memory.exists(target) || memory[target][0] != tag_model[7][8]); k++
    ) begin
      one_op(page_idx_t'(7 + k * (TAG_SETS / 8)), 8, 1'b1, status);
    end
    drain("tag eviction");
    check(memory.exists(target) && memory[target][0] == tag_model[7][8],
          "dirty tag line was not written back");
    read_error_once[target] = 1;
    faults = faults_seen;
    allow_fault = 1'b1;
    one_op(7, 8, 1'b0, status);
    allow_fault = 1'b0;
    tick(10);
    check(status == CTR_FAULT, "read whose tag fetch failed not answered CTR_FAULT");
    check(faults_seen == faults + 1, "no single fault for a failed tag fetch");
    if (fault_log.size() > 0) begin
      fault_event_t last = fault_log[$];
      check(
          last.kind == FAULT_META_FETCH && last.line_addr == target && last.internal
            && last.slot == slot_t'(KEY_IDS),
          "fetch fault entry fields");
    end
    one_op(7, 8, 1'b0, status);
    check(status == CTR_OK, "read after a failed tag fetch not answered OK");
    // write again and fail its write-back
    bresp_error_once[target] = 1;
    one_op(7, 8, 1'b1, status);
    faults = faults_seen;
    for (int k = 1; k < 24 && bresp_error_once[target] > 0; k++) begin
      one_op(page_idx_t'(7 + k * (TAG_SETS / 8)), 8, 1'b1, status);
    end
    drain("failed write-back");
    tick(10);
    check(bresp_error_once[target] == 0, "tag line was not written back again");
    check(faults_seen == faults + 1, "no single fault for a failed tag write-back");
    if (fault_log.size() > 0) begin
      fault_event_t last = fault_log[$];
      check(last.kind == FAULT_META_WRITE && last.line_addr == target && last.internal,
            "write-back fault entry fields");
    end
    tag_unknown[7][8] = 1'b1;
    test_end("tag_memory_errors", checks_before);
  endtask

  // initializations with traffic running
  task automatic test_init_under_traffic(int unsigned rounds);
    int unsigned checks_before = checks;
    test_begin("init_under_traffic");
    write_percent = 60;
    pages = MDC_SETS;
    for (int r = 0; r < rounds; r++) begin
      new_ops = 1'b1;
      tick($urandom_range(200, 2000));
      tree_initialize(r % 2 == 1);
    end
    drain("init under traffic");
    test_end("init_under_traffic", checks_before);
  endtask

  // Fresh tree whose root authenticates a DRAM image of a few pages. The
  // root is set by hierarchical reference, because only write-backs set it.
  task automatic image_tree(page_idx_t image_pages[$]);
    root_t root;
    tree_initialize(1'b0);
    meta_image.delete();
    build_image(image_pages, root);
    for (int s = 0; s < TREE_ARITY; s++) begin
      u_dut.u_tree.root_q[s] = root[s];
    end
  endtask

  task automatic test_fetch_verified();
    int unsigned checks_before = checks;
    int unsigned fetches = meta_reads;
    page_idx_t image_pages[$] = '{3, 4, 11, 200};
    int unsigned keys_before = key_requests;
    test_begin("fetch_verified");
    image_tree(image_pages);
    foreach (image_pages[i]) begin
      ctr_status_e status;
      one_op(image_pages[i], line_idx_t'(i * 5), 1'b0, status);
      check(status == CTR_OK, $sformatf("read of fetched page %0d failed", image_pages[i]));
      one_op(image_pages[i], line_idx_t'(i * 5 + 1), 1'b1, status);
      check(status == CTR_OK, $sformatf("write to fetched page %0d failed", image_pages[i]));
    end
    // a page next to an image page, under the same L1 node, is pristine
    begin
      ctr_status_e status;
      one_op(5, 7, 1'b0, status);
      check(status == CTR_OK, "read of a pristine page beside the image failed");
    end
    check(meta_reads > fetches, "no metadata fetch for a page in the image");
    check(key_requests > keys_before, "no key asked for ahead of the fetched levels' tags");
    check(keys_unused() == 0, $sformatf(
          "%0d keys asked for without a tag op under them", keys_unused()));
    $display("[mde] fetch_verified: %0d metadata fetches, %0d tag requests", meta_reads - fetches,
             tag_requests);
    test_end("fetch_verified", checks_before);
  endtask

  // tamper with one level of a page's path and expect a fault of the given type
  task automatic test_fetch_fault(string name, int level, int how, fault_type_e kind);
    int unsigned checks_before = checks;
    page_idx_t image_pages[$] = '{9, 17};
    line_addr_t target;
    int unsigned faults;
    ctr_status_e status;
    test_begin(name);
    image_tree(image_pages);
    target = level == 0 ? block_addr(17) : node_addr(level, 17);
    if (how == 0) begin
      meta_image[target][0] = meta_image[target][0] ^ 64'h100;
    end else if (how == 1) begin
      read_error_once[target] = 1;
    end else begin
      tagger_no_key = 1'b1;
    end
    faults = faults_seen;
    allow_fault = 1'b1;
    one_op(17, 2, 1'b0, status);
    allow_fault   = 1'b0;
    tagger_no_key = 1'b0;
    tick(10);
    check(status == CTR_FAULT, $sformatf("%s: lookup not answered CTR_FAULT", name));
    check(faults_seen == faults + 1, $sformatf(
          "%s: %0d faults, expected one", name, faults_seen - faults));
    if (fault_log.size() > 0) begin
      fault_event_t last = fault_log[$];
      check(last.kind == kind && last.internal && last.slot == slot_t'(KEY_IDS), $sformatf(
            "%s: fault type %0d, expected %0d", name, last.kind, kind));
      if (how != 2) begin
        check(last.line_addr == target, $sformatf(
              "%s: fault address %h, expected %h", name, last.line_addr, target));
      end
    end
    // the other page of the image still verifies when its path is intact
    if (level == 0 || how == 2) begin
      one_op(9, 2, 1'b0, status);
      check(status == CTR_OK, $sformatf("%s: untouched page failed", name));
    end
    test_end(name, checks_before);
  endtask

  // an increment at another major is answered MAJOR, and one at minor 127 overflows
  task automatic test_increment_limits();
    int unsigned checks_before = checks;
    int unsigned retries = incr_retries;
    int unsigned majors = major_answers;
    ctr_status_e status;
    test_begin("increment_limits");
    major_offset = major_t'(1);
    one_op(6, 33, 1'b1, status);
    check(status == CTR_OK && major_answers == majors + 1 && incr_retries == retries,
          "increment at a stale major not answered MAJOR once");
    check(counter_of(6, 33).minor == 1, "minor not 1 after the retried write");
    for (int w = 1; w < 127; w++) begin
      one_op(6, 33, 1'b1, status);
    end
    check(counter_of(6, 33).minor == 127, "minor not 127 after 127 writes");
    begin
      int unsigned before_overflows = overflows;
      one_op(6, 33, 1'b1, status);
      check(overflows == before_overflows + 1, "write at minor 127 not answered OVERFLOW");
      one_op(6, 33, 1'b0, status);
      check(status == CTR_OK, "read after an overflow failed");
    end
    test_end("increment_limits", checks_before);
  endtask

  // An entry increments without a lookup of its own, through the handle of
  // its page's last answer. A page with no answer since the tree was
  // initialized is answered RETRY, and the entry then looks up.
  task automatic test_direct_increment();
    int unsigned checks_before = checks;
    int unsigned retries;
    ctr_status_e status;
    counter_t old_counter;
    test_begin("direct_increment");
    tree_initialize(1'b0);
    one_op(21, 4, 1'b0, status);
    check(status == CTR_OK, "read of the page failed");
    old_counter = counter_of(21, 5);
    retries = incr_retries;
    direct_op(21, 5, old_counter.major, status);
    check(status == CTR_OK && incr_retries == retries,
          "increment on an answered page without a lookup not answered OK");
    check(counter_of(21, 5).minor == old_counter.minor + 1'b1, "minor not incremented once");
    retries = incr_retries;
    direct_op(22, 5, '0, status);
    check(status == CTR_OK && incr_retries == retries + 1,
          "increment on a page never answered not answered RETRY once");
    one_op(22, 5, 1'b0, status);
    check(status == CTR_OK, "read after the retried increment failed");
    test_end("direct_increment", checks_before);
  endtask

  // one write that starts at its increment, under the given major
  task automatic direct_op(page_idx_t page, line_idx_t line, major_t major,
                           output ctr_status_e status);
    longint unsigned start = cycle;
    entry[0].state = ENTRY_INCR;
    entry[0].write = 1'b1;
    entry[0].page = page;
    entry[0].line = line;
    entry[0].major = major;
    entry[0].status = CTR_OK;
    line_busy[page][line] = 1'b1;
    while (entry[0].state != ENTRY_IDLE) begin
      tick();
      if (cycle - start > 5000) begin
        fail($sformatf("write on page %0d line %0d did not end", page, line));
        break;
      end
    end
    status = entry[0].status;
  endtask

  // one write on the last idle entry, beside launched lookups, started at its
  // lookup or directly at its increment under the given major
  task automatic side_write(page_idx_t page, line_idx_t line, bit direct, major_t major,
                            output ctr_status_e status);
    longint unsigned start = cycle;
    int e = -1;
    for (int i = ENTRIES - 1; i >= 0 && e < 0; i--) begin
      if (entry[i].state == ENTRY_IDLE) e = i;
    end
    status = CTR_FAULT;
    if (e < 0) begin
      fail("no idle entry for a write beside the launched lookups");
      return;
    end
    entry[e].state = direct ? ENTRY_INCR : ENTRY_LOOKUP;
    entry[e].write = 1'b1;
    entry[e].page = page;
    entry[e].line = line;
    entry[e].major = major;
    entry[e].status = CTR_OK;
    line_busy[page][line] = 1'b1;
    while (entry[e].state != ENTRY_IDLE) begin
      tick();
      if (cycle - start > 5000) begin
        fail($sformatf("write on page %0d line %0d did not end", page, line));
        break;
      end
    end
    status = entry[e].status;
  endtask

  // commit a page's block to the next major and check the minors it held
  task automatic commit_page(page_idx_t page, major_t major, output ctr_commit_answer_t result);
    longint unsigned start = cycle;
    commit_req   = '{page: page, major: major};
    commit_valid = 1'b1;
    while (!commit_ready && cycle - start < 1000) begin
      tick();
    end
    tick();
    commit_valid = 1'b0;
    while (!commit_answer_valid && cycle - start < 5000) begin
      tick();
    end
    check(commit_answer_valid, $sformatf("commit of page %0d not answered", page));
    result = commit_answer;
    last_latency = int'(cycle - start);
    tick();
  endtask

  task automatic test_commit();
    int unsigned checks_before = checks;
    ctr_status_e status;
    ctr_commit_answer_t result;
    major_t old_major;
    int unsigned majors = major_answers;
    test_begin("commit");
    tree_initialize(1'b0);
    for (int n = 0; n < 12; n++) begin
      for (int w = 0; w <= n % 3; w++) begin
        one_op(12, line_idx_t'(n * 5), 1'b1, status);
      end
    end
    old_major = counter_of(12, 0).major;
    commit_page(12, old_major, result);
    check(result.status == CTR_OK, $sformatf("commit answered status %0d", result.status));
    $display("[mde] commit of a cached block answered after %0d cycles", last_latency);
    for (int n = 0; n < LINES_PER_PAGE; n++) begin
      check(result.minors[n] == counter_of(12, line_idx_t'(n)).minor, $sformatf(
            "commit minor %0d is %0d, expected %0d",
            n,
            result.minors[n],
            counter_of(
                12, line_idx_t'(n)
            ).minor
            ));
      counter_model[12][line_idx_t'(n)] = '{major: old_major + 1'b1, minor: '0};
      tag_unknown[12][line_idx_t'(n)]   = 1'b1;
    end
    one_op(12, 7, 1'b0, status);
    check(status == CTR_OK, "read after the commit failed");
    // an increment at the old major is answered MAJOR once
    major_offset = '1;
    one_op(12, 9, 1'b1, status);
    check(status == CTR_OK && major_answers == majors + 1,
          "increment at the major before the commit not answered MAJOR once");
    // a commit at a major the block does not hold is refused
    allow_fault = 1'b1;
    commit_page(12, old_major, result);
    allow_fault = 1'b0;
    check(result.status == CTR_FAULT, "commit at a stale major not answered CTR_FAULT");
    // a block that has left the cache is walked in first
    write_percent = 60;
    pages = 4 * MDC_LINES;
    new_ops = 1'b1;
    tick(4000);
    drain("traffic before the second commit");
    old_major = counter_of(12, 0).major;
    commit_page(12, old_major, result);
    check(result.status == CTR_OK, "commit of a block after traffic failed");
    for (int n = 0; n < LINES_PER_PAGE; n++) begin
      check(result.minors[n] == counter_of(12, line_idx_t'(n)).minor, $sformatf(
            "second commit minor %0d is %0d, expected %0d",
            n,
            result.minors[n],
            counter_of(
                12, line_idx_t'(n)
            ).minor
            ));
      counter_model[12][line_idx_t'(n)] = '{major: old_major + 1'b1, minor: '0};
      tag_unknown[12][line_idx_t'(n)]   = 1'b1;
    end
    $display("[mde] commit after traffic answered after %0d cycles", last_latency);
    one_op(12, 3, 1'b1, status);
    check(status == CTR_OK && counter_of(12, 3).minor == 1, "write after the second commit failed");
    test_end("commit", checks_before);
  endtask

  // read one tag line of a page through the re-encryption job's port
  task automatic read_tags(page_idx_t page, int unsigned part, output ctr_tag_read_answer_t result);
    longint unsigned start = cycle;
    tag_read_req   = '{page: page, part: $bits(tag_read_req.part)'(part)};
    tag_read_valid = 1'b1;
    while (!tag_read_ready && cycle - start < 1000) begin
      tick();
    end
    tick();
    tag_read_valid = 1'b0;
    while (!tag_read_answer_valid && cycle - start < 5000) begin
      tick();
    end
    check(tag_read_answer_valid, $sformatf("tag read of page %0d part %0d not answered", page, part
          ));
    result = tag_read_answer;
    last_latency = int'(cycle - start);
    tick();
  endtask

  function automatic void check_tags(page_idx_t page, int unsigned part,
                                     ctr_tag_read_answer_t result, string when);
    check(result.status == CTR_OK, $sformatf("%s: tag read answered status %0d", when, result.status
          ));
    for (int i = 0; i < 8; i++) begin
      line_idx_t line = line_idx_t'(8 * part + i);
      if (counter_of(page, line) != '0 && !tag_unknown[page][line]) begin
        check(result.tags[i] == tag_model[page][line], $sformatf(
              "%s: tag of page %0d line %0d is %h, expected %h",
              when,
              page,
              line,
              result.tags[i],
              tag_model[page][line]
              ));
      end
    end
  endfunction

  task automatic test_tag_read();
    int unsigned checks_before = checks;
    ctr_status_e status;
    ctr_tag_read_answer_t result;
    test_begin("tag_read");
    tree_initialize(1'b0);
    for (int n = 8; n < 16; n++) begin
      one_op(20, line_idx_t'(n), 1'b1, status);
    end
    one_op(20, 30, 1'b1, status);
    read_tags(20, 1, result);
    check_tags(20, 1, result, "tags on chip");
    $display("[mde] tag read of a line on chip answered after %0d cycles", last_latency);
    read_tags(20, 3, result);
    check_tags(20, 3, result, "partly written line");
    // push the tag lines out with traffic elsewhere, then read them from memory
    write_percent = 80;
    pages = 4 * MDC_LINES;
    page_base = page_idx_t'(1000);
    new_ops = 1'b1;
    tick(6000);
    drain("traffic before the tag read");
    page_base = '0;
    read_tags(20, 1, result);
    check_tags(20, 1, result, "tags after eviction");
    $display("[mde] tag read after eviction answered after %0d cycles", last_latency);
    test_end("tag_read", checks_before);
  endtask

  function automatic line_addr_t path_addr(int level, page_idx_t page);
    return level == 0 ? block_addr(page) : node_addr(level, page);
  endfunction

  // Write one page, write its whole path back with traffic in another top
  // subtree, then flip each level in memory from the top down and expect the
  // walk to stop there.
  task automatic test_memory_flips();
    int unsigned checks_before = checks;
    page_idx_t page = 77;
    ctr_status_e status;
    longint unsigned start;
    bit all_written;
    test_begin("memory_flips");
    tree_initialize(1'b0);
    for (int n = 0; n < 10; n++) begin
      one_op(page, line_idx_t'(n * 6), 1'b1, status);
    end
    meta_written.delete();
    write_percent = 70;
    pages = 4 * MDC_LINES;
    page_base = page_idx_t'(1) << (PAGES_LOG2 - 1);
    new_ops = 1'b1;
    start = cycle;
    do begin
      tick(500);
      all_written = 1'b1;
      for (int level = 0; level <= TREE_LEVELS; level++) begin
        all_written &= meta_written.exists(path_addr(level, page));
      end
    end while (!all_written && cycle - start < 600000);
    drain("traffic before the flips");
    page_base = '0;
    check(all_written, "the path of the page was not written back");
    $display("[mde] memory_flips: path written back after %0d cycles", cycle - start);
    for (int level = TREE_LEVELS; level >= 0; level--) begin
      line_addr_t  target = path_addr(level, page);
      line_data_t  saved = meta_image[target];
      int unsigned faults = faults_seen;
      meta_image[target][1] = meta_image[target][1] ^ 64'h0000_0100_0000_0000;
      allow_fault = 1'b1;
      one_op(page, 6, 1'b0, status);
      allow_fault = 1'b0;
      tick(10);
      check(status == CTR_FAULT, $sformatf("flip of level %0d not answered CTR_FAULT", level));
      check(faults_seen == faults + 1, $sformatf(
            "flip of level %0d: %0d faults", level, faults_seen - faults));
      if (fault_log.size() > 0) begin
        fault_event_t last = fault_log[$];
        check(
            last.kind == (level == 0 ? FAULT_BLOCK_TAG : FAULT_NODE_TAG) && last.line_addr == target,
            $sformatf("flip of level %0d: fault type %0d at %h", level, last.kind, last.line_addr));
      end
      meta_image[target] = saved;
    end
    one_op(page, 6, 1'b0, status);
    check(status == CTR_OK, "read after the flips were undone failed");
    for (int n = 0; n < 10; n++) begin
      one_op(page, line_idx_t'(n * 6), 1'b0, status);
      check(status == CTR_OK, $sformatf("read-back of line %0d failed", n * 6));
    end
    test_end("memory_flips", checks_before);
  endtask

  // fill one cache set with dirty counter blocks, the first at the given page
  task automatic dirty_set(int unsigned first);
    ctr_status_e status;
    for (int w = 0; w < MDC_WAYS; w++) begin
      one_op(page_idx_t'(first + w * MDC_SETS), 2, 1'b1, status);
      check(status == CTR_OK, $sformatf("write to page %0d failed", first + w * MDC_SETS));
    end
  endtask

  // A tagger without a key during a chain makes the chain ask again, not discard.
  task automatic test_chain_no_key();
    int unsigned checks_before = checks;
    int unsigned faults;
    int unsigned no_key_ops = 0;
    int unsigned chain_keys = key_chain_requests;
    ctr_status_e status;
    test_begin("chain_no_key");
    tree_initialize(1'b0);

    // Drop the key requests of chains from the previous test that the
    // initialization stopped before their tag ops.
    keys_waiting.delete();
    dirty_set(5);
    faults = faults_seen;
    fork
      one_op(page_idx_t'(5 + MDC_WAYS * MDC_SETS), 2, 1'b0, status);
      begin
        // hold the key back from the first chain tag op for 400 cycles
        while (!(meta_tag_req_valid && meta_tag_req.chain)) tick();
        tagger_no_key = 1'b1;
        repeat (400) begin
          tick();
          if (meta_tag_req_valid && meta_tag_ready && meta_tag_req.chain) no_key_ops++;
        end
        tagger_no_key = 1'b0;
      end
    join
    tick(200);
    check(no_key_ops > 1, $sformatf("chain asked %0d times without a key", no_key_ops));
    check(key_chain_requests > chain_keys, "the chain did not ask for its victim's key");
    check(keys_unused() == 0, $sformatf(
          "%0d keys asked for without a tag op under them", keys_unused()));
    check(status == CTR_OK, "lookup behind a chain without a key not answered CTR_OK");
    check(!tree_failed && ctr_open, "tree failed after no_key answers to a chain");
    check(faults_seen == faults, $sformatf(
          "%0d faults for no_key answers to a chain", faults_seen - faults));
    for (int w = 0; w < MDC_WAYS; w++) begin
      one_op(page_idx_t'(5 + w * MDC_SETS), 2, 1'b0, status);
      check(status == CTR_OK, $sformatf("read-back of page %0d failed", 5 + w * MDC_SETS));
    end
    test_end("chain_no_key", checks_before);
  endtask

  // Wait for the lookups launched in an alarm. A walk held up by the chains
  // through the alarm can give up too, so CTR_KEY_WAIT is counted apart.
  task automatic wait_alarm_entries(string what, output int unsigned not_ok,
                                    output int unsigned key_waits);
    longint unsigned start = cycle;
    while (!entries_idle() && cycle - start <= 20000) tick();
    check(entries_idle(), $sformatf("%s: lookups still open after 20000 cycles", what));
    not_ok = 0;
    key_waits = 0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (launched[e] && entry[e].status == CTR_KEY_WAIT) key_waits++;
      else if (launched[e] && entry[e].status != CTR_OK) not_ok++;
      launched[e] = 1'b0;
    end
    $display("[mde] %s: %0d lookups beside the read answered CTR_KEY_WAIT", what, key_waits);
  endtask

  // A read whose walk waits for its keys through a health alarm, while chains
  // retry their tag ops, is answered CTR_KEY_WAIT once the walk's stopped
  // cycles pass KEY_WAIT_LIMIT. The type 8 entry is the tracker's, so the
  // engine logs none. Every cycle of the alarm is a stopped one, so the answer
  // comes more than the limit after the lookup and at most the allowance after
  // the limit counted from the first beat of the walk.
  localparam longint unsigned ALARM_LIMIT = 300;
  localparam longint unsigned ALARM_ALLOWANCE = 64;

  // stop derivation and let the tagger answer no_key at its own limit
  task automatic raise_alarm();
    $display("[mde] alarm raised with KEY_WAIT_LIMIT %0d", ALARM_LIMIT);
    key_wait_limit = 32'(ALARM_LIMIT);
    stalled = 1'b1;
    tagger_alarm = 1'b1;
    alarm_no_key_ops.delete();
    alarm_walk_ops = 0;
    alarm_chain_retries = 0;
    allow_fault = 1'b1;
  endtask

  task automatic test_walk_key_wait_alarm();
    int unsigned checks_before = checks;
    int unsigned faults;
    int unsigned not_ok;
    int unsigned key_waits;
    int unsigned chains_before;
    int unsigned retries_at_launch;
    longint unsigned launched_at;
    longint unsigned first_beat = 0;
    longint unsigned answered = 0;
    int unsigned target = 17;
    ctr_status_e status;
    test_begin("walk_key_wait_alarm");
    tree_initialize(1'b0);

    // write the target's block back to memory while keys are at hand
    one_op(page_idx_t'(target), 2, 1'b1, status);
    check(status == CTR_OK, "first write to the target page failed");
    for (int w = 1; w <= MDC_WAYS; w++) begin
      one_op(page_idx_t'(target + w * MDC_SETS), 2, 1'b1, status);
      check(status == CTR_OK, $sformatf("write to page %0d failed", target + w * MDC_SETS));
    end
    for (int c = 0; c < 4000 && !(&u_dut.u_evb.chain_idle); c++) tick();
    check(&u_dut.u_evb.chain_idle, "write-back of the target's block did not end");
    for (int s = 0; s < CHAIN_SLOTS; s++) begin
      dirty_set(3 + 2 * s);
    end

    // raise the alarm, start a chain in every slot, then read the target
    raise_alarm();
    faults = faults_seen;
    chains_before = chains_busy_max;
    chains_busy_max = 0;
    for (int s = 0; s < CHAIN_SLOTS; s++) begin
      for (int j = MDC_WAYS; j < MDC_WAYS + 2; j++) begin
        launch(page_idx_t'(3 + 2 * s + j * MDC_SETS), line_idx_t'(s), 1'b1);
      end
    end
    for (int c = 0; c < 3000 && chains_busy_max < CHAIN_SLOTS; c++) tick();
    tick(50);
    check(chains_busy_max == CHAIN_SLOTS, $sformatf(
          "%0d chains busy in the alarm, expected %0d", chains_busy_max, CHAIN_SLOTS));
    for (longint c = 0; c < 4 * ALARM_LIMIT && alarm_chain_retries == 0; c++) tick();
    check(alarm_chain_retries > 0, "no chain asked again after a no_key answer");
    retries_at_launch = alarm_chain_retries;
    check(entry[ENTRIES-1].state == ENTRY_IDLE, "no idle entry for the read");
    launched_at = cycle;
    entry[ENTRIES-1].state = ENTRY_LOOKUP;
    entry[ENTRIES-1].write = 1'b0;
    entry[ENTRIES-1].page = page_idx_t'(target);
    entry[ENTRIES-1].line = 2;
    entry[ENTRIES-1].status = CTR_OK;
    line_busy[page_idx_t'(target)][2] = 1'b1;
    while (entry[ENTRIES-1].state != ENTRY_IDLE && cycle - launched_at < 8 * ALARM_LIMIT) begin
      tick();
      if (first_beat == 0 && mem_rbeat_valid && mem_rbeat.id[MEM_ID_W-1-:3] == {MEM_CLASS_META, 1'b0}
          && mem_rbeat.beat == '0) begin
        first_beat = cycle;
      end
    end
    answered = cycle;
    status   = entry[ENTRIES-1].status;
    $display("[mde] read of page %0d answered %0d after %0d cycles, %0d after its first beat",
             target, status, answered - launched_at, first_beat == 0 ? 0 : answered - first_beat);
    $display("[mde] in the alarm: %0d walk tag ops taken, %0d chain tag ops taken again",
             alarm_walk_ops, alarm_chain_retries);
    check(entry[ENTRIES-1].state == ENTRY_IDLE, "read through the alarm not answered");
    check(status == CTR_KEY_WAIT, $sformatf("read answered %0d, expected CTR_KEY_WAIT", status));
    check(answered - launched_at > ALARM_LIMIT, $sformatf(
          "read answered %0d cycles into a wait of at least %0d",
          answered - launched_at,
          ALARM_LIMIT + 1
          ));
    check(first_beat != 0 && answered - first_beat <= ALARM_LIMIT + 1 + ALARM_ALLOWANCE, $sformatf(
          "read answered %0d cycles after its first beat, limit %0d",
          answered - first_beat,
          ALARM_LIMIT
          ));
    check(alarm_chain_retries > retries_at_launch, "no chain asked again while the read waited");
    check(alarm_walk_ops > 0, "no walk tag op taken during the alarm");
    tick(20);
    check(faults_seen == faults, $sformatf(
          "%0d engine faults for the read, expected none", faults_seen - faults));

    // clear the alarm: the chains end, the writes complete and the read passes
    stalled = 1'b0;
    tagger_alarm = 1'b0;
    key_wait_limit = 32'd4096;
    wait_alarm_entries("walk_key_wait_alarm", not_ok, key_waits);
    allow_fault = 1'b0;
    tick(400);
    check(not_ok == 0, $sformatf("%0d writes into the dirty sets failed", not_ok));
    check(!tree_failed && ctr_open, "tree failed after the alarm");
    one_op(page_idx_t'(target), 2, 1'b0, status);
    check(status == CTR_OK, "read of the target after the alarm failed");
    chains_busy_max = chains_before > CHAIN_SLOTS ? chains_before : CHAIN_SLOTS;
    test_end("walk_key_wait_alarm", checks_before);
  endtask

  // A tag answer of an older tree generation, put ahead of the real answer to
  // a chain's tag op, must be dropped. Taken as the chain's verify or seal
  // result, it would fail the chain or leave a wrong tag in the parent slot.
  task automatic test_stale_tag_answer();
    int unsigned checks_before = checks;
    int unsigned faults;
    int unsigned injected = 0;
    ctr_status_e status;
    test_begin("stale_tag_answer");
    tree_initialize(1'b0);
    dirty_set(7);
    faults = faults_seen;
    fork
      one_op(page_idx_t'(7 + MDC_WAYS * MDC_SETS), 2, 1'b0, status);
      begin
        // answer every chain tag op first with a stale copy
        // sample where the tagger takes its ops, after the stimulus of the cycle
        repeat (3000) begin
          tick();
          #2;
          if (meta_tag_req_valid && meta_tag_ready && meta_tag_req.chain) begin
            tag_pending_t stale;
            cie_mde_pkg::mde_tag_op_t op = cie_mde_pkg::mde_tag_op_t'(meta_tag_req.op);
            op.generation = op.generation - 1'b1;
            stale.answer = '{op: META_TAG_OP_W'(op), no_key: 1'b0, value: NODE_TAG_W'($urandom)};
            stale.due = cycle;
            tag_pending.push_front(stale);
            injected++;
          end
        end
      end
    join
    tick(200);
    check(injected > 0, "no chain tag op to answer with a stale copy");
    check(status == CTR_OK, "lookup behind a chain with stale answers not answered CTR_OK");
    check(!tree_failed && ctr_open, "tree failed after stale answers to a chain");
    check(faults_seen == faults, $sformatf(
          "%0d faults after stale answers to a chain", faults_seen - faults));
    for (int w = 0; w < MDC_WAYS; w++) begin
      one_op(page_idx_t'(7 + w * MDC_SETS), 2, 1'b0, status);
      check(status == CTR_OK, $sformatf("read-back of page %0d failed", 7 + w * MDC_SETS));
    end
    check(faults_seen == faults, $sformatf(
          "%0d faults in the read-back after stale answers", faults_seen - faults));
    test_end("stale_tag_answer", checks_before);
  endtask

  // A tree initialization while a chain waits for its tag answer stops the
  // chain. The initialization waits for the answer, drops it, and writes
  // nothing of the old tree.
  task automatic test_init_during_chain_tag(bit by_zeroize);
    int unsigned checks_before = checks;
    int unsigned faults;
    int unsigned root_writes = 0;
    int unsigned stale_writes = 0;
    bit seen = 1'b0;
    ctr_status_e status;
    string name = by_zeroize ? "zeroize_during_chain_tag" : "init_during_chain_tag";
    test_begin(name);
    tree_initialize(1'b0);
    dirty_set(9);
    faults = faults_seen;
    allow_unavailable = 1'b1;
    fork
      one_op(page_idx_t'(9 + MDC_WAYS * MDC_SETS), 2, 1'b0, status);
      begin
        for (int c = 0; c < 3000 && !seen; c++) begin
          tick();
          #2;
          seen = meta_tag_req_valid && meta_tag_ready && meta_tag_req.chain;
        end
        tagger_hold = 1'b1;
      end
    join
    check(seen, "no chain tag op before the initialization");
    fork
      tree_initialize(by_zeroize);
      begin
        // hold the answer well into the initialization, then count root writes
        // A write the eviction buffer handed over before the start may still
        // reach memory, so writes are counted where the buffer hands them over.
        while (!tree_busy) tick();
        for (int c = 0; c < 300; c++) begin
          tick();
          stale_writes += int'(u_dut.meta_write_valid && u_dut.meta_write_ready);
        end
        check(tree_busy, "initialization ended with a chain tag answer outstanding");
        tagger_hold = 1'b0;
        while (tree_busy) begin
          tick();
          root_writes += int'(u_dut.root_write);
          stale_writes += int'(u_dut.meta_write_valid && u_dut.meta_write_ready);
        end
      end
    join
    wait fork;
    tick(200);
    check(root_writes == 0, $sformatf("%0d root writes during the initialization", root_writes));
    check(stale_writes == 0, $sformatf(
          "%0d metadata lines handed to memory during the initialization", stale_writes));
    check(faults_seen == faults, $sformatf(
          "%0d faults for a chain stopped by an initialization", faults_seen - faults));
    check(!tree_failed && ctr_open, "tree not open after the initialization");
    allow_unavailable = 1'b0;
    for (int w = 0; w <= MDC_WAYS; w++) begin
      one_op(page_idx_t'(9 + w * MDC_SETS), 2, 1'b0, status);
      check(status == CTR_OK, $sformatf(
            "read of page %0d after the initialization failed", 9 + w * MDC_SETS));
    end
    test_end(name, checks_before);
  endtask

  // A parent fetch that fails discards the chain and fails the tree.
  task automatic test_chain_discard();
    int unsigned checks_before = checks;
    int unsigned faults;
    int unsigned parent_reads;
    page_idx_t image_pages[$] = '{24};
    int unsigned page = 24;
    line_addr_t parent = node_addr(1, page_idx_t'(page));
    ctr_status_e status;
    test_begin("chain_discard");
    image_tree(image_pages);
    one_op(page_idx_t'(page), 3, 1'b1, status);
    check(status == CTR_OK, "write to the image page failed");

    // push the L1 node out with pages whose L1 nodes share its set
    for (int k = 1; k <= 2 * MDC_WAYS; k++) begin
      one_op(page_idx_t'(page + 1 + 8 * MDC_SETS * k), 0, 1'b0, status);
      check(status == CTR_OK, $sformatf("read %0d beside the L1 node failed", k));
    end
    parent_reads = meta_reads_of.exists(parent) ? meta_reads_of[parent] : 0;
    meta_written.delete();
    read_error_once[parent] = 1;
    faults = faults_seen;

    // then push out the dirty block with dirty blocks, so that its chain fetches the L1 node
    allow_unavailable = 1'b1;
    for (int j = 1; j <= 8 * MDC_WAYS && !tree_failed; j++) begin
      one_op(page_idx_t'(page + MDC_SETS * j), 0, 1'b1, status);
    end
    tick(200);
    if (trace) begin
      $display("[mde] chain_discard: block written %0d, L1 fetched %0d", meta_written.exists(
               block_addr(page_idx_t'(page))), meta_reads_of.exists(parent
               ) ? meta_reads_of[parent] - parent_reads : 0);
    end
    read_error_once.delete(parent);
    check(meta_reads_of.exists(parent) && meta_reads_of[parent] > parent_reads,
          "the chain did not fetch the evicted L1 node");
    check(tree_failed && !ctr_open, "tree not failed after a discarded chain");
    check(faults_seen == faults + 1, $sformatf(
          "%0d faults for a discarded chain", faults_seen - faults));
    if (fault_log.size() > 0) begin
      check(
          fault_log[$].kind == FAULT_CHAIN_DISCARD && fault_log[$].internal
            && fault_log[$].line_addr == parent,
          $sformatf("discard fault type %0d at %h", fault_log[$].kind, fault_log[$].line_addr));
    end
    one_op(5, 2, 1'b0, status);
    check(status == CTR_UNAVAILABLE, "lookup in the failed state not answered CTR_UNAVAILABLE");
    allow_unavailable = 1'b0;
    tree_initialize(1'b1);
    check(!tree_failed, "tree still failed after an initialization");
    one_op(5, 2, 1'b0, status);
    check(status == CTR_OK, "lookup after the initialization failed");
    test_end("chain_discard", checks_before);
  endtask

  // A verified node whose set holds only dirty lines evicts one and is installed.
  task automatic test_walk_dirty_victim();
    int unsigned checks_before = checks;
    page_idx_t image_pages[$] = '{24};
    int unsigned page = 24;
    line_addr_t node = node_addr(1, page_idx_t'(page));
    int unsigned node_set = (page >> 3) % MDC_SETS;
    int unsigned writes;
    ctr_status_e status;
    test_begin("walk_dirty_victim");
    image_tree(image_pages);
    dirty_set(node_set);
    meta_reads_of.delete();
    meta_written.delete();
    writes = meta_writes;
    one_op(page_idx_t'(page), 5, 1'b0, status);
    check(status == CTR_OK, "read of the image page failed");
    check(meta_writes > writes, "no dirty line left the node's set");
    // the walk goes on past the eviction and installs the block it fetched
    check(reads_of(block_addr(page_idx_t'(page))) == 1, $sformatf(
          "block fetched %0d times, expected once", reads_of(block_addr(page_idx_t'(page)))));
    for (int w = 0; w < MDC_WAYS; w++) begin
      if (meta_written.exists(block_addr(page_idx_t'(node_set + w * MDC_SETS)))) begin
        $display("[mde] walk_dirty_victim: page %0d written back", node_set + w * MDC_SETS);
      end
    end

    // a page beside it under the same node walks from the installed node
    one_op(page_idx_t'(page + 1), 5, 1'b0, status);
    check(status == CTR_OK, "read of the page beside the image page failed");
    check(meta_reads_of.exists(node) && meta_reads_of[node] == 1, $sformatf(
          "L1 node fetched %0d times, expected once",
          meta_reads_of.exists(
              node
          ) ? meta_reads_of[node] : 0
          ));
    for (int w = 0; w < MDC_WAYS; w++) begin
      one_op(page_idx_t'(node_set + w * MDC_SETS), 2, 1'b0, status);
      check(status == CTR_OK, $sformatf("read-back of page %0d failed", node_set + w * MDC_SETS));
    end
    test_end("walk_dirty_victim", checks_before);
  endtask

  // Pages in different top subtrees walk at once, each fetching its own path.
  task automatic test_parallel_walks();
    int unsigned checks_before = checks;
    page_idx_t image_pages[$];
    int unsigned not_ok;
    test_begin("parallel_walks");
    for (int k = 0; k < WALK_SLOTS; k++) begin
      image_pages.push_back(page_idx_t'((k << (PAGES_LOG2 - 3)) | (5 * k + 1)));
    end
    image_tree(image_pages);
    meta_reads_of.delete();
    walks_busy_max = 0;
    foreach (image_pages[i]) begin
      launch(image_pages[i], line_idx_t'(3 * i), 1'b0);
    end
    wait_entries("parallel_walks", not_ok);
    check(not_ok == 0, $sformatf("%0d parallel walks not answered CTR_OK", not_ok));
    check(walks_busy_max == WALK_SLOTS, $sformatf(
          "at most %0d walks at once, expected %0d", walks_busy_max, WALK_SLOTS));
    // A fill of one walk may evict a line that another has just installed in
    // the same set, so a level can be fetched again by a later walk.
    foreach (image_pages[i]) begin
      for (int level = 0; level <= TREE_LEVELS; level++) begin
        line_addr_t line_addr = level == 0 ? block_addr(
            image_pages[i]
        ) : node_addr(
            level, image_pages[i]
        );
        check(reads_of(line_addr) >= 1, $sformatf(
              "level %0d of page %0d never fetched", level, image_pages[i]));
      end
    end
    test_end("parallel_walks", checks_before);
  endtask

  // The cache's own tags are read here only to set up a test, never to check a result.
  function automatic bit line_cached(int level, page_idx_t page);
    meta_key_t key = cie_mde_pkg::level_key(cie_mde_pkg::level_t'(level), page);
    for (int w = 0; w < MDC_WAYS; w++) begin
      int unsigned line = (int'(key.index[MDC_SET_W-1:0]) << MDC_WAY_W) | w;
      if (u_dut.u_mdc.u_lines.line_valid_q[line]
          && u_dut.u_mdc.u_lines.line_tag_q[line] == {key.kind, key.index[META_INDEX_W-1:MDC_SET_W]}) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // A tree initialization while every chain slot is busy stops the chains
  // without a fault, and the pages read back under the new tree.
  task automatic test_init_under_chains();
    int unsigned checks_before = checks;
    int unsigned faults;
    int unsigned not_ok;
    ctr_status_e status;
    test_begin("init_under_chains");
    tree_initialize(1'b0);
    for (int s = 0; s < CHAIN_SLOTS; s++) begin
      dirty_set(3 + 2 * s);
    end
    faults = faults_seen;
    chains_busy_max = 0;
    tagger_hold = 1'b1;
    for (int s = 0; s < CHAIN_SLOTS; s++) begin
      for (int j = MDC_WAYS; j < MDC_WAYS + 3; j++) begin
        launch(page_idx_t'(3 + 2 * s + j * MDC_SETS), line_idx_t'(s), 1'b1);
      end
    end
    for (int c = 0; c < 3000 && chains_busy_max < CHAIN_SLOTS; c++) tick();
    check(chains_busy_max == CHAIN_SLOTS, $sformatf(
          "at most %0d chains at once before the initialization", chains_busy_max));
    allow_unavailable = 1'b1;
    fork
      tree_initialize(1'b0);
      begin
        while (!tree_busy) tick();
        tick(300);
        tagger_hold = 1'b0;
      end
    join
    wait_entries("init_under_chains", not_ok);
    tick(200);
    allow_unavailable = 1'b0;
    check(faults_seen == faults, $sformatf(
          "%0d faults for chains stopped by an initialization", faults_seen - faults));
    check(!tree_failed && ctr_open, "tree not open after the initialization");
    for (int s = 0; s < CHAIN_SLOTS; s++) begin
      one_op(page_idx_t'(3 + 2 * s), 2, 1'b0, status);
      check(status == CTR_OK, $sformatf(
            "read of page %0d after the initialization failed", 3 + 2 * s));
    end
    test_end("init_under_chains", checks_before);
  endtask

  // A walk whose path meets a running chain keeps its slot, waits for the
  // chain to end and probes again, so the lookup behind it starts one walk.
  task automatic test_walk_waits_for_chain();
    int unsigned checks_before = checks;
    page_idx_t image_pages[$] = '{40, 41};
    line_addr_t node = node_addr(1, 40);
    int unsigned not_ok;
    int unsigned node_reads;
    int unsigned holds;
    ctr_status_e status;
    test_begin("walk_waits_for_chain");
    image_tree(image_pages);
    one_op(41, 6, 1'b1, status);
    check(status == CTR_OK, "write to page 41 failed");
    for (int k = 1; k <= 4 * MDC_WAYS && line_cached(1, 40); k++) begin
      one_op(page_idx_t'(42 + 8 * MDC_SETS * k), 0, 1'b0, status);
      check(status == CTR_OK, $sformatf("read %0d beside the L1 node failed", k));
      if (line_cached(1, 40)) begin
        one_op(page_idx_t'(43 + 8 * MDC_SETS * k), 0, 1'b0, status);
        check(status == CTR_OK, $sformatf("second read %0d beside the L1 node failed", k));
      end
    end
    check(!line_cached(1, 40), "the shared L1 node is still cached");
    node_reads  = reads_of(node);

    // hold the tag answers, so the chain of block 41 stops at its node
    tagger_hold = 1'b1;
    for (int j = 1; j <= MDC_WAYS + 2; j++) begin
      launch(page_idx_t'(41 + MDC_SETS * j), line_idx_t'(j), 1'b1);
    end
    for (int c = 0; c < 3000 && reads_of(node) == node_reads; c++) tick();
    check(reads_of(node) > node_reads, "no chain fetched the L1 node");

    // a read under the same node waits on the chain's node entry
    holds = walk_node_holds;
    walk_starts_of_page = 0;
    watched_page = 40;
    launch(40, 3, 1'b0);
    tick(400);
    tagger_hold = 1'b0;
    wait_entries("walk_waits_for_chain", not_ok);
    tick(400);
    check(not_ok == 0, $sformatf("%0d lookups beside the chain failed", not_ok));
    check(walk_starts_of_page == 1, $sformatf(
          "%0d walks started for page 40, expected one", walk_starts_of_page));
    check(walk_node_holds > holds, "the walk never waited on the chain's node entry");
    check(reads_of(node) == node_reads + 1, $sformatf(
          "L1 node fetched %0d times beside the chain, expected once", reads_of(node) - node_reads
          ));
    check(!tree_failed && ctr_open, "tree failed with a walk waiting for a chain");
    one_op(41, 6, 1'b0, status);
    check(status == CTR_OK, "read-back of page 41 failed");
    test_end("walk_waits_for_chain", checks_before);
  endtask

  // A read whose walk is held on the node entry of a chain that keeps getting
  // no_key through a health alarm is answered CTR_KEY_WAIT once the walk's
  // stopped cycles pass KEY_WAIT_LIMIT. The walk holds nothing in flight, so
  // it ends at once and the engine logs no fault.
  task automatic test_walk_held_key_wait_alarm();
    int unsigned checks_before = checks;
    page_idx_t image_pages[$] = '{40, 41};
    line_addr_t node = node_addr(1, 40);
    int unsigned not_ok;
    int unsigned key_waits;
    int unsigned node_reads;
    int unsigned holds;
    int unsigned faults;
    int unsigned retries_at_hold;
    longint unsigned launched_at;
    longint unsigned held_at = 0;
    longint unsigned answered;
    ctr_status_e status;
    test_begin("walk_held_key_wait_alarm");
    image_tree(image_pages);
    one_op(41, 6, 1'b1, status);
    check(status == CTR_OK, "write to page 41 failed");
    for (int k = 1; k <= 4 * MDC_WAYS && line_cached(1, 40); k++) begin
      one_op(page_idx_t'(42 + 8 * MDC_SETS * k), 0, 1'b0, status);
      check(status == CTR_OK, $sformatf("read %0d beside the L1 node failed", k));
      if (line_cached(1, 40)) begin
        one_op(page_idx_t'(43 + 8 * MDC_SETS * k), 0, 1'b0, status);
        check(status == CTR_OK, $sformatf("second read %0d beside the L1 node failed", k));
      end
    end
    check(!line_cached(1, 40), "the shared L1 node is still cached");
    node_reads = reads_of(node);

    // raise the alarm, so the chain of block 41 stops at its node
    raise_alarm();
    faults = faults_seen;
    for (int j = 1; j <= MDC_WAYS + 2; j++) begin
      launch(page_idx_t'(41 + MDC_SETS * j), line_idx_t'(j), 1'b1);
    end
    for (int c = 0; c < 3000 && reads_of(node) == node_reads; c++) tick();
    check(reads_of(node) > node_reads, "no chain fetched the L1 node");
    for (longint c = 0; c < 4 * ALARM_LIMIT && alarm_chain_retries == 0; c++) tick();
    check(alarm_chain_retries > 0, "no chain asked again after a no_key answer");

    // read under the same node, and time the hold of its walk
    check(entry[ENTRIES-1].state == ENTRY_IDLE, "no idle entry for the read");
    holds = walk_node_holds;
    walk_starts_of_page = 0;
    watched_page = 40;
    launched_at = cycle;
    entry[ENTRIES-1].state = ENTRY_LOOKUP;
    entry[ENTRIES-1].write = 1'b0;
    entry[ENTRIES-1].page = 40;
    entry[ENTRIES-1].line = 3;
    entry[ENTRIES-1].status = CTR_OK;
    line_busy[40][3] = 1'b1;
    retries_at_hold = alarm_chain_retries;
    while (entry[ENTRIES-1].state != ENTRY_IDLE && cycle - launched_at < 8 * ALARM_LIMIT) begin
      tick();
      for (int s = 0; s < WALK_SLOTS && held_at == 0; s++) begin
        if (walk_state(
                s
            ) == cie_mde_pkg::WALK_HELD && u_dut.u_walks.page[s] == page_idx_t'(40)) begin
          held_at = cycle;
        end
      end
    end
    answered = cycle;
    status   = entry[ENTRIES-1].status;
    $display("[mde] read of page 40 answered %0d after %0d cycles, %0d after its walk was held",
             status, answered - launched_at, held_at == 0 ? 0 : answered - held_at);
    $display("[mde] in the alarm: %0d chain tag ops taken again while the read waited",
             alarm_chain_retries - retries_at_hold);

    // check the answer, its timing and the hold
    check(entry[ENTRIES-1].state == ENTRY_IDLE, "read held through the alarm not answered");
    check(status == CTR_KEY_WAIT, $sformatf("read answered %0d, expected CTR_KEY_WAIT", status));
    check(answered - launched_at > ALARM_LIMIT, $sformatf(
          "read answered %0d cycles into a wait of at least %0d",
          answered - launched_at,
          ALARM_LIMIT + 1
          ));
    check(held_at != 0 && answered - held_at <= ALARM_LIMIT + 1 + ALARM_ALLOWANCE, $sformatf(
          "read answered %0d cycles after its walk was held, limit %0d",
          answered - held_at,
          ALARM_LIMIT
          ));
    check(walk_node_holds > holds, "the walk never waited on the chain's node entry");
    check(walk_starts_of_page == 1, $sformatf(
          "%0d walks started for page 40, expected one", walk_starts_of_page));
    check(alarm_chain_retries > retries_at_hold, "no chain asked again while the read waited");
    tick(20);
    check(faults_seen == faults, $sformatf(
          "%0d engine faults for the read, expected none", faults_seen - faults));

    // clear the alarm: the chain ends, the writes complete and the read passes
    stalled = 1'b0;
    tagger_alarm = 1'b0;
    key_wait_limit = 32'd4096;
    wait_alarm_entries("walk_held_key_wait_alarm", not_ok, key_waits);
    allow_fault = 1'b0;
    tick(400);
    check(not_ok == 0, $sformatf("%0d writes beside the chain failed", not_ok));
    check(!tree_failed && ctr_open, "tree failed after the alarm");
    check(reads_of(node) == node_reads + 1, $sformatf(
          "L1 node fetched %0d times through the alarm, expected once", reads_of(node) - node_reads
          ));
    one_op(40, 3, 1'b0, status);
    check(status == CTR_OK, "read of page 40 after the alarm failed");
    one_op(41, 6, 1'b0, status);
    check(status == CTR_OK, "read-back of page 41 failed");
    test_end("walk_held_key_wait_alarm", checks_before);
  endtask

  // Four write-back chains hold the four L1 nodes of one set through a
  // health alarm. The victims are counter blocks under those nodes, all in
  // one victim set, and the writers that evict them are pages of the victim
  // set whose nodes lie in other sets. No line is written back before the
  // alarm, so every walk in it creates its lines as zeros and needs no key.
  // Set 5 holds none of the victims' upper nodes on either build.
  localparam int unsigned HELD_SET = 5;
  localparam int unsigned VICTIM_SET = (8 * HELD_SET) % MDC_SETS;

  // A request that gives up at the key-wait limit is answered within this
  // many cycles after its count passes KEY_WAIT_LIMIT.
  localparam longint unsigned KEY_WAIT_ANSWER_BOUND = 256;

  function automatic int unsigned set_of(int level, page_idx_t page);
    meta_key_t key = cie_mde_pkg::level_key(cie_mde_pkg::level_t'(level), page);
    return int'(key.index[MDC_SET_W-1:0]);
  endfunction

  // whether a page's lines from the given level up stay out of the held set,
  // the victim set and the seven sets after it, which take the blocks beside
  // the writers
  function automatic bit path_clear(page_idx_t page, int first_level);
    for (int level = first_level; level <= TREE_LEVELS; level++) begin
      int unsigned set = set_of(level, page);
      if (set == HELD_SET || (set >= VICTIM_SET && set < VICTIM_SET + 8)) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic int unsigned held_ways(int unsigned set);
    int unsigned count = 0;
    for (int w = 0; w < MDC_WAYS; w++) begin
      count += 32'(u_dut.u_mdc.u_lines.line_held_q[(set<<MDC_WAY_W)|w]);
    end
    return count;
  endfunction

  // The cache's victim pointer and line flags are read here only to set up
  // the evictions. With every way of a set dirty and free to go, the next
  // fill there evicts the way under the pointer. Returns the index of the
  // page whose block sits in that way, or -1.
  function automatic int block_ahead(int unsigned set, page_idx_t blocks[$]);
    int unsigned line = (set << MDC_WAY_W) | int'(u_dut.u_mdc.u_lines.victim_rr_q);
    for (int w = 0; w < MDC_WAYS; w++) begin
      int unsigned way_line = (set << MDC_WAY_W) | w;
      bit dirty = u_dut.u_mdc.u_lines.line_valid_q[way_line]
          && u_dut.u_mdc.u_lines.line_dirty_q[way_line];
      bit skipped = u_dut.u_mdc.u_lines.line_keep_q[way_line]
          || u_dut.u_mdc.u_lines.line_held_q[way_line];
      if (!dirty || skipped) return -1;
    end
    foreach (blocks[k]) begin
      meta_key_t key = cie_mde_pkg::level_key('0, blocks[k]);
      meta_tag_t tag = {key.kind, key.index[META_INDEX_W-1:MDC_SET_W]};
      if (u_dut.u_mdc.u_lines.line_tag_q[line] == tag) return k;
    end
    return -1;
  endfunction

  function automatic bit alarm_settled();
    return entries_idle() && &u_dut.u_evb.chain_idle && held_ways(HELD_SET) == 0;
  endfunction

  // first cycle in which the cache chooses a way for a watched fill, and the
  // refusals of that fill
  bit fill_watch;
  meta_key_t watched_fill;
  longint unsigned fill_choose_at;
  int unsigned fill_refusals;

  always @(negedge clk) begin
    if (rst_n && fill_watch && u_dut.u_mdc.u_lines.fill_state_q == FILL_CHOOSE
        && u_dut.u_mdc.u_lines.fill_q.key == watched_fill) begin
      if (fill_choose_at == 0) fill_choose_at = cycle;
      if (u_dut.mdc_fill_refused) fill_refusals++;
    end
  end

  // start a lookup on the first idle entry and return that entry
  task automatic launch_entry(page_idx_t page, line_idx_t line, bit write, output int e);
    e = -1;
    for (int i = 0; i < ENTRIES && e < 0; i++) begin
      if (entry[i].state == ENTRY_IDLE) e = i;
    end
    check(e >= 0, $sformatf("no idle entry for page %0d", page));
    launch(page, line, write);
  endtask

  // A walk whose block falls in the held set has its fill refused and waits
  // for a release. It is answered CTR_KEY_WAIT once its stopped cycles pass
  // KEY_WAIT_LIMIT, and the type 8 entry is the tracker's, so the engine
  // logs none. A walk in other sets started after the refusal must fill and
  // be answered in the meantime. After the alarm the chains end, the holds
  // are released and the blocked block walks and is installed.
  task automatic test_walk_blocked_set_alarm();
    int unsigned checks_before = checks;
    page_idx_t victims[$];
    page_idx_t writers[$];
    page_idx_t blocked_page;
    page_idx_t passing_page;
    int blocked_entries[2];
    int passing_entries[2];
    longint unsigned blocked_answers[2] = '{0, 0};
    longint unsigned passing_answers[2] = '{0, 0};
    longint unsigned first_blocked_answer;
    longint unsigned start;
    int unsigned meta_writes_before;
    int unsigned faults;
    ctr_status_e status;
    test_begin("walk_blocked_set_alarm");
    tree_initialize(1'b0);
    keys_waiting.delete();
    meta_writes_before = meta_writes;

    // pick the victims, the writers, a blocked page in the held set and a
    // passing page clear of both sets
    for (int k = 0; k < CHAIN_SLOTS; k++) begin
      victims.push_back(page_idx_t'(8 * (HELD_SET + k * MDC_SETS)));
    end
    for (int t = 0; writers.size() < CHAIN_SLOTS; t++) begin
      page_idx_t page = page_idx_t'(VICTIM_SET + t * MDC_SETS);
      if (path_clear(page, 1)) writers.push_back(page);
    end
    blocked_page = page_idx_t'(HELD_SET);
    while (!path_clear(blocked_page, 1)) blocked_page += page_idx_t'(MDC_SETS);
    passing_page = page_idx_t'(1) << (PAGES_LOG2 - 1);
    while (!path_clear(passing_page, 0)) passing_page++;
    $display("[mde] held set %0d, victim set %0d, blocked page %0d, passing page %0d", HELD_SET,
             VICTIM_SET, blocked_page, passing_page);

    // write the victims and bring in the writers' L1 nodes while keys are at hand
    foreach (victims[k]) begin
      one_op(victims[k], 2, 1'b1, status);
      check(status == CTR_OK, $sformatf("write to victim page %0d failed", victims[k]));
    end
    foreach (writers[i]) begin
      one_op(writers[i] + 1'b1, 0, 1'b0, status);
      check(status == CTR_OK, $sformatf("read beside writer page %0d failed", writers[i]));
    end
    check(meta_writes == meta_writes_before, "a metadata line was written back before the alarm");
    foreach (victims[k]) begin
      check(line_cached(0, victims[k]) && line_cached(1, victims[k]), $sformatf(
            "block or L1 node of victim page %0d not cached", victims[k]));
    end

    // raise the alarm
    raise_alarm();
    faults = faults_seen;

    // Evict one victim per writer. Each writer's block is the only fill
    // between two evictions, so the victim pointer moves on by one way each
    // time and never points at a writer's block, whose chain would hold a
    // node outside the held set.
    foreach (writers[i]) begin
      int k = block_ahead(VICTIM_SET, victims);
      check(k >= 0, $sformatf("no victim block under the victim pointer for writer %0d", i));
      check(line_cached(1, writers[i]), $sformatf(
            "L1 node of writer page %0d not cached", writers[i]));
      one_op(writers[i], 2, 1'b1, status);
      check(status == CTR_OK, $sformatf("write to writer page %0d failed", writers[i]));
      if (k >= 0) begin
        check(!line_cached(0, victims[k]), $sformatf("victim page %0d not evicted", victims[k]));
      end
    end
    for (int c = 0; c < 200 && held_ways(HELD_SET) < MDC_WAYS; c++) tick();
    $display("[mde] %0d ways of set %0d held, %0d chains busy", held_ways(HELD_SET), HELD_SET,
             CHAIN_SLOTS - $countones(u_dut.u_evb.chain_idle));
    check(held_ways(HELD_SET) == MDC_WAYS, $sformatf(
          "%0d ways of the held set held, expected %0d", held_ways(HELD_SET), MDC_WAYS));
    foreach (victims[k]) begin
      check(line_cached(1, victims[k]), $sformatf(
            "L1 node of victim page %0d left the cache", victims[k]));
    end
    for (longint c = 0; c < 4 * ALARM_LIMIT && alarm_chain_retries == 0; c++) tick();
    check(alarm_chain_retries > 0, "no chain asked again after a no_key answer");

    // start the blocked walk, and the passing walk once the blocked fill has reached the cache
    watched_fill = cie_mde_pkg::level_key('0, blocked_page);
    fill_choose_at = 0;
    fill_refusals = 0;
    fill_watch = 1'b1;
    launch_entry(blocked_page, 2, 1'b0, blocked_entries[0]);
    launch_entry(blocked_page, 5, 1'b1, blocked_entries[1]);
    for (int c = 0; c < 2000 && fill_choose_at == 0; c++) tick();
    check(fill_choose_at != 0, "the fill of the blocked page never reached the cache");
    launch_entry(passing_page, 3, 1'b0, passing_entries[0]);
    launch_entry(passing_page, 6, 1'b1, passing_entries[1]);
    while ((blocked_answers[0] == 0 || blocked_answers[1] == 0)
           && cycle - fill_choose_at < 8 * ALARM_LIMIT) begin
      tick();
      for (int i = 0; i < 2; i++) begin
        if (blocked_answers[i] == 0 && entry[blocked_entries[i]].state == ENTRY_IDLE) begin
          blocked_answers[i] = cycle;
        end
        if (passing_answers[i] == 0 && entry[passing_entries[i]].state == ENTRY_IDLE) begin
          passing_answers[i] = cycle;
        end
      end
    end
    first_blocked_answer = blocked_answers[0] < blocked_answers[1] ? blocked_answers[0]
        : blocked_answers[1];
    $display("[mde] blocked fill refused %0d times, page %0d answered %0d and %0d cycles after",
             fill_refusals, blocked_page,
             blocked_answers[0] == 0 ? 0 : blocked_answers[0] - fill_choose_at,
             blocked_answers[1] == 0 ? 0 : blocked_answers[1] - fill_choose_at);
    $display("[mde] passing page %0d answered %0d and %0d cycles after the refused fill",
             passing_page, passing_answers[0] == 0 ? 0 : passing_answers[0] - fill_choose_at,
             passing_answers[1] == 0 ? 0 : passing_answers[1] - fill_choose_at);

    // check the refusal, the passing walk and the blocked walk's answers
    check(fill_refusals == 1, $sformatf(
          "fill into the held set refused %0d times in the alarm, expected once", fill_refusals));
    for (int i = 0; i < 2; i++) begin
      longint unsigned delay = blocked_answers[i] - fill_choose_at;
      bit passed_first = first_blocked_answer == 0 || passing_answers[i] < first_blocked_answer;
      bit in_bound = delay > ALARM_LIMIT && delay <= ALARM_LIMIT + 2 + KEY_WAIT_ANSWER_BOUND;
      check(passing_answers[i] != 0 && entry[passing_entries[i]].status == CTR_OK, $sformatf(
            "lookup %0d of the passing page not answered CTR_OK in the alarm", i));
      check(passed_first, $sformatf(
            "lookup %0d of the passing page answered after the blocked page", i));
      check(blocked_answers[i] != 0 && entry[blocked_entries[i]].status == CTR_KEY_WAIT, $sformatf(
            "lookup %0d of the blocked page not answered CTR_KEY_WAIT in the alarm", i));
      // The count starts in the cycle after the refusal and passes the limit
      // in the cycle after it reaches it.
      check(blocked_answers[i] == 0 || in_bound, $sformatf(
            "blocked page answered %0d cycles after its refusal, expected %0d to %0d",
            delay,
            ALARM_LIMIT + 1,
            ALARM_LIMIT + 2 + KEY_WAIT_ANSWER_BOUND
            ));
    end
    tick(20);
    check(faults_seen == faults, $sformatf(
          "%0d engine faults for the blocked walk, expected none", faults_seen - faults));

    // clear the alarm: the chains end and release the held set
    stalled = 1'b0;
    tagger_alarm = 1'b0;
    key_wait_limit = 32'd4096;
    fill_watch = 1'b0;
    // The releases leave one a cycle, after their chains have gone idle.
    start = cycle;
    while (!alarm_settled() && cycle - start < 20000) begin
      tick();
    end
    check(entries_idle(), "lookups still open after the alarm");
    check(&u_dut.u_evb.chain_idle, "write-back chains still busy after the alarm");
    check(held_ways(HELD_SET) == 0, $sformatf(
          "%0d ways of the held set still held after the chains ended", held_ways(HELD_SET)));
    for (int e = 0; e < ENTRIES; e++) launched[e] = 1'b0;
    allow_fault = 1'b0;
    check(!tree_failed && ctr_open, "tree failed after the alarm");

    // the blocked block walks once and is installed, so its next read hits
    watched_page = blocked_page;
    walk_starts_of_page = 0;
    one_op(blocked_page, 2, 1'b0, status);
    check(status == CTR_OK, "read of the blocked page after the alarm failed");
    one_op(blocked_page, 5, 1'b0, status);
    check(status == CTR_OK, "second read of the blocked page after the alarm failed");
    check(walk_starts_of_page == 1, $sformatf(
          "%0d walks of the blocked page after the alarm, expected one", walk_starts_of_page));

    // read back the written-back victims, the writers and the passing page
    foreach (victims[k]) begin
      one_op(victims[k], 2, 1'b0, status);
      check(status == CTR_OK, $sformatf("read-back of victim page %0d failed", victims[k]));
    end
    foreach (writers[i]) begin
      one_op(writers[i], 2, 1'b0, status);
      check(status == CTR_OK, $sformatf("read-back of writer page %0d failed", writers[i]));
    end
    one_op(passing_page, 6, 1'b0, status);
    check(status == CTR_OK, "read-back of the passing page failed");
    test_end("walk_blocked_set_alarm", checks_before);
  endtask

  // A dirty block whose chain waits at its uncached L1 node stays open in the
  // eviction buffer. A write lookup and an increment without a lookup are
  // answered from the entry without a walk, and the block carries both
  // minors through its write-back. Once the block is sealed, an increment is
  // answered RETRY and the write then waits for the entry to retire.
  task automatic test_evb_open_write();
    int unsigned checks_before = checks;
    page_idx_t image_pages[$] = '{40, 41};
    line_addr_t node = node_addr(1, 40);
    int unsigned not_ok;
    int unsigned node_reads;
    int unsigned lookup_hits;
    int unsigned increments;
    int unsigned retries;
    ctr_status_e status;
    test_begin("evb_open_write");
    image_tree(image_pages);
    one_op(41, 6, 1'b1, status);
    check(status == CTR_OK, "write to page 41 failed");
    for (int k = 1; k <= 4 * MDC_WAYS && line_cached(1, 40); k++) begin
      one_op(page_idx_t'(42 + 8 * MDC_SETS * k), 0, 1'b0, status);
      check(status == CTR_OK, $sformatf("read %0d beside the L1 node failed", k));
      if (line_cached(1, 40)) begin
        one_op(page_idx_t'(43 + 8 * MDC_SETS * k), 0, 1'b0, status);
        check(status == CTR_OK, $sformatf("second read %0d beside the L1 node failed", k));
      end
    end
    check(!line_cached(1, 40), "the shared L1 node is still cached");
    node_reads  = reads_of(node);

    // hold the tag answers, so the chain of block 41 stops at its node
    tagger_hold = 1'b1;
    for (int j = 1; j <= MDC_WAYS + 2; j++) begin
      launch(page_idx_t'(41 + MDC_SETS * j), line_idx_t'(j), 1'b1);
    end
    for (int c = 0; c < 3000 && reads_of(node) == node_reads; c++) tick();
    check(reads_of(node) > node_reads, "no chain fetched the L1 node");
    check(block_in_state(41, cie_mde_pkg::EVB_OPEN), "block 41 is not open in the buffer");

    // a write lookup and a direct increment go into the open entry
    lookup_hits = evb_lookup_hits;
    increments = evb_increments;
    walk_starts_of_page = 0;
    watched_page = 41;
    side_write(41, 7, 1'b0, '0, status);
    check(status == CTR_OK, "write to the open block not answered CTR_OK");
    retries = incr_retries;
    side_write(41, 8, 1'b1, counter_of(41, 8).major, status);
    check(status == CTR_OK && incr_retries == retries,
          "increment of the open block without a lookup not answered OK at once");
    check(evb_lookup_hits > lookup_hits, "the write lookup was not answered from the entry");
    check(evb_increments == increments + 2, $sformatf(
          "%0d increments taken by the entry, expected 2", evb_increments - increments));
    check(walk_starts_of_page == 0, $sformatf(
          "%0d walks started for the open block", walk_starts_of_page));

    // once sealed, an increment is answered RETRY and the write walks
    bresp_delay = 300;
    tagger_hold = 1'b0;
    wait_block_sealed(41);
    retries = incr_retries;
    side_write(41, 9, 1'b1, counter_of(41, 9).major, status);
    check(status == CTR_OK && incr_retries == retries + 1,
          "increment of the sealed block not answered RETRY once");
    check(walk_starts_of_page == 1, $sformatf(
          "%0d walks for the sealed block, expected one", walk_starts_of_page));
    wait_entries("evb_open_write", not_ok);
    bresp_delay = 0;
    tick(400);
    check(not_ok == 0, $sformatf("%0d writes beside the open block failed", not_ok));
    check(!tree_failed && ctr_open, "tree failed with writes into an open entry");

    // the minors taken in the entry come back through the tree
    for (int l = 6; l <= 9; l++) begin
      one_op(41, line_idx_t'(l), 1'b0, status);
      check(status == CTR_OK, $sformatf("read-back of page 41 line %0d failed", l));
    end
    test_end("evb_open_write", checks_before);
  endtask

  // Two dirty blocks under one L1 node that is not cached leave the cache
  // together. Their chains run at once, the later one waits for the node the
  // earlier one brought in, and both blocks then read back through the tree.
  task automatic test_two_chains_shared_parent();
    int unsigned checks_before = checks;
    page_idx_t image_pages[$] = '{40, 41};
    line_addr_t node = node_addr(1, 40);
    int unsigned not_ok;
    int unsigned node_reads;
    ctr_status_e status;
    test_begin("two_chains_shared_parent");
    image_tree(image_pages);
    one_op(40, 3, 1'b1, status);
    check(status == CTR_OK, "write to page 40 failed");
    one_op(41, 6, 1'b1, status);
    check(status == CTR_OK, "write to page 41 failed");

    // Push the L1 node out with reads whose L1 nodes share its set. A second
    // read under each new node adds a single block fill, so that the cache's
    // round-robin victim pointer does not keep landing on one way of the set.
    meta_written.delete();
    for (int k = 1; k <= 4 * MDC_WAYS && line_cached(1, 40); k++) begin
      one_op(page_idx_t'(42 + 8 * MDC_SETS * k), 0, 1'b0, status);
      check(status == CTR_OK, $sformatf("read %0d beside the L1 node failed", k));
      if (line_cached(1, 40)) begin
        one_op(page_idx_t'(43 + 8 * MDC_SETS * k), 0, 1'b0, status);
        check(status == CTR_OK, $sformatf("second read %0d beside the L1 node failed", k));
      end
    end
    check(!line_cached(1, 40), "the shared L1 node is still cached");
    check(!meta_written.exists(block_addr(40)) && !meta_written.exists(block_addr(41)),
          "a block left the cache before its set was filled");
    node_reads = reads_of(node);

    // Fill both blocks' sets at once with writes, in waves until both
    // blocks have left the cache.
    chains_busy_max = 0;
    for (int wave = 0; wave < 4 && (line_cached(0, 40) || line_cached(0, 41)); wave++) begin
      for (int j = 1; j <= MDC_WAYS + 2; j++) begin
        launch(page_idx_t'(40 + MDC_SETS * (j + 8 * wave)), line_idx_t'(j), 1'b1);
        launch(page_idx_t'(41 + MDC_SETS * (j + 8 * wave)), line_idx_t'(j), 1'b1);
      end
      wait_entries("two_chains_shared_parent", not_ok);
      check(not_ok == 0, $sformatf("%0d writes beside the two blocks failed", not_ok));
    end
    tick(400);
    check(meta_written.exists(block_addr(40)) && meta_written.exists(block_addr(41)),
          "the two blocks were not both written back");
    check(meta_written.exists(node), "the shared L1 node was not written back");
    check(reads_of(node) > node_reads, "no chain fetched the shared L1 node");
    check(chains_busy_max >= 2, $sformatf("at most %0d chains at once", chains_busy_max));
    check(!tree_failed && ctr_open, "tree failed under two chains");

    // both blocks verify through the node the chains wrote
    one_op(40, 3, 1'b0, status);
    check(status == CTR_OK, "read-back of page 40 failed");
    one_op(41, 6, 1'b0, status);
    check(status == CTR_OK, "read-back of page 41 failed");
    test_end("two_chains_shared_parent", checks_before);
  endtask

  // Dirty blocks in several sets leave the cache at once, so every chain slot
  // runs, and the pages then read back through the tree.
  task automatic test_four_chains();
    int unsigned checks_before = checks;
    int unsigned not_ok;
    ctr_status_e status;
    test_begin("four_chains");
    tree_initialize(1'b0);
    for (int s = 0; s < CHAIN_SLOTS; s++) begin
      dirty_set(3 + 2 * s);
    end
    // hold the tag answers until every chain slot is busy, or for 3000 cycles
    chains_busy_max = 0;
    tagger_hold = 1'b1;
    for (int s = 0; s < CHAIN_SLOTS; s++) begin
      for (int j = MDC_WAYS; j < MDC_WAYS + 3; j++) begin
        launch(page_idx_t'(3 + 2 * s + j * MDC_SETS), line_idx_t'(s), 1'b1);
      end
    end
    for (int c = 0; c < 3000 && chains_busy_max < CHAIN_SLOTS; c++) tick();
    tagger_hold = 1'b0;
    wait_entries("four_chains", not_ok);
    tick(400);
    check(not_ok == 0, $sformatf("%0d writes into the dirty sets failed", not_ok));
    check(chains_busy_max == CHAIN_SLOTS, $sformatf(
          "at most %0d chains at once, expected %0d", chains_busy_max, CHAIN_SLOTS));
    check(!tree_failed && ctr_open, "tree failed under four chains");
    for (int s = 0; s < CHAIN_SLOTS; s++) begin
      for (int w = 0; w < MDC_WAYS + 3; w++) begin
        one_op(page_idx_t'(3 + 2 * s + w * MDC_SETS), w < MDC_WAYS ? 2 : line_idx_t'(s), 1'b0,
               status);
        check(status == CTR_OK, $sformatf("read-back of page %0d failed", 3 + 2 * s + w * MDC_SETS
              ));
      end
    end
    test_end("four_chains", checks_before);
  endtask

  // Two pages under one L1 node walk together, and the second walk's fetch
  // of each shared node joins the first one's.
  task automatic test_shared_node_join();
    int unsigned checks_before = checks;
    page_idx_t image_pages[$] = '{24, 25};
    int unsigned not_ok;
    test_begin("shared_node_join");
    image_tree(image_pages);
    meta_reads_of.delete();
    read_delay = 60;
    launch(24, 4, 1'b0);
    launch(25, 9, 1'b1);
    wait_entries("shared_node_join", not_ok);
    read_delay = 0;
    check(not_ok == 0, $sformatf("%0d lookups of the two pages failed", not_ok));
    for (int level = 1; level <= TREE_LEVELS; level++) begin
      check(reads_of(node_addr(level, 24)) == 1, $sformatf(
            "shared level %0d node fetched %0d times, expected once",
            level,
            reads_of(
                node_addr(level, 24)
            )
            ));
    end
    check(reads_of(block_addr(24)) == 1 && reads_of(block_addr(25)) == 1, $sformatf(
          "blocks fetched %0d and %0d times, expected once each",
          reads_of(
              block_addr(24)
          ),
          reads_of(
              block_addr(25)
          )
          ));
    test_end("shared_node_join", checks_before);
  endtask

  // A block held in the eviction buffer while its write-back waits for its
  // response answers reads from the entry. A write to it is answered from the
  // entry while the entry is open, and once it is sealed walks again only
  // after the entry retires.
  task automatic test_evb_held_block();
    int unsigned checks_before = checks;
    int unsigned hits;
    int unsigned lookup_hits;
    int unsigned not_ok;
    test_begin("evb_held_block");
    tree_initialize(1'b0);
    dirty_set(9);
    hits = evb_walk_hits;
    lookup_hits = evb_lookup_hits;
    bresp_delay = 150;
    launch(page_idx_t'(9 + MDC_WAYS * MDC_SETS), 1, 1'b1);
    for (int c = 0; c < 2000 && u_dut.evb_valid == '0; c++) begin
      tick();
    end
    check(u_dut.evb_valid != '0, "no dirty block entered the eviction buffer");
    for (int w = 0; w < MDC_WAYS; w++) begin
      launch(page_idx_t'(9 + w * MDC_SETS), 2, 1'b0);
    end
    tick(4);
    for (int w = 0; w < MDC_WAYS; w++) begin
      launch(page_idx_t'(9 + w * MDC_SETS), 5, 1'b1);
    end
    wait_entries("evb_held_block", not_ok);
    bresp_delay = 0;
    check(not_ok == 0, $sformatf("%0d lookups beside the held block failed", not_ok));
    check(evb_lookup_hits > lookup_hits, "no read was answered from the eviction buffer");
    check(evb_walk_hits > hits, "no walk probe found the block in the eviction buffer");
    for (int w = 0; w <= MDC_WAYS; w++) begin
      ctr_status_e status;
      one_op(page_idx_t'(9 + w * MDC_SETS), 2, 1'b0, status);
      check(status == CTR_OK, $sformatf("read-back of page %0d failed", 9 + w * MDC_SETS));
    end
    test_end("evb_held_block", checks_before);
  endtask

  // whether a page's block waits in the eviction buffer in the given state
  function automatic bit block_in_state(page_idx_t page, cie_mde_pkg::evb_state_e state);
    for (int e = 0; e < EVB_ENTRIES; e++) begin
      if (u_dut.evb_valid[e] && u_dut.u_evb.u_entries.key_q[e].kind == MDC_COUNTER
          && page_idx_t'(u_dut.u_evb.u_entries.key_q[e].index) == page
          && u_dut.u_evb.u_entries.state_q[e] == state) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit block_sealed(page_idx_t page);
    return block_in_state(page, cie_mde_pkg::EVB_SEALED);
  endfunction

  // wait until a page's block is sealed in the buffer, so a write to it walks
  task automatic wait_block_sealed(page_idx_t page);
    for (int c = 0; c < 2000 && !block_sealed(page); c++) tick();
    check(block_sealed(page), $sformatf("block %0d not sealed in the eviction buffer", page));
  endtask

  // page of the first counter block waiting in the eviction buffer
  function automatic page_idx_t held_block();
    for (int e = EVB_ENTRIES - 1; e >= 0; e--) begin
      if (u_dut.evb_valid[e] && u_dut.u_evb.u_entries.key_q[e].kind == MDC_COUNTER) begin
        return page_idx_t'(u_dut.u_evb.u_entries.key_q[e].index);
      end
    end
    return '0;
  endfunction

  // A write to a block sealed in the eviction buffer walks and waits on the
  // entry. When the entry retires it is installed clean if its set has a
  // clean way, so the block is not fetched again. With every way dirty the
  // install is refused and the walk fetches the block.
  task automatic test_install_at_retire(string name, bit clean_way);
    int unsigned checks_before = checks;
    int unsigned installs = evb_installs;
    int unsigned refusals = evb_install_refusals;
    int unsigned fetches;
    int unsigned not_ok;
    page_idx_t   held;
    ctr_status_e status;
    test_begin(name);
    tree_initialize(1'b0);
    dirty_set(11);
    bresp_delay = 200;
    launch(page_idx_t'(11 + MDC_WAYS * MDC_SETS), 1, !clean_way);
    for (int c = 0; c < 2000 && u_dut.evb_valid == '0; c++) tick();
    check(u_dut.evb_valid != '0, "no dirty block entered the eviction buffer");
    held = held_block();
    wait_block_sealed(held);
    fetches = reads_of(block_addr(held));
    launch(held, 4, 1'b1);
    wait_entries(name, not_ok);
    bresp_delay = 0;
    check(not_ok == 0, $sformatf("%0d lookups beside the held block failed", not_ok));
    if (clean_way) begin
      check(evb_installs > installs, "the retiring block was not installed");
      check(reads_of(block_addr(held)) == fetches, $sformatf(
            "block %0d fetched %0d times after its install",
            held,
            reads_of(
                block_addr(held)
            ) - fetches
            ));
    end else begin
      check(evb_install_refusals > refusals, "no install was refused in the dirty set");
      check(reads_of(block_addr(held)) > fetches, "block not fetched after a refused install");
    end
    one_op(held, 4, 1'b0, status);
    check(status == CTR_OK, $sformatf("read-back of page %0d failed", held));
    test_end(name, checks_before);
  endtask

  // A tree initialization while a walk waits on a held block ends the walk
  // and drops the entry without installing it. The block then reads back
  // under the new tree.
  task automatic test_stale_install();
    int unsigned checks_before = checks;
    int unsigned installs = evb_installs;
    int unsigned not_ok;
    page_idx_t   held;
    ctr_status_e status;
    test_begin("stale_install");
    tree_initialize(1'b0);
    dirty_set(13);
    bresp_delay = 300;
    launch(page_idx_t'(13 + MDC_WAYS * MDC_SETS), 1, 1'b0);
    for (int c = 0; c < 2000 && u_dut.evb_valid == '0; c++) tick();
    check(u_dut.evb_valid != '0, "no dirty block entered the eviction buffer");
    held = held_block();
    wait_block_sealed(held);
    launch(held, 4, 1'b1);
    for (int c = 0; c < 200 && u_dut.u_evb.u_entries.wanted_q == '0; c++) tick();
    check(u_dut.u_evb.u_entries.wanted_q != '0, "no walk waits on the held block");
    allow_unavailable = 1'b1;
    tree_initialize(1'b0);
    wait_entries("stale_install", not_ok);
    tick(400);
    bresp_delay = 0;
    allow_unavailable = 1'b0;
    check(evb_installs == installs, "an entry was installed across the initialization");
    one_op(held, 4, 1'b0, status);
    check(status == CTR_OK, $sformatf("read of page %0d under the new tree failed", held));
    test_end("stale_install", checks_before);
  endtask

  // wait until a walk of page 40 has fetched its whole path and sent every tag op
  task automatic walk_to_tags(string name);
    bit verifying = 1'b0;
    tagger_hold = 1'b1;
    launch(40, 3, 1'b0);
    for (int c = 0; c < 3000 && !verifying; c++) begin
      tick();
      verifying = mem_read_q.size() == 0 && tag_pending.size() == TREE_LEVELS + 1;
    end
    check(verifying, $sformatf("%s: the walk did not fetch and tag its whole path", name));
  endtask

  // A tree initialization starts after a walk has fetched and asked for the
  // tags of its whole path. The answers are released, and the start is moved
  // one cycle further on each round, so that it falls on the walk's fills of
  // every level. The walk must install nothing of the older tree.
  task automatic test_walk_init_before_install();
    int unsigned checks_before = checks;
    page_idx_t image_pages[$] = '{page_idx_t'(40), page_idx_t'(41)};
    int unsigned faults = faults_seen;
    int unsigned overlaps = init_fill_overlaps;
    int unsigned fills = walk_fills;
    int unsigned fetches;
    int unsigned not_ok;
    ctr_status_e status;
    test_begin("walk_init_before_install");
    for (int offset = 0; offset < 48; offset++) begin
      image_tree(image_pages);
      walk_to_tags("walk_init_before_install");
      allow_unavailable = 1'b1;
      tagger_hold = 1'b0;
      tick(offset);
      tree_initialize(1'b0);
      allow_unavailable = 1'b1;
      wait_entries("walk_init_before_install", not_ok);
      allow_unavailable = 1'b0;
    end
    $display("[mde] walk_init_before_install: %0d walk fills, %0d starts during a fill",
             walk_fills - fills, init_fill_overlaps - overlaps);
    check(init_fill_overlaps > overlaps, "no initialization started while the walk was filling");
    check(faults_seen == faults, $sformatf(
          "%0d faults for walks stopped by an initialization", faults_seen - faults));
    fetches = meta_reads;
    one_op(40, 3, 1'b0, status);
    check(status == CTR_OK, "read of page 40 under the new tree failed");
    check(meta_reads == fetches, $sformatf(
          "%0d metadata fetches under the new, pristine tree", meta_reads - fetches));
    test_end("walk_init_before_install", checks_before);
  endtask

  // The same walk with its tag answers held for 200 cycles into the
  // initialization, so that it drains without verifying.
  task automatic test_walk_init_held_install();
    int unsigned checks_before = checks;
    page_idx_t image_pages[$] = '{page_idx_t'(40), page_idx_t'(41)};
    int unsigned faults = faults_seen;
    int unsigned fills_during = 0;
    int unsigned not_ok;
    test_begin("walk_init_held_install");
    image_tree(image_pages);
    walk_to_tags("walk_init_held_install");
    allow_unavailable = 1'b1;
    fork
      tree_initialize(1'b0);
      begin
        while (!tree_busy) tick();
        for (int c = 0; c < 200; c++) begin
          tick();
          fills_during += int'(u_dut.u_walks.fill_valid_o && u_dut.u_walks.fill_ready_i);
        end
        tagger_hold = 1'b0;
        while (tree_busy) begin
          tick();
          fills_during += int'(u_dut.u_walks.fill_valid_o && u_dut.u_walks.fill_ready_i);
        end
      end
    join
    allow_unavailable = 1'b1;
    wait_entries("walk_init_held_install", not_ok);
    allow_unavailable = 1'b0;
    check(fills_during == 0, $sformatf("%0d walk fills during the initialization", fills_during));
    check(faults_seen == faults, $sformatf(
          "%0d faults for a walk stopped by an initialization", faults_seen - faults));
    test_end("walk_init_held_install", checks_before);
  endtask

  // A sibling walk meets the chain of a dirty block under a pristine L1 node,
  // as in walk_chain_pristine_node, with the chain's tag answers held so that
  // the walk waits to probe again. A tree initialization then starts. The
  // walk must end without a fault, and the tree must reopen.
  task automatic test_walk_restart_init();
    int unsigned checks_before = checks;
    int unsigned page = 24;
    int unsigned faults;
    int unsigned overlaps = init_restart_overlaps;
    int unsigned not_ok;
    bit sibling_started = 1'b0;
    bit restarting = 1'b0;
    ctr_status_e status;
    test_begin("walk_restart_init");
    tree_initialize(1'b0);
    one_op(page_idx_t'(page), 3, 1'b1, status);
    check(status == CTR_OK, "write to the first page failed");
    for (int k = 1; k <= 2 * MDC_WAYS; k++) begin
      one_op(page_idx_t'(page + 8 * MDC_SETS * k), 0, 1'b0, status);
      check(status == CTR_OK, $sformatf("read %0d beside the L1 node failed", k));
    end
    faults = faults_seen;
    allow_unavailable = 1'b1;
    for (int j = 1; j <= 8 * MDC_WAYS && !sibling_started; j++) begin
      launch(page_idx_t'(page + MDC_SETS * j), 1, 1'b1);
      for (int c = 0; c < 300 && !entries_idle() && !sibling_started; c++) begin
        if (u_dut.mdc_evict_valid && u_dut.mdc_evict_ready
            && u_dut.mdc_evict.key == cie_mde_pkg::level_key(
                '0, page_idx_t'(page)
            )) begin
          tagger_hold = 1'b1;
          launch(page_idx_t'(page + 1), 5, 1'b1);
          sibling_started = 1'b1;
        end
        tick();
      end
    end
    check(sibling_started, "the dirty block never left the cache");
    for (int c = 0; c < 2000 && !restarting; c++) begin
      tick();
      for (int s = 0; s < WALK_SLOTS; s++) begin
        restarting |= walk_state(s) == cie_mde_pkg::WALK_RESTART;
      end
    end
    check(restarting, "no walk waited to probe again behind the held chain");
    fork
      tree_initialize(1'b0);
      begin
        while (!tree_busy) tick();
        tick(300);
        tagger_hold = 1'b0;
      end
    join
    allow_unavailable = 1'b1;
    wait_entries("walk_restart_init", not_ok);
    tick(200);
    allow_unavailable = 1'b0;
    $display("[mde] walk_restart_init: %0d walks waiting to probe again at the initialization",
             init_restart_overlaps - overlaps);
    check(init_restart_overlaps > overlaps, "no initialization started while a walk restarted");
    check(faults_seen == faults, $sformatf(
          "%0d faults for walks stopped by an initialization", faults_seen - faults));
    check(!tree_failed && ctr_open, "tree not open after the initialization");
    one_op(page_idx_t'(page + 1), 5, 1'b0, status);
    check(status == CTR_OK, "read of the sibling page under the new tree failed");
    test_end("walk_restart_init", checks_before);
  endtask

  // The chain of a dirty block climbs into its pristine L1 node while walks
  // of sibling pages under that node create it too. Only one copy may
  // survive, so the block must verify once everything has been written back.
  task automatic test_walk_chain_pristine_node();
    int unsigned checks_before = checks;
    int unsigned page = 24;
    int unsigned faults;
    int unsigned not_ok;
    int unsigned stale_walks = 0;
    bit sibling_started = 1'b0;
    ctr_status_e status;
    test_begin("walk_chain_pristine_node");
    tree_initialize(1'b0);
    one_op(page_idx_t'(page), 3, 1'b1, status);
    check(status == CTR_OK, "write to the first page failed");
    // push the pristine L1 node out with pages whose L1 nodes share its set
    for (int k = 1; k <= 2 * MDC_WAYS; k++) begin
      one_op(page_idx_t'(page + 8 * MDC_SETS * k), 0, 1'b0, status);
      check(status == CTR_OK, $sformatf("read %0d beside the L1 node failed", k));
    end
    faults = faults_seen;
    // push the dirty block out, and start a sibling walk as its chain starts
    for (int j = 1; j <= 8 * MDC_WAYS && !sibling_started; j++) begin
      launch(page_idx_t'(page + MDC_SETS * j), 1, 1'b1);
      for (int c = 0; c < 300 && !entries_idle(); c++) begin
        if (!sibling_started && u_dut.mdc_evict_valid && u_dut.mdc_evict_ready
            && u_dut.mdc_evict.key == cie_mde_pkg::level_key(
                '0, page_idx_t'(page)
            )) begin
          launch(page_idx_t'(page + 1), 5, 1'b1);
          sibling_started = 1'b1;
        end
        tick();
        stale_walks += $countones(u_dut.u_walks.stale & ~u_dut.u_walks.idle);
      end
    end
    check(sibling_started, "the dirty block never left the cache");
    wait_entries("walk_chain_pristine_node", not_ok);
    check(not_ok == 0, $sformatf("%0d lookups beside the chain failed", not_ok));
    $display("[mde] walk_chain_pristine_node: %0d walk cycles stale", stale_walks);
    check(stale_walks > 0, "the sibling walk never met the block's chain");
    // write everything back through traffic elsewhere, then read the pages again
    write_percent = 70;
    pages = 4 * MDC_LINES;
    page_base = page_idx_t'(1) << (PAGES_LOG2 - 1);
    new_ops = 1'b1;
    tick(8000);
    drain("traffic after the pristine node");
    page_base = '0;
    for (int p = 0; p < 8; p++) begin
      for (int l = 0; l <= 2 * MDC_WAYS; l++) begin
        one_op(page_idx_t'(page + p), line_idx_t'(l), 1'b0, status);
        check(status == CTR_OK, $sformatf("read-back of page %0d line %0d failed", page + p, l));
      end
    end
    check(faults_seen == faults && !tree_failed, $sformatf(
          "%0d faults, tree failed %0d", faults_seen - faults, tree_failed));
    test_end("walk_chain_pristine_node", checks_before);
  endtask

  // A write-back answered with an error fails the tree.
  task automatic test_writeback_error();
    int unsigned checks_before = checks;
    int unsigned faults;
    ctr_status_e status;
    test_begin("writeback_error");
    tree_initialize(1'b0);
    dirty_set(6);
    for (int w = 0; w < MDC_WAYS; w++) begin
      bresp_error_once[block_addr(page_idx_t'(6+w*MDC_SETS))] = 1;
    end
    faults = faults_seen;
    allow_unavailable = 1'b1;
    one_op(page_idx_t'(6 + MDC_WAYS * MDC_SETS), 2, 1'b0, status);
    tick(300);
    bresp_error_once.delete();
    check(tree_failed && !ctr_open, "tree not failed after a failed write-back");
    check(faults_seen > faults, "no fault for a failed write-back");
    if (fault_log.size() > faults) begin
      check(fault_log[faults].kind == FAULT_META_WRITE, $sformatf(
            "write-back fault type %0d", fault_log[faults].kind));
    end
    allow_unavailable = 1'b0;
    tree_initialize(1'b0);
    check(!tree_failed, "tree still failed after an initialization");
    test_end("writeback_error", checks_before);
  endtask

  // start an initialization while many reads wait for slow tag line fetches
  task automatic test_init_with_tag_waiters();
    int unsigned checks_before = checks;
    int unsigned launched = 0;
    test_begin("init_with_tag_waiters");
    tree_initialize(1'b0);
    write_percent = 100;
    pages = MDC_SETS;
    new_ops = 1'b1;
    tick(3000);
    drain("writes before the waiters");
    read_delay = 300;
    for (int e = 0; e < ENTRIES; e++) begin
      page_idx_t page = page_idx_t'(e % MDC_SETS);
      for (int l = 0; l < LINES_PER_PAGE && entry[e].state == ENTRY_IDLE; l++) begin
        if (counter_of(
                page, line_idx_t'(l)
            ) != '0 && !(line_busy.exists(
                page
            ) && line_busy[page].exists(
                line_idx_t'(l)
            ) && line_busy[page][line_idx_t'(l)])) begin
          line_busy[page][line_idx_t'(l)] = 1'b1;
          entry[e].state = ENTRY_LOOKUP;
          entry[e].write = 1'b0;
          entry[e].page = page;
          entry[e].line = line_idx_t'(l);
          launched++;
        end
      end
    end
    tick(3 * ENTRIES);
    epoch_delay = 0;
    tree_initialize(1'b1);
    read_delay = 0;
    drain("waiters after the initialization");
    check(launched > 0, "no read was launched");
    test_end("init_with_tag_waiters", checks_before);
  endtask

  initial begin
    int unsigned seed;
    string seed_name;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("seed_name=%s", seed_name)) seed_name = "default";
    trace = $test$plusargs("trace");
    void'($urandom(seed));
    $display("[mde] seed %s (%0d), %0d trackers, %0d pages, %0d cache lines", seed_name, seed,
             TRACKERS, 1 << PAGES_LOG2, MDC_LINES);
    cfg = '0;
    cfg.tag_base = TAG_BASE;
    cfg.ctr_base = CTR_BASE;
    cfg.tree_base = TREE_BASE;
    meta_tag_ready = 1'b0;
    key_req_ready = 1'b0;
    meta_tag_answer_valid = 1'b0;
    meta_tag_answer = '0;
    tagger_no_key = 1'b0;
    tagger_hold = 1'b0;
    tagger_alarm = 1'b0;
    key_wait_limit = 32'd4096;
    stalled = 1'b0;
    major_offset = '0;
    read_delay = 0;
    bresp_delay = 0;
    lookup_valid = 1'b0;
    incr_valid = 1'b0;
    tag_valid = 1'b0;
    ctr_held = 1'b0;
    commit_valid = 1'b0;
    commit_req = '0;
    tag_read_valid = 1'b0;
    tag_read_req = '0;
    tree_cmd = 1'b0;
    zeroize_valid = 1'b0;
    zeroize_slot = '0;
    epoch_valid = 1'b0;
    epoch = '0;
    mem_req_ready = 1'b0;
    mem_wbeat_ready = 1'b0;
    mem_rbeat_valid = 1'b0;
    mem_bresp_valid = 1'b0;
    mem_rbeat = '0;
    mem_bresp = '0;
    lookup_req = '0;
    incr_req = '0;
    tag_req = '0;
    mem_ready_percent = 80;
    epoch_delay = 3;
    new_ops = 1'b0;
    write_percent = 50;
    pages = 4;
    page_base = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      entry[e].state = ENTRY_IDLE;
    end
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
    tick(3);

    test_not_ready_after_reset();
    test_hit_latency();
    test_increment_limits();
    test_direct_increment();
    test_random("random_small_footprint", 3000, 50, 4);
    test_random("random_cache_footprint", 6000, 60, MDC_SETS);
    test_random("random_evicting_footprint", 4000, 60, 4 * MDC_LINES, 32);
    test_commit();
    test_tag_read();
    test_memory_flips();
    test_chain_no_key();
    test_walk_key_wait_alarm();
    test_stale_tag_answer();
    test_init_during_chain_tag(1'b0);
    test_init_during_chain_tag(1'b1);
    test_chain_discard();
    test_writeback_error();
    test_walk_dirty_victim();
    test_parallel_walks();
    test_two_chains_shared_parent();
    test_four_chains();
    test_walk_waits_for_chain();
    test_walk_held_key_wait_alarm();
    test_init_under_chains();
    test_shared_node_join();
    test_evb_held_block();
    test_evb_open_write();
    test_install_at_retire("install_at_retire", 1'b1);
    test_install_at_retire("retire_without_install", 1'b0);
    test_stale_install();
    test_walk_init_before_install();
    test_walk_init_held_install();
    test_walk_restart_init();
    test_walk_chain_pristine_node();
    test_no_space();
    test_tag_errors();
    test_init_under_traffic(4);
    test_init_with_tag_waiters();
    test_fetch_verified();
    test_fetch_fault("block_tag_mismatch", 0, 0, FAULT_BLOCK_TAG);
    test_fetch_fault("node_tag_mismatch", 1, 0, FAULT_NODE_TAG);
    test_fetch_fault("top_node_tag_mismatch", TREE_LEVELS, 0, FAULT_NODE_TAG);
    test_fetch_fault("node_fetch_error", 2, 1, FAULT_META_FETCH);
    test_fetch_fault("block_fetch_error", 0, 1, FAULT_META_FETCH);
    test_fetch_fault("tagger_no_key", 0, 2, FAULT_KEY_WAIT);
    test_random("random_after_init", 3000, 50, MDC_SETS);
    test_walk_blocked_set_alarm();

    $display("[mde] %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
