// Page-key cache tests

localparam int unsigned PKC_STRIDE_PAGES = (BEATS == 1) ? 39 : 59;
localparam int unsigned PKC_FIRST_DENSE_PAGE = 200;
localparam int unsigned PKC_LAST_DENSE_PAGE = 263;
localparam int unsigned PKC_SHORT_LIMIT = 300;
localparam int unsigned PKC_LONG_LIMIT = 200_000;
localparam int unsigned PKC_SHORT_CYCLES = 40_000;
localparam int unsigned PKC_LONG_CYCLES = 3_000;
localparam int unsigned PKC_CLEARED_CYCLES = 8_000;
localparam int unsigned PKC_IDS = 64;
localparam int unsigned PKC_ANSWER_CYCLES = 256;
localparam int unsigned PKC_QUIET_CYCLES = (BEATS == 1) ? 102_144 : 39_312;

// No bound is given for a LOAD or a tree initialization, so the bring-up is charged the limits
// of its own polls (seeding, the tree, the tree key and three data keys).
localparam longint unsigned PKC_BRING_UP_CYCLES = 100_000 + CTR_TREE_TIMEOUT + 4 * 100_000;
localparam longint unsigned PKC_ALARM_RISE_CYCLES = 20_000;

typedef enum int unsigned {
  PKC_SHORT,
  PKC_LONG,
  PKC_CLEARED,
  PKC_READ_BACK
} pkc_phase_e;

typedef struct {
  cie_axi_txn txn;
  bit write;
  bit [AXI_ID_W-1:0] id;
  line_addr_t line;
  pkc_phase_e phase;
  line_t data;
  int unsigned beats;
  bit [1:0] resp;
  bit answered;
} pkc_request_t;

// Lines of the fill and their values
line_addr_t pkc_lines[$];
line_t pkc_filled[line_addr_t];

// Requests in issue order, indexed per ID and channel, per line and per fault-log key
pkc_request_t pkc_requests[$];
int unsigned pkc_reads[PKC_IDS][$];
int unsigned pkc_writes[PKC_IDS][$];
int unsigned pkc_line_writes[line_addr_t][$];
int unsigned pkc_by_key[longint unsigned][$];
int unsigned pkc_answered;
bit pkc_recording;
bit pkc_driving;
pkc_phase_e pkc_phase;

// Fault log as popped
int unsigned pkc_entries[longint unsigned];
int unsigned pkc_popped[4];
int unsigned pkc_lost;

function longint unsigned pkc_key(line_addr_t line, bit [AXI_ID_W-1:0] id, bit write);
  return longint'({line, id, write});
endfunction

function string pkc_phase_name(pkc_phase_e phase);
  case (phase)
    PKC_SHORT: return "alarm at the short limit";
    PKC_LONG: return "alarm at the long limit";
    PKC_CLEARED: return "after the clear";
    default: return "read-back";
  endcase
endfunction

// Charge the fill and the read-back one request bound R per wave, and the chains after the fill
// and the drain one more each
function longint unsigned pkc_budget(int unsigned lines);
  longint unsigned bound = llc.ctr_limit;
  longint unsigned fill = longint'((lines + WALK_WAIT_OUTSTANDING - 1) / WALK_WAIT_OUTSTANDING);
  longint unsigned read_back = longint'((lines + TRACKERS - 1) / TRACKERS);
  longint unsigned waves = fill + 2 + read_back;
  longint unsigned fixed = PKC_BRING_UP_CYCLES + WALK_WAIT_IDLE_TIMEOUT + PKC_QUIET_CYCLES +
      PKC_ALARM_RISE_CYCLES + PKC_SHORT_CYCLES + PKC_LONG_CYCLES + PKC_CLEARED_CYCLES;
  longint unsigned total = fixed + waves * bound;
  cie_report::info(
      $sformatf("cycle budget: %0d fixed, %0d waves of R = %0d, plus a quarter", fixed, waves, bound
      ));
  return total + total / 4;
endfunction

// Traffic

function int unsigned pkc_in_flight();
  return pkc_requests.size() - pkc_answered;
endfunction

