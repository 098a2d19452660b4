// LLC traffic model and response checker

class cie_llc_master;

  virtual cie_axi_if #(.ID_W(AXI_ID_W)) vif;
  cie_reg_model regs;
  cie_dram_model dram;

  // pacing and backpressure
  int unsigned rready_pct = 100;
  int unsigned bready_pct = 100;
  int unsigned request_pct = 100;
  int unsigned wvalid_pct = 100;

  // expected memory contents as seen by the LLC
  line_t shadow[line_addr_t];
  line_mask_t unknown[line_addr_t];

  // requests waiting, presented and outstanding
  cie_axi_txn ar_queue[$];
  cie_axi_txn aw_queue[$];
  cie_axi_txn w_queue[$];
  cie_axi_txn ar_current;
  cie_axi_txn aw_current;
  cie_axi_txn reads_out[2**AXI_ID_W][$];
  cie_axi_txn writes_out[2**AXI_ID_W][$];
  cie_axi_txn finished[$];
  bit keep_finished;

  // open read run, whose beats come back to back
  bit run_open;
  bit [AXI_ID_W-1:0] run_id;

  // progress
  int unsigned reads_outstanding;
  int unsigned writes_outstanding;
  longint unsigned reads_done;
  longint unsigned writes_done;
  longint unsigned last_progress;
  longint unsigned last_ar_accept;
  longint unsigned last_aw_accept;
  longint unsigned last_r_cycle;
  longint unsigned last_b_cycle;

  // Counter-mode requests outstanding, each held to the specification's longest wait from
  // acceptance to response
  int unsigned ctr_outstanding;
  longint unsigned ctr_limit = longint'(cie_pkc_pkg::CTR_REQUEST_BOUND);

  function new(virtual cie_axi_if #(.ID_W(AXI_ID_W)) vif, cie_reg_model regs, cie_dram_model dram);
    this.vif  = vif;
    this.regs = regs;
    this.dram = dram;
  endfunction

  function void set_backpressure(int unsigned ready_pct, int unsigned valid_pct);
    rready_pct  = ready_pct;
    bready_pct  = ready_pct;
    request_pct = valid_pct;
    wvalid_pct  = valid_pct;
  endfunction

  function line_t shadow_line(line_addr_t line);
    return shadow.exists(line) ? shadow[line] : initial_line(line);
  endfunction

  function line_mask_t unknown_bytes(line_addr_t line);
    return unknown.exists(line) ? unknown[line] : '0;
  endfunction

  function bit line_fails(line_addr_t line, bit write);
    if (regs.refused(line)) return 1'b1;
    return write ? dram.write_error.exists(line) : dram.read_error.exists(line);
  endfunction

  // Queue requests
  function cie_axi_txn read(bit [AXI_ID_W-1:0] id, addr_t addr, int unsigned beats = BEATS,
                            int unsigned size = BEAT_SIZE, bit [1:0] burst = AXI_BURST_INCR,
                            bit lock = 1'b0);
    cie_axi_txn txn = new(1'b0, id, addr, beats, size, burst, lock);
    ar_queue.push_back(txn);
    return txn;
  endfunction

  function cie_axi_txn write(bit [AXI_ID_W-1:0] id, addr_t addr, int unsigned beats = BEATS,
                             int unsigned size = BEAT_SIZE, bit [1:0] burst = AXI_BURST_INCR,
                             bit lock = 1'b0);
    cie_axi_txn txn = new(1'b1, id, addr, beats, size, burst, lock);
    aw_queue.push_back(txn);
    return txn;
  endfunction

  function int unsigned pending();
    return ar_queue.size() + aw_queue.size() + w_queue.size() + reads_outstanding +
           writes_outstanding + ((ar_current != null) ? 1 : 0) + ((aw_current != null) ? 1 : 0);
  endfunction

  // Plaintext of a line as the LLC sees it, with the bytes that are known
  function line_t plain_line(line_addr_t line, output line_mask_t known);
    bit [7:0] key_id = regs.key_id(line);
    known = ~unknown_bytes(line);
    if (!regs.xts(line)) return shadow_line(line);
    known = block_whole(known);
    return xts_crypt(1'b0, regs.key1[key_id], regs.key2[key_id], line, shadow_line(line));
  endfunction

  function bit counter_mode(cie_axi_txn txn);
    line_addr_t line = line_of(txn.beat_addr[0]);
    return !txn.illegal && !regs.in_metadata(line) && regs.policy(line) == POLICY_CTR;
  endfunction

  function void ctr_done(cie_axi_txn txn);
    longint unsigned latency = txn.done_cycle - txn.accept_cycle;
    if (!counter_mode(txn)) return;
    if (ctr_outstanding > 0) ctr_outstanding--;
    cie_report::check(latency <= ctr_limit, $sformatf(
                      "%s: answered %0d cycles after acceptance, above the counter-mode bound of %0d",
                      txn.describe(),
                      latency,
                      ctr_limit
                      ));
  endfunction

  // Fix the expected read data when AR is accepted
  function void accept_read(cie_axi_txn txn);
    int unsigned count = txn.beats();
    line_t plain[line_addr_t];
    line_mask_t plain_known[line_addr_t];
    txn.accept_cycle = now_cycle();
    txn.exp_rdata = new[count];
    txn.exp_rmask = new[count];
    txn.exp_rresp = new[count];
    for (int beat = 0; beat < count; beat++) begin
      line_addr_t  line = line_of(txn.beat_addr[beat]);
      int unsigned chunk = chunk_of(txn.beat_addr[beat]);
      if (txn.illegal || line_fails(line, 1'b0)) begin
        txn.exp_rresp[beat] = AXI_RESP_SLVERR;
        txn.exp_rdata[beat] = '0;
        txn.exp_rmask[beat] = '1;
      end else begin
        line_mask_t known;
        if (!plain.exists(line)) begin
          plain[line] = plain_line(line, known);
          plain_known[line] = known;
        end
        known = plain_known[line];
        if (regs.either(line)) txn.either = 1'b1;
        txn.exp_rresp[beat] = AXI_RESP_OKAY;
        txn.exp_rdata[beat] = plain[line][chunk*DATA_W+:DATA_W];
        txn.exp_rmask[beat] = expand_strobes(known[chunk*STRB_W+:STRB_W]);
      end
    end
    reads_out[txn.id].push_back(txn);
    reads_outstanding++;
    if (counter_mode(txn)) ctr_outstanding++;
  endfunction

  // Apply the write to the shadow when AW is accepted
  function void accept_write(cie_axi_txn txn);
    line_addr_t touched[$];
    bit failed = txn.illegal;
    line_t plain[line_addr_t];
    line_mask_t plain_known[line_addr_t];
    line_mask_t plain_written[line_addr_t];
    txn.accept_cycle = now_cycle();
    if (counter_mode(txn)) ctr_outstanding++;
    txn.lines(touched);
    foreach (touched[index]) begin
      if (line_fails(touched[index], 1'b1)) failed = 1'b1;
    end
    if (!txn.illegal) begin
      foreach (txn.beat_addr[beat]) begin
        line_addr_t line = line_of(txn.beat_addr[beat]);
        int unsigned chunk = chunk_of(txn.beat_addr[beat]);
        strb_t written = txn.wstrb[beat] & txn.beat_lanes[beat];
        line_t value;
        line_mask_t unsure;
        if (regs.refused(line)) continue;

        // XTS lines merge into their plaintext and are encrypted once the burst is walked
        if (regs.xts(line)) begin
          if (regs.either(line)) begin
            txn.either = 1'b1;
            unknown[line] = unknown_bytes(line) |
                block_expand(line_mask_t'(written) << (chunk * STRB_W));
            continue;
          end
          if (!plain.exists(line)) begin
            line_mask_t known;
            plain[line] = plain_line(line, known);
            plain_known[line] = known;
            plain_written[line] = '0;
          end
          for (int lane = 0; lane < STRB_W; lane++) begin
            if (!written[lane]) continue;
            plain[line][(chunk*STRB_W+lane)*8+:8]  = txn.wdata[beat][lane*8+:8];
            plain_written[line][chunk*STRB_W+lane] = 1'b1;
          end
          continue;
        end

        value  = shadow_line(line);
        unsure = unknown_bytes(line);
        for (int lane = 0; lane < STRB_W; lane++) begin
          if (!written[lane]) continue;
          if (dram.write_error.exists(line)) begin
            unsure[chunk*STRB_W+lane] = 1'b1;
          end else begin
            value[(chunk*STRB_W+lane)*8+:8] = txn.wdata[beat][lane*8+:8];
            unsure[chunk*STRB_W+lane] = 1'b0;
          end
        end
        shadow[line]  = value;
        unknown[line] = unsure;
      end
    end
    foreach (plain[line]) begin
      bit [7:0] key_id = regs.key_id(line);
      line_mask_t blocks = block_expand(plain_written[line]);
      line_mask_t sure = block_whole(plain_known[line] | plain_written[line]);
      line_t cipher = xts_crypt(1'b1, regs.key1[key_id], regs.key2[key_id], line, plain[line]);
      line_t value = shadow_line(line);
      line_mask_t unsure = unknown_bytes(line);
      for (int index = 0; index < LINE_BYTES; index++) begin
        if (!blocks[index]) continue;
        if (dram.write_error.exists(line)) begin
          unsure[index] = 1'b1;
        end else begin
          value[index*8+:8] = cipher[index*8+:8];
          unsure[index] = !sure[index];
        end
      end
      shadow[line]  = value;
      unknown[line] = unsure;
    end
    txn.exp_bresp = failed ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
    writes_out[txn.id].push_back(txn);
    writes_outstanding++;
  endfunction

  // Mark every byte a write may have reached as unknown
  function void forget_write(cie_axi_txn txn);
    if (txn.illegal) return;
    foreach (txn.beat_addr[beat]) begin
      line_addr_t line = line_of(txn.beat_addr[beat]);
      int unsigned chunk = chunk_of(txn.beat_addr[beat]);
      line_mask_t unsure = unknown_bytes(line);
      strb_t written = txn.wstrb[beat] & txn.beat_lanes[beat];
      for (int lane = 0; lane < STRB_W; lane++) begin
        if (written[lane]) unsure[chunk*STRB_W+lane] = 1'b1;
      end
      // an XTS write changes whole blocks, and the region may already be gone after a reset
      unknown[line] = unknown_bytes(line) | block_expand(unsure & ~unknown_bytes(line));
    end
  endfunction

  function void check_rbeat();
    cie_axi_txn  txn;
    int unsigned beat;
    if (reads_out[vif.rid].size() == 0) begin
      cie_report::error($sformatf("R beat for ID %0h with no read outstanding", vif.rid));
      return;
    end
    if (run_open) begin
      cie_report::check(vif.rid == run_id, $sformatf(
                        "R beat for ID %0h inside a run of ID %0h", vif.rid, run_id));
    end
    txn  = reads_out[vif.rid][0];
    beat = txn.beats_done;
    if (beat < int'(txn.len)) begin
      run_open = txn.illegal ?
          ((beat + 1) % 64 != 0) : (line_of(txn.beat_addr[beat+1]) == line_of(txn.beat_addr[beat]));
    end else begin
      run_open = 1'b0;
    end
    run_id = vif.rid;
    if (txn.either && vif.rresp == AXI_RESP_SLVERR) begin
      cie_report::check(vif.rdata == '0, $sformatf(
                        "%s beat %0d: SLVERR with data %0h", txn.describe(), beat, vif.rdata));
    end else
      cie_report::check(vif.rresp == txn.exp_rresp[beat], $sformatf(
                        "%s beat %0d: RRESP %s, expected %s",
                        txn.describe(),
                        beat,
                        resp_name(
                            vif.rresp
                        ),
                        resp_name(
                            txn.exp_rresp[beat]
                        )
                        ));
    if (!(txn.either && vif.rresp == AXI_RESP_SLVERR))
      cie_report::check(
          (vif.rdata & txn.exp_rmask[beat]) == (txn.exp_rdata[beat] & txn.exp_rmask[beat]),
          $sformatf(
          "%s beat %0d: RDATA %0h, expected %0h",
          txn.describe(),
          beat,
          vif.rdata,
          txn.exp_rdata[beat]
          ));
    cie_report::check(vif.rlast == (beat == int'(txn.len)), $sformatf(
                      "%s beat %0d: RLAST %0d", txn.describe(), beat, vif.rlast));
    if (vif.rresp > txn.resp) txn.resp = vif.rresp;
    txn.beats_done++;
    if (txn.beats_done == txn.beats()) begin
      void'(reads_out[vif.rid].pop_front());
      txn.done_cycle = now_cycle();
      ctr_done(txn);
      reads_outstanding--;
      reads_done++;
      last_r_cycle = now_cycle();
      if (keep_finished) finished.push_back(txn);
    end
  endfunction

  function void check_bresp();
    cie_axi_txn txn;
    if (writes_out[vif.bid].size() == 0) begin
      cie_report::error($sformatf("B for ID %0h with no write outstanding", vif.bid));
      return;
    end
    txn = writes_out[vif.bid].pop_front();
    cie_report::check(txn.wbeats_sent == txn.beats(), $sformatf(
                      "%s: B before its last W beat", txn.describe()));
    cie_report::check(
        vif.bresp == txn.exp_bresp || (txn.either && vif.bresp == AXI_RESP_SLVERR), $sformatf(
        "%s: BRESP %s, expected %s", txn.describe(), resp_name(vif.bresp), resp_name(txn.exp_bresp)
        ));
    txn.resp = vif.bresp;
    txn.done_cycle = now_cycle();
    ctr_done(txn);
    writes_outstanding--;
    writes_done++;
    last_b_cycle = now_cycle();
    if (keep_finished) finished.push_back(txn);
  endfunction

  // A key slot goes away: accepted requests on it may complete or fail
  function void key_dropped(bit [7:0] key_id);
    for (int id = 0; id < 2 ** AXI_ID_W; id++) begin
      foreach (reads_out[id][index]) begin
        if (touches_key(reads_out[id][index], key_id)) reads_out[id][index].either = 1'b1;
      end
      foreach (writes_out[id][index]) begin
        cie_axi_txn txn = writes_out[id][index];
        if (!touches_key(txn, key_id)) continue;
        txn.either = 1'b1;
        forget_write(txn);
      end
    end
  endfunction

  function bit touches_key(cie_axi_txn txn, bit [7:0] key_id);
    line_addr_t touched[$];
    if (txn.illegal) return 1'b0;
    txn.lines(touched);
    foreach (touched[index]) begin
      if (regs.xts(touched[index]) && regs.key_id(touched[index]) == key_id) return 1'b1;
    end
    return 1'b0;
  endfunction

  function void drop_queued();
    ar_queue.delete();
    aw_queue.delete();
  endfunction

  // Drop what the engine accepted, as the peers are reset with it
  function void clear();
    for (int id = 0; id < 2 ** AXI_ID_W; id++) begin
      foreach (writes_out[id][index]) forget_write(writes_out[id][index]);
      reads_out[id].delete();
      writes_out[id].delete();
    end
    if (ar_current != null) ar_queue.push_front(ar_current);
    if (aw_current != null) begin
      aw_current.wbeats_sent = 0;
      aw_queue.push_front(aw_current);
    end
    w_queue.delete();
    ar_current = null;
    aw_current = null;
    reads_outstanding = 0;
    writes_outstanding = 0;
    ctr_outstanding = 0;
    run_open = 1'b0;
    vif.arvalid <= 1'b0;
    vif.awvalid <= 1'b0;
    vif.wvalid  <= 1'b0;
    vif.rready  <= 1'b0;
    vif.bready  <= 1'b0;
  endfunction

  function bit random_pct(int unsigned pct);
    return (pct >= 100) || ($urandom_range(99) < pct);
  endfunction

  function void sample_handshakes();
    bit ar_handshake = vif.arvalid && vif.arready;
    bit aw_handshake = vif.awvalid && vif.awready;
    // an AW taken in the same cycle as an AR is ordered first
    if (aw_handshake) begin
      accept_write(aw_current);
      aw_current = null;
      last_aw_accept = now_cycle();
      last_progress = now_cycle();
    end
    if (ar_handshake) begin
      accept_read(ar_current);
      ar_current = null;
      last_ar_accept = now_cycle();
      last_progress = now_cycle();
    end
    if (vif.wvalid && vif.wready) begin
      w_queue[0].wbeats_sent++;
      if (w_queue[0].wbeats_sent == w_queue[0].beats()) void'(w_queue.pop_front());
      last_progress = now_cycle();
    end
    if (vif.rvalid && vif.rready) begin
      check_rbeat();
      last_progress = now_cycle();
    end
    if (vif.bvalid && vif.bready) begin
      check_bresp();
      last_progress = now_cycle();
    end
  endfunction

  function void drive_ar();
    if (ar_current == null && ar_queue.size() > 0 && random_pct(request_pct)) begin
      ar_current = ar_queue.pop_front();
      vif.arid <= ar_current.id;
      vif.araddr <= ar_current.addr;
      vif.arlen <= ar_current.len;
      vif.arsize <= ar_current.size;
      vif.arburst <= ar_current.burst;
      vif.arlock <= ar_current.lock;
      vif.arcache <= ar_current.cache;
      vif.arprot <= ar_current.prot;
    end
    vif.arvalid <= (ar_current != null);
  endfunction

  function void drive_aw();
    if (aw_current == null && aw_queue.size() > 0 && random_pct(request_pct)) begin
      aw_current = aw_queue.pop_front();
      w_queue.push_back(aw_current);
      vif.awid <= aw_current.id;
      vif.awaddr <= aw_current.addr;
      vif.awlen <= aw_current.len;
      vif.awsize <= aw_current.size;
      vif.awburst <= aw_current.burst;
      vif.awlock <= aw_current.lock;
      vif.awcache <= aw_current.cache;
      vif.awprot <= aw_current.prot;
    end
    vif.awvalid <= (aw_current != null);
  endfunction

  function void drive_w();
    cie_axi_txn  txn;
    int unsigned beat;
    if (vif.wvalid && !vif.wready) return;
    if (w_queue.size() == 0 || !random_pct(wvalid_pct)) begin
      vif.wvalid <= 1'b0;
      return;
    end
    txn  = w_queue[0];
    beat = txn.wbeats_sent;
    vif.wvalid <= 1'b1;
    vif.wdata  <= txn.wdata[beat];
    vif.wstrb  <= txn.wstrb[beat];
    vif.wlast  <= (beat == int'(txn.len));
  endfunction

  task run();
    clear();
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        clear();
        continue;
      end
      sample_handshakes();
      drive_ar();
      drive_aw();
      drive_w();
      vif.rready <= random_pct(rready_pct);
      vif.bready <= random_pct(bready_pct);
    end
  endtask

endclass
