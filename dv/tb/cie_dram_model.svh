// DRAM model behind the memory port

class cie_dram_model;

  typedef struct {
    bit [MEM_ID_W-1:0] id;
    line_addr_t line;
    line_t data;
    bit [1:0] resp;
    longint unsigned ready_cycle;
    int unsigned beat;
  } read_t;

  typedef struct {
    bit [MEM_ID_W-1:0] id;
    line_addr_t line;
  } aw_t;

  typedef struct {
    data_t data;
    strb_t strb;
    bit last;
  } wbeat_t;

  typedef struct {
    bit [MEM_ID_W-1:0] id;
    bit [1:0] resp;
    longint unsigned ready_cycle;
    line_addr_t line;
  } bresp_t;

  typedef struct {
    longint unsigned cycle;
    bit write;
    line_addr_t line;
  } beat_record_t;

  // A beat costs CHANNEL_CYCLES credits and every cycle earns CHANNEL_BEATS. The
  // limit must leave room for one cycle of earnings above the cost of a line, or
  // the model loses credit and runs below the channel rate.
  localparam int CREDIT_LIMIT = CHANNEL_CYCLES * (BEATS + 1);

  virtual cie_axi_if #(.ID_W(MEM_ID_W)) vif;

  // timing and backpressure
  int unsigned latency = DRAM_LATENCY;
  int unsigned jitter = 8;
  int unsigned arready_pct = 100;
  int unsigned awready_pct = 100;
  int unsigned wready_pct = 100;
  int unsigned rvalid_pct = 100;
  int unsigned bvalid_pct = 100;
  bit bandwidth_limit = 1'b1;
  bit interleave = 1'b1;

  // contents and injected faults
  line_t mem[line_addr_t];
  bit [1:0] read_error[line_addr_t];
  bit [1:0] write_error[line_addr_t];

  // statistics
  longint unsigned read_count;
  longint unsigned write_count;
  int unsigned line_reads[line_addr_t];
  int unsigned line_writes[line_addr_t];
  longint unsigned last_rbeat_cycle[line_addr_t];
  strb_t last_wstrb[line_addr_t][$];
  longint unsigned reads_passed;
  longint unsigned bresps_passed;
  longint unsigned interleaved_beats;

  // Metadata hooks: one-shot read errors, held read data and B responses, extra B delay per
  // memory ID class, and reads that pass an earlier write whose B has not been sent
  bit [1:0] read_error_once[line_addr_t];
  bit hold_read[line_addr_t];
  bit hold_bresp[line_addr_t];
  int unsigned bresp_delay[4];
  bit stale_reads;
  line_t unacked_image[line_addr_t];
  int unsigned unacked_writes[line_addr_t];
  int unsigned stale_read_count;
  longint unsigned last_write_cycle[line_addr_t];

  // Last R beat of every read line and every W beat, kept only when a test asks
  bit keep_beats;
  beat_record_t beat_log[$];

  // queues
  read_t reads[$];
  aw_t aws[$];
  wbeat_t wbeats[$];
  bresp_t bresps[$];
  int current_read;
  int current_bresp;
  int credits;
  bit beat_open;
  bit [MEM_ID_W-1:0] beat_id;

  function new(virtual cie_axi_if #(.ID_W(MEM_ID_W)) vif);
    this.vif = vif;
    current_read = -1;
    current_bresp = -1;
  endfunction

  function void set_backpressure(int unsigned ready_pct, int unsigned valid_pct);
    arready_pct = ready_pct;
    awready_pct = ready_pct;
    wready_pct  = ready_pct;
    rvalid_pct  = valid_pct;
    bvalid_pct  = valid_pct;
  endfunction

  function line_t peek(line_addr_t line);
    return mem.exists(line) ? mem[line] : initial_line(line);
  endfunction

  function void poke(line_addr_t line, line_t value);
    mem[line] = value;
  endfunction

  // Integrity hooks
  function void flip_bit(line_addr_t line, int unsigned bit_index);
    line_t value = peek(line);
    value[bit_index] = ~value[bit_index];
    mem[line] = value;
  endfunction

  function void splice(line_addr_t from_line, line_addr_t to_line);
    mem[to_line] = peek(from_line);
  endfunction

  // Counter-mode tag hooks, on the 8-byte tag at a byte address of the tag area
  function bit [63:0] tag_at(addr_t address);
    line_t value = peek(line_of(address));
    return value[address[LINE_OFFSET_W-1:0]*8+:64];
  endfunction

  function void set_tag(addr_t address, bit [63:0] tag);
    line_t value = peek(line_of(address));
    value[address[LINE_OFFSET_W-1:0]*8+:64] = tag;
    mem[line_of(address)] = value;
  endfunction

  function void flip_tag_bit(addr_t address, int unsigned bit_index);
    bit [63:0] tag = tag_at(address);
    tag[bit_index%64] = ~tag[bit_index%64];
    set_tag(address, tag);
  endfunction

  function void copy_tag(addr_t from_address, addr_t to_address);
    set_tag(to_address, tag_at(from_address));
  endfunction

  function void snapshot(const ref line_addr_t lines[$], ref line_t saved[line_addr_t]);
    saved.delete();
    foreach (lines[index]) saved[lines[index]] = peek(lines[index]);
  endfunction

  function void restore(const ref line_t saved[line_addr_t]);
    foreach (saved[line]) mem[line] = saved[line];
  endfunction

  function int unsigned accesses(line_addr_t line);
    int unsigned count = 0;
    if (line_reads.exists(line)) count += line_reads[line];
    if (line_writes.exists(line)) count += line_writes[line];
    return count;
  endfunction

  function bit idle();
    return reads.size() == 0 && aws.size() == 0 && wbeats.size() == 0 && bresps.size() == 0;
  endfunction

  function longint unsigned ready_time();
    return now_cycle() + 64'(latency) + ((jitter > 0) ? 64'($urandom_range(jitter)) : 64'd0);
  endfunction

  // Drop everything in flight, contents stay
  function void clear();
    unacked_writes.delete();
    reads.delete();
    aws.delete();
    wbeats.delete();
    bresps.delete();
    current_read = -1;
    current_bresp = -1;
    credits = CREDIT_LIMIT;
    beat_open = 1'b0;
    vif.arready <= 1'b0;
    vif.awready <= 1'b0;
    vif.wready  <= 1'b0;
    vif.rvalid  <= 1'b0;
    vif.bvalid  <= 1'b0;
  endfunction

  function void check_request(string channel, addr_t addr, bit [7:0] len, bit [2:0] size,
                              bit [1:0] burst);
    cie_report::check(addr[LINE_OFFSET_W-1:0] == '0, $sformatf(
                      "memory %s address %010h not line aligned", channel, addr));
    cie_report::check(len == 8'(BEATS - 1), $sformatf(
                      "memory %s length %0d, expected %0d", channel, len, BEATS - 1));
    cie_report::check(size == 3'(BEAT_SIZE), $sformatf(
                      "memory %s size %0d, expected %0d", channel, size, BEAT_SIZE));
    cie_report::check(burst == AXI_BURST_INCR, $sformatf(
                      "memory %s burst type %0d, expected INCR", channel, burst));
  endfunction

  function bit random_pct(int unsigned pct);
    return (pct >= 100) || ($urandom_range(99) < pct);
  endfunction

  // Oldest outstanding entry of its ID and due
  function bit read_eligible(int index);
    if (reads[index].ready_cycle > now_cycle()) return 1'b0;
    if (hold_read.exists(reads[index].line) && reads[index].beat == 0) return 1'b0;
    for (int older = 0; older < index; older++) begin
      if (reads[older].id == reads[index].id) return 1'b0;
    end
    return 1'b1;
  endfunction

  function bit bresp_eligible(int index);
    if (bresps[index].ready_cycle > now_cycle()) return 1'b0;
    if (hold_bresp.exists(bresps[index].line)) return 1'b0;
    for (int older = 0; older < index; older++) begin
      if (bresps[older].id == bresps[index].id) return 1'b0;
    end
    return 1'b1;
  endfunction

  function void sample_handshakes();
    if (vif.arvalid && vif.arready) begin
      read_t item;
      line_addr_t line = line_of(vif.araddr);
      check_request("read", vif.araddr, vif.arlen, vif.arsize, vif.arburst);
      item.id   = vif.arid;
      item.line = line;
      item.resp = read_error.exists(line) ? read_error[line] : AXI_RESP_OKAY;
      if (read_error_once.exists(line)) begin
        item.resp = read_error_once[line];
        read_error_once.delete(line);
      end
      item.data = (item.resp == AXI_RESP_OKAY) ? peek(line) : random_line();
      if (unacked_writes.exists(line) && unacked_writes[line] > 0) begin
        stale_read_count++;
        if (stale_reads && item.resp == AXI_RESP_OKAY) item.data = unacked_image[line];
      end
      item.ready_cycle = ready_time();
      item.beat = 0;
      reads.push_back(item);
      read_count++;
      line_reads[line] = line_reads.exists(line) ? line_reads[line] + 1 : 1;
    end

    if (vif.awvalid && vif.awready) begin
      aw_t item;
      check_request("write", vif.awaddr, vif.awlen, vif.awsize, vif.awburst);
      item.id   = vif.awid;
      item.line = line_of(vif.awaddr);
      aws.push_back(item);
    end

    if (vif.wvalid && vif.wready) begin
      wbeat_t beat;
      int unsigned pending_line = wbeats.size() / BEATS;
      beat.data = vif.wdata;
      beat.strb = vif.wstrb;
      beat.last = vif.wlast;
      if (keep_beats) begin
        beat_record_t record = '{now_cycle(), 1'b1, '0};
        if (pending_line < aws.size()) record.line = aws[pending_line].line;
        beat_log.push_back(record);
      end
      wbeats.push_back(beat);
      credits -= CHANNEL_CYCLES;
    end

    if (vif.rvalid && vif.rready) begin
      reads[current_read].beat++;
      credits -= CHANNEL_CYCLES;
      if (beat_open && reads[current_read].id != beat_id) interleaved_beats++;
      beat_open = reads[current_read].beat < BEATS;
      beat_id   = reads[current_read].id;
      if (reads[current_read].beat == BEATS) begin
        last_rbeat_cycle[reads[current_read].line] = now_cycle();
        if (keep_beats) beat_log.push_back('{now_cycle(), 1'b0, reads[current_read].line});
        if (current_read > 0) reads_passed++;
        reads.delete(current_read);
      end
      current_read = -1;
    end

    if (vif.bvalid && vif.bready) begin
      line_addr_t acked = bresps[current_bresp].line;
      if (unacked_writes.exists(acked) && unacked_writes[acked] > 0) unacked_writes[acked]--;
      if (current_bresp > 0) bresps_passed++;
      bresps.delete(current_bresp);
      current_bresp = -1;
    end
  endfunction

  // Commit a write once its data has arrived
  function void complete_writes();
    while (aws.size() > 0 && wbeats.size() >= BEATS) begin
      aw_t request = aws.pop_front();
      line_t value = peek(request.line);
      bresp_t response;
      strb_t strobes[$];
      for (int beat = 0; beat < BEATS; beat++) begin
        wbeat_t data_beat = wbeats.pop_front();
        cie_report::check(data_beat.last == (beat == BEATS - 1), $sformatf(
                          "memory WLAST wrong on beat %0d of line %09h", beat, request.line));
        strobes.push_back(data_beat.strb);
        for (int lane = 0; lane < STRB_W; lane++) begin
          if (data_beat.strb[lane]) value[(beat*STRB_W+lane)*8+:8] = data_beat.data[lane*8+:8];
        end
      end
      response.id = request.id;
      response.resp = write_error.exists(request.line) ? write_error[request.line] : AXI_RESP_OKAY;
      response.ready_cycle = ready_time() + 64'(bresp_delay[request.id[MEM_ID_W-1-:2]]);
      response.line = request.line;
      if (!unacked_writes.exists(request.line) || unacked_writes[request.line] == 0) begin
        unacked_image[request.line]  = peek(request.line);
        unacked_writes[request.line] = 0;
      end
      unacked_writes[request.line]++;
      if (response.resp == AXI_RESP_OKAY) mem[request.line] = value;
      bresps.push_back(response);
      last_wstrb[request.line] = strobes;
      last_write_cycle[request.line] = now_cycle();
      write_count++;
      line_writes[request.line] = line_writes.exists(request.line) ? line_writes[request.line] + 1 :
          1;
    end
  endfunction

  function bit drive_read();
    int candidates[$];
    if (vif.rvalid && !vif.rready) return 1'b1;
    if (current_read < 0 && !interleave) begin
      foreach (reads[index]) begin
        if (reads[index].beat > 0) current_read = index;
      end
    end
    if (current_read < 0) begin
      foreach (reads[index]) begin
        if (read_eligible(index)) candidates.push_back(index);
      end
      if (candidates.size() > 0) current_read = candidates[$urandom_range(candidates.size()-1)];
    end
    if (current_read < 0 || (bandwidth_limit && credits < int'(CHANNEL_CYCLES)) || !random_pct(
            rvalid_pct
        )) begin
      vif.rvalid <= 1'b0;
      if (interleave) current_read = -1;
      return 1'b0;
    end
    vif.rvalid <= 1'b1;
    vif.rid <= reads[current_read].id;
    vif.rdata <= reads[current_read].data[reads[current_read].beat*DATA_W+:DATA_W];
    vif.rresp <= reads[current_read].resp;
    vif.rlast <= (reads[current_read].beat == BEATS - 1);
    return 1'b1;
  endfunction

  function void drive_bresp();
    int candidates[$];
    if (vif.bvalid && !vif.bready) return;
    foreach (bresps[index]) begin
      if (bresp_eligible(index)) candidates.push_back(index);
    end
    if (candidates.size() == 0 || !random_pct(bvalid_pct)) begin
      vif.bvalid <= 1'b0;
      return;
    end
    current_bresp = candidates[$urandom_range(candidates.size()-1)];
    vif.bvalid <= 1'b1;
    vif.bid <= bresps[current_bresp].id;
    vif.bresp <= bresps[current_bresp].resp;
  endfunction

  task run();
    bit offering_read;
    clear();
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        clear();
        continue;
      end
      sample_handshakes();
      complete_writes();
      credits = (credits + CHANNEL_BEATS > CREDIT_LIMIT) ? CREDIT_LIMIT : credits + CHANNEL_BEATS;
      offering_read = drive_read();
      drive_bresp();
      vif.arready <= random_pct(arready_pct);
      vif.awready <= random_pct(awready_pct);
      vif.wready <= random_pct(
          wready_pct
      ) && (!bandwidth_limit || credits >= int'(CHANNEL_CYCLES * (offering_read ? 2 : 1)));
    end
  endtask

endclass