function void pkc_issue(line_addr_t line, bit write);
  bit [AXI_ID_W-1:0] id = AXI_ID_W'(pkc_requests.size() % PKC_IDS);
  int unsigned index = pkc_requests.size();
  pkc_request_t request;
  request.write = write;
  request.id = id;
  request.line = line;
  request.phase = pkc_phase;
  request.data = '0;
  request.beats = 0;
  request.resp = AXI_RESP_OKAY;
  request.answered = 1'b0;
  if (write) begin
    request.txn = ctr_write(id, {line, 6'd0});
    for (int beat = 0; beat < BEATS; beat++) begin
      request.data[beat*DATA_W+:DATA_W] = request.txn.wdata[beat];
    end
    pkc_writes[id].push_back(index);
    pkc_line_writes[line].push_back(index);
  end else begin
    request.txn = ctr_read(id, {line, 6'd0});
    pkc_reads[id].push_back(index);
  end
  pkc_by_key[pkc_key(line, id, write)].push_back(index);
  pkc_requests.push_back(request);
endfunction

// Keep every tracker busy with reads and whole-line writes of the filled lines
task pkc_drive();
  while (pkc_driving) begin
    while (pkc_driving && pkc_in_flight() < TRACKERS) begin
      pkc_issue(pkc_lines[$urandom_range(pkc_lines.size()-1)], bit'($urandom_range(1)));
    end
    env.wait_cycles(1);
  end
endtask

// Record each response against the oldest request of its ID and channel
function void pkc_take_read(int unsigned id, data_t data, bit [1:0] resp, bit last);
  int unsigned index;
  if (!pkc_recording) return;
  if (id >= PKC_IDS || pkc_reads[id].size() == 0) begin
    cie_report::error($sformatf("R beat for ID %02h with none of its reads waiting", id));
    return;
  end
  index = pkc_reads[id][0];
  if (pkc_requests[index].beats < BEATS) begin
    pkc_requests[index].data[pkc_requests[index].beats*DATA_W+:DATA_W] = data;
  end
  pkc_requests[index].beats++;
  if (resp > pkc_requests[index].resp) pkc_requests[index].resp = resp;
  if (!last) return;
  pkc_requests[index].answered = 1'b1;
  pkc_answered++;
  void'(pkc_reads[id].pop_front());
endfunction

function void pkc_take_write(int unsigned id, bit [1:0] resp);
  int unsigned index;
  if (!pkc_recording) return;
  if (id >= PKC_IDS || pkc_writes[id].size() == 0) begin
    cie_report::error($sformatf("B for ID %02h with none of its writes waiting", id));
    return;
  end
  index = pkc_writes[id].pop_front();
  pkc_requests[index].resp = resp;
  pkc_requests[index].answered = 1'b1;
  pkc_answered++;
endfunction

task pkc_monitor();
  forever begin
    @(posedge env.sys.clk);
    if (llc.vif.rvalid && llc.vif.rready) begin
      pkc_take_read(int'(llc.vif.rid), llc.vif.rdata, llc.vif.rresp, llc.vif.rlast);
    end
    if (llc.vif.bvalid && llc.vif.bready) pkc_take_write(int'(llc.vif.bid), llc.vif.bresp);
  end
endtask

// Fault log

// Check one entry against the requests that waited with its line, ID and direction
function void pkc_check_entry(bit [31:0] data0, bit [31:0] data1);
  line_addr_t line = {data1[7:0], data0[31:6]};
  bit [AXI_ID_W-1:0] id = data1[15:8];
  bit write = data1[23];
  longint unsigned key = pkc_key(line, id, write);
  bit waited = 1'b0;
  cie_report::check(
      data1[31] && !data1[30] && data1[27:24] == FAULT_KEY_WAIT &&
                        data1[22:16] == 7'(WALK_WAIT_KEY_ID) && data0[5:0] == 0,
      $sformatf(
      "fault entry DATA1 %08h DATA0 %08h (type %0d, slot %0d, internal %0d), expected a request's type 8 entry under key ID %0d",
      data1,
      data0,
      data1[27:24],
      data1[22:16],
      data1[30],
      WALK_WAIT_KEY_ID
      ));
  if (pkc_by_key.exists(key)) begin
    foreach (pkc_by_key[key][position]) begin
      pkc_request_t request = pkc_requests[pkc_by_key[key][position]];
      if (request.txn.accept_cycle != 0 && !(request.answered && request.resp == AXI_RESP_OKAY))
        waited = 1'b1;
    end
  end
  cie_report::check(waited, $sformatf(
                    "type %0d entry for line %09h ID %02h %s matches no request that waited",
                    data1[27:24],
                    line,
                    id,
                    write ? "write" : "read"
                    ));
  if (pkc_entries.exists(key)) pkc_entries[key]++;
  else pkc_entries[key] = 1;
endfunction

task pkc_pop_faults();
  bit [31:0] count;
  bit [31:0] data0;
  bit [31:0] data1;
  env.reg_read(REG_FAULT_COUNT, count);
  pkc_lost = count[31:16];
  repeat (count[4:0]) begin
    read_fault(data0, data1);
    pkc_check_entry(data0, data1);
    env.reg_write(REG_FAULT_POP, 32'h1);
    pkc_popped[pkc_phase]++;
  end
endtask

// Pop the log for a number of cycles, and note when STATUS shows the DRBG seeded
task pkc_pop_for(int unsigned cycles, bit watch_seed, output longint unsigned seeded_cycle);
  longint unsigned stop = now_cycle() + cycles;
  bit [31:0] status;
  seeded_cycle = 0;
  while (now_cycle() < stop) begin
    pkc_pop_faults();
    if (!watch_seed || seeded_cycle != 0) continue;
    env.reg_read(REG_STATUS, status);
    if ((status & 32'hC) == 32'h8) seeded_cycle = now_cycle();
  end
endtask

// Write-back chains can leave the memory port idle for up to Q cycles between their steps, so
// the engine counts as idle only after Q quiet cycles.
task pkc_wait_quiet();
  longint unsigned start = now_cycle();
  int unsigned quiet = 0;
  while (quiet < PKC_QUIET_CYCLES) begin
    env.wait_cycles(1);
    if (dram.idle() && !dram.vif.arvalid && !dram.vif.awvalid && !dram.vif.wvalid) quiet++;
    else quiet = 0;
  end
  cie_report::info($sformatf(
                   "memory port quiet for %0d cycles, %0d cycles after the last response",
                   PKC_QUIET_CYCLES,
                   now_cycle() - start
                   ));
endtask

// Checks

function void pkc_report_phase(pkc_phase_e phase);
  int unsigned issued = 0;
  int unsigned okay = 0;
  int unsigned failed = 0;
  foreach (pkc_requests[index]) begin
    if (pkc_requests[index].phase != phase) continue;
    issued++;
    if (!pkc_requests[index].answered) continue;
    if (pkc_requests[index].resp == AXI_RESP_OKAY) okay++;
    else failed++;
  end
  cie_report::info($sformatf(
                   "%s: %0d requests, %0d OKAY, %0d SLVERR, %0d unanswered, %0d entries popped, %0d lost so far",
                   pkc_phase_name(
                       phase
                   ),
                   issued,
                   okay,
                   failed,
                   issued - okay - failed,
                   pkc_popped[phase],
                   pkc_lost
                   ));
endfunction

// Value of a line as the last write accepted by the given cycle and answered OKAY left it. An
// AW taken in the cycle of an AR is ordered first.
function line_t pkc_value_at(line_addr_t line, longint unsigned cycle);
  if (pkc_line_writes.exists(line)) begin
    for (int position = pkc_line_writes[line].size() - 1; position >= 0; position--) begin
      pkc_request_t write = pkc_requests[pkc_line_writes[line][position]];
      if (write.txn.accept_cycle <= cycle && write.answered && write.resp == AXI_RESP_OKAY)
        return write.data;
    end
  end
  return pkc_filled[line];
endfunction

// Every request answered once, and each timed-out request logged
function void pkc_check_answers(longint unsigned raise_cycle);
  int unsigned failed[longint unsigned];
  int unsigned total = 0;
  int unsigned logged = 0;
  foreach (pkc_requests[index]) begin
    pkc_request_t request = pkc_requests[index];
    longint unsigned key = pkc_key(request.line, request.id, request.write);
    cie_report::check(
        request.answered && (request.write || request.beats == BEATS), $sformatf(
        "%s: %0d R beats, answered %0d", request.txn.describe(), request.beats, request.answered));
    if (request.resp == AXI_RESP_OKAY) continue;
    cie_report::check(request.resp == AXI_RESP_SLVERR, $sformatf(
                      "%s answered %s", request.txn.describe(), resp_name(request.resp)));
    cie_report::check(request.txn.accept_cycle <= raise_cycle + PKC_ANSWER_CYCLES, $sformatf(
                      "%s accepted at cycle %0d, after KEY_WAIT_LIMIT rose to %0d, answered SLVERR",
                      request.txn.describe(),
                      request.txn.accept_cycle,
                      PKC_LONG_LIMIT
                      ));
    total++;
    if (failed.exists(key)) failed[key]++;
    else failed[key] = 1;
  end
  foreach (pkc_entries[key]) begin
    int unsigned answered = failed.exists(key) ? failed[key] : 0;
    logged += pkc_entries[key];
    cie_report::check(pkc_entries[key] <= answered, $sformatf(
                      "%0d type 8 entries for line %09h ID %02h write %0d, which got %0d SLVERR",
                      pkc_entries[key],
                      key >> (AXI_ID_W + 1),
                      key[AXI_ID_W:1],
                      key[0],
                      answered
                      ));
  end
  cie_report::check(pkc_answered == pkc_requests.size(), $sformatf(
                    "%0d responses for %0d requests", pkc_answered, pkc_requests.size()));
  cie_report::check(
      logged + pkc_lost == total, $sformatf(
      "%0d entries popped and %0d lost for %0d SLVERR responses", logged, pkc_lost, total));
  cie_report::info($sformatf(
                   "%0d requests answered, %0d SLVERR, %0d type 8 entries popped, %0d lost",
                   pkc_requests.size(),
                   total,
                   logged,
                   pkc_lost
                   ));
endfunction

// Reads answered OKAY return what the writes before them that were answered OKAY left
function void pkc_check_reads();
  int unsigned checked = 0;
  foreach (pkc_requests[index]) begin
    pkc_request_t request = pkc_requests[index];
    line_t expected;
    if (request.write || !request.answered || request.resp != AXI_RESP_OKAY) continue;
    expected = pkc_value_at(request.line, request.txn.accept_cycle);
    cie_report::check(request.data == expected, $sformatf(
                      "%s in phase %s read %0h, expected %0h",
                      request.txn.describe(),
                      pkc_phase_name(
                          request.phase
                      ),
                      request.data,
                      expected
                      ));
    checked++;
  end
  cie_report::info($sformatf(
                   "%0d reads answered OKAY checked against the writes before them", checked));
endfunction

// Test

// Traffic through a health alarm whose key-wait time-outs crowd the page-key cache
task pkc_alarm_timeouts();
  bit ready;
  bit [31:0] window_limit = WALK_WAIT_REGION_BASE + 32'((64'd1 << PAGES_LOG2) - 1);
  longint unsigned alarm_cycle;
  longint unsigned raise_cycle;
  longint unsigned clear_cycle;
  longint unsigned seeded_cycle;
  longint unsigned unused;

  for (int unsigned k = 1; k <= PKC_STRIDE_PAGES; k++) begin
    pkc_lines.push_back(line_of(walk_wait_address(64'(k) * WALK_WAIT_STRIDE)));
  end
  for (int unsigned page = PKC_FIRST_DENSE_PAGE; page <= PKC_LAST_DENSE_PAGE; page++) begin
    pkc_lines.push_back(line_of(walk_wait_address(page)));
  end
  env.cycle_budget = pkc_budget(pkc_lines.size());
  env.stall_limit  = 20_000;
  walk_wait_bring_up(ready, window_limit);
  if (!ready) return;

  // Fill one line per page
  cie_report::info($sformatf(
                   "whole-line writes of %0d lines, pages k x %0d for k = 1 to %0d and %0d to %0d",
                   pkc_lines.size(),
                   WALK_WAIT_STRIDE,
                   PKC_STRIDE_PAGES,
                   PKC_FIRST_DENSE_PAGE,
                   PKC_LAST_DENSE_PAGE
                   ));
  foreach (pkc_lines[index]) begin
    line_addr_t line = pkc_lines[index];
    while (llc.pending() >= WALK_WAIT_OUTSTANDING) env.wait_cycles(1);
    pkc_filled[line] = ctr_pattern(line, 1);
    void'(ctr_write_line(random_id(16), {line, 6'd0}, pkc_filled[line]));
  end
  walk_wait_ports_idle();
  pkc_wait_quiet();
  expect_fault_count(0, 0);

  // Raise the alarm at the short limit
  cie_report::info($sformatf("KEY_WAIT_LIMIT %0d, then a stuck raw bit", PKC_SHORT_LIMIT));
  env.reg_write(REG_KEY_WAIT_LIMIT, PKC_SHORT_LIMIT);
  path_alarm_on(alarm_cycle);

  // Start the traffic
  foreach (pkc_lines[index]) ctr_line_open[pkc_lines[index]] = 1'b1;
  pkc_recording = 1'b1;
  pkc_driving = 1'b1;
  pkc_phase = PKC_SHORT;
  fork
    pkc_monitor();
    pkc_drive();
  join_none
  cie_report::info(
      $sformatf(
      "%0d requests in flight for %0d cycles, IDs 0 to %0d", TRACKERS, PKC_SHORT_CYCLES, PKC_IDS - 1
      ));
  pkc_pop_for(PKC_SHORT_CYCLES, 1'b0, unused);
  pkc_report_phase(PKC_SHORT);

  // Raise the limit inside the alarm
  env.reg_write(REG_KEY_WAIT_LIMIT, PKC_LONG_LIMIT);
  raise_cycle = now_cycle();
  pkc_phase   = PKC_LONG;
  cie_report::info(
      $sformatf("KEY_WAIT_LIMIT %0d for %0d cycles of traffic", PKC_LONG_LIMIT, PKC_LONG_CYCLES));
  pkc_pop_for(PKC_LONG_CYCLES, 1'b0, unused);
  pkc_report_phase(PKC_LONG);

  // Clear the alarm under traffic
  cie_entropy::stuck = 1'b0;
  env.reg_write(REG_HEALTH_CTRL, 32'h1);
  clear_cycle = now_cycle();
  pkc_phase   = PKC_CLEARED;
  cie_report::info($sformatf("alarm cleared, %0d cycles of traffic", PKC_CLEARED_CYCLES));
  pkc_pop_for(PKC_CLEARED_CYCLES, 1'b1, seeded_cycle);
  cie_report::check(
      seeded_cycle != 0, $sformatf(
      "STATUS shows no seeded DRBG %0d cycles after the alarm clear", PKC_CLEARED_CYCLES));
  if (seeded_cycle != 0)
    cie_report::info($sformatf("DRBG seeded %0d cycles after the clear", seeded_cycle - clear_cycle
                     ));

  // Stop and drain
  pkc_driving = 1'b0;
  while (llc.pending() > 0) pkc_pop_faults();
  fault_settle();
  pkc_pop_faults();
  for (int phase = PKC_SHORT; phase <= PKC_CLEARED; phase++) pkc_report_phase(pkc_phase_e'(phase));

  // Read back every line
  foreach (pkc_lines[index]) begin
    line_addr_t line = pkc_lines[index];
    ctr_plain[line] = pkc_value_at(line, '1);
    ctr_unknown.delete(line);
    ctr_line_open.delete(line);
  end
  pkc_phase = PKC_READ_BACK;
  cie_report::info($sformatf("read back %0d lines", pkc_lines.size()));
  foreach (pkc_lines[index]) pkc_issue(pkc_lines[index], 1'b0);
  env.wait_idle();
  fault_settle();
  pkc_report_phase(PKC_READ_BACK);
  foreach (pkc_requests[index]) begin
    if (pkc_requests[index].phase != PKC_READ_BACK) continue;
    cie_report::check(pkc_requests[index].answered && pkc_requests[index].resp == AXI_RESP_OKAY,
                      $sformatf(
                      "read-back of line %09h answered %s",
                      pkc_requests[index].line,
                      resp_name(
                          pkc_requests[index].resp
                      )
                      ));
  end
  pkc_check_answers(raise_cycle);
  pkc_check_reads();
  expect_fault_count(0, pkc_lost);
  ctr_finish();
endtask
