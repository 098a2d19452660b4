// LLC burst with its expected outcome

class cie_axi_txn;

  bit write;
  bit [AXI_ID_W-1:0] id;
  addr_t addr;
  bit [7:0] len;
  bit [2:0] size;
  bit [1:0] burst;
  bit lock;
  bit [3:0] cache;
  bit [2:0] prot;

  data_t wdata[];
  strb_t wstrb[];

  // burst geometry
  bit illegal;
  addr_t beat_addr[];
  strb_t beat_lanes[];

  // expected outcome, fixed when the address is accepted, or open to an error after a key change
  bit either;
  bit [1:0] exp_bresp;
  data_t exp_rdata[];
  data_t exp_rmask[];
  bit [1:0] exp_rresp[];

  // progress
  longint unsigned accept_cycle;
  longint unsigned done_cycle;
  int unsigned beats_done;
  int unsigned wbeats_sent;
  bit [1:0] resp;

  function new(bit write, bit [AXI_ID_W-1:0] id, addr_t addr, int unsigned beats,
               int unsigned size = BEAT_SIZE, bit [1:0] burst = AXI_BURST_INCR, bit lock = 1'b0);
    this.write = write;
    this.id = id;
    this.addr = addr;
    this.len = 8'(beats - 1);
    this.size = 3'(size);
    this.burst = burst;
    this.lock = lock;
    this.cache = 4'b0011;
    this.prot = 3'b000;
    compute_beats();
    if (write) begin
      wdata = new[beats];
      wstrb = new[beats];
      foreach (wdata[beat]) begin
        wdata[beat] = random_data();
        wstrb[beat] = '1;
      end
    end
  endfunction

  function int unsigned beats();
    return int'(len) + 1;
  endfunction

  function string describe();
    string kind;
    kind = (burst == AXI_BURST_INCR) ? "INCR" : (burst == AXI_BURST_WRAP) ? "WRAP" :
           (burst == AXI_BURST_FIXED) ? "FIXED" : "BURST3";
    return $sformatf(
        "%s id=%0h addr=%010h %s len=%0d size=%0d lock=%0d",
        write ? "write" : "read",
        id,
        addr,
        kind,
        len,
        size,
        lock
    );
  endfunction

  // Work out beat addresses and lanes by the AXI rules
  function void compute_beats();
    int unsigned count;
    longint unsigned start;
    longint unsigned bytes;
    longint unsigned aligned;
    longint unsigned wrap_bytes;
    longint unsigned lower;
    longint unsigned address;
    int unsigned first_lane;
    int unsigned last_lane;

    count = beats();
    start = 64'(addr);
    bytes = 64'd1 << size;
    illegal = (burst == AXI_BURST_FIXED) || (burst == AXI_BURST_RESERVED) ||
              (int'(size) > BEAT_SIZE);
    if (burst == AXI_BURST_WRAP) begin
      if (!(count inside {2, 4, 8, 16}) || (start % bytes) != 0) illegal = 1'b1;
    end

    beat_addr = new[count];
    beat_lanes = new[count];
    aligned = start & ~(bytes - 1);
    wrap_bytes = bytes * 64'(count);
    lower = start & ~(wrap_bytes - 1);
    for (int beat = 0; beat < count; beat++) begin
      if (burst == AXI_BURST_WRAP) begin
        address = lower + ((start - lower + 64'(beat) * bytes) % wrap_bytes);
      end else if (burst == AXI_BURST_FIXED || beat == 0) begin
        address = start;
      end else begin
        address = aligned + 64'(beat) * bytes;
      end
      beat_addr[beat] = addr_t'(address);
      first_lane = 32'(address % 64'(STRB_W));
      last_lane = 32'(((address & ~(bytes - 1)) % 64'(STRB_W)) + bytes - 1);
      beat_lanes[beat] = '0;
      if (!illegal) begin
        for (int lane = int'(first_lane); lane <= int'(last_lane); lane++) begin
          beat_lanes[beat][lane] = 1'b1;
        end
      end
    end
  endfunction

  // Lines touched, in first-touch order
  function void lines(ref line_addr_t touched[$]);
    touched.delete();
    foreach (beat_addr[beat]) begin
      line_addr_t line = line_of(beat_addr[beat]);
      if (touched.size() == 0 || !(line inside {touched})) touched.push_back(line);
    end
  endfunction

endclass
