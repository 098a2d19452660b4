// Caen-IME scoreboard

// Build with dv/model/*.c and -LDFLAGS -lcrypto. At the end of a test, call
// final_check() and then read error_count_o. outstanding() counts the bursts
// still waiting for their response. rbeat_count_o and mem_wbeat_count_o count the
// LLC R beats and memory W beats handed to the model since time zero.

module cie_scoreboard
  import cie_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic    llc_ime_awvalid_i,
    input logic    ime_llc_awready_o,
    input axi_id_t llc_ime_awid_i,
    input addr_t   llc_ime_awaddr_i,
    input logic [7:0] llc_ime_awlen_i,
    input logic [2:0] llc_ime_awsize_i,
    input logic [1:0] llc_ime_awburst_i,
    input logic llc_ime_awlock_i,
    input logic [3:0] llc_ime_awcache_i,
    input logic [2:0] llc_ime_awprot_i,

    input logic  llc_ime_wvalid_i,
    input logic  ime_llc_wready_o,
    input data_t llc_ime_wdata_i,
    input strb_t llc_ime_wstrb_i,
    input logic  llc_ime_wlast_i,

    input logic ime_llc_bvalid_o,
    input logic llc_ime_bready_i,
    input axi_id_t ime_llc_bid_o,
    input logic [1:0] ime_llc_bresp_o,

    input logic llc_ime_arvalid_i,
    input logic ime_llc_arready_o,
    input axi_id_t llc_ime_arid_i,
    input addr_t llc_ime_araddr_i,
    input logic [7:0] llc_ime_arlen_i,
    input logic [2:0] llc_ime_arsize_i,
    input logic [1:0] llc_ime_arburst_i,
    input logic llc_ime_arlock_i,
    input logic [3:0] llc_ime_arcache_i,
    input logic [2:0] llc_ime_arprot_i,

    input logic ime_llc_rvalid_o,
    input logic llc_ime_rready_i,
    input axi_id_t ime_llc_rid_o,
    input data_t ime_llc_rdata_o,
    input logic [1:0] ime_llc_rresp_o,
    input logic ime_llc_rlast_o,

    input logic ime_mem_awvalid_o,
    input logic mem_ime_awready_i,
    input mem_id_t ime_mem_awid_o,
    input addr_t ime_mem_awaddr_o,
    input logic [7:0] ime_mem_awlen_o,
    input logic [2:0] ime_mem_awsize_o,
    input logic [1:0] ime_mem_awburst_o,
    input logic ime_mem_awlock_o,
    input logic [3:0] ime_mem_awcache_o,
    input logic [2:0] ime_mem_awprot_o,

    input logic  ime_mem_wvalid_o,
    input logic  mem_ime_wready_i,
    input data_t ime_mem_wdata_o,
    input strb_t ime_mem_wstrb_o,
    input logic  ime_mem_wlast_o,

    input logic mem_ime_bvalid_i,
    input logic ime_mem_bready_o,
    input mem_id_t mem_ime_bid_i,
    input logic [1:0] mem_ime_bresp_i,

    input logic ime_mem_arvalid_o,
    input logic mem_ime_arready_i,
    input mem_id_t ime_mem_arid_o,
    input addr_t ime_mem_araddr_o,
    input logic [7:0] ime_mem_arlen_o,
    input logic [2:0] ime_mem_arsize_o,
    input logic [1:0] ime_mem_arburst_o,
    input logic ime_mem_arlock_o,
    input logic [3:0] ime_mem_arcache_o,
    input logic [2:0] ime_mem_arprot_o,

    input logic mem_ime_rvalid_i,
    input logic ime_mem_rready_o,
    input mem_id_t mem_ime_rid_i,
    input data_t mem_ime_rdata_i,
    input logic [1:0] mem_ime_rresp_i,
    input logic mem_ime_rlast_i,

    input logic apb_ime_psel_i,
    input logic apb_ime_penable_i,
    input logic apb_ime_pwrite_i,
    input logic [APB_ADDR_W-1:0] apb_ime_paddr_i,
    input logic [APB_DATA_W-1:0] apb_ime_pwdata_i,
    input logic [3:0] apb_ime_pstrb_i,
    input logic [2:0] apb_ime_pprot_i,
    input logic ime_apb_pready_o,
    input logic [APB_DATA_W-1:0] ime_apb_prdata_o,
    input logic ime_apb_pslverr_o,

    input logic ime_irq_o,
    input logic trng_ime_bit_i,

    output int unsigned error_count_o,
    output int unsigned resp_count_o,
    output int unsigned rbeat_count_o,
    output int unsigned mem_wbeat_count_o
);

  // model calls
  import "DPI-C" function void cie_dpi_init(
    input int unsigned data_w,
    input int unsigned axi_id_w,
    input int unsigned trackers,
    input int unsigned key_ids,
    input int unsigned regions,
    input int unsigned pages_log2,
    input int unsigned tree_levels,
    input int unsigned mask_order,
    input int unsigned aes_lanes,
    input int unsigned walk_slots
  );
  import "DPI-C" function void cie_dpi_reset(input longint unsigned time_now);
  import "DPI-C" function int unsigned cie_dpi_apb(
    input longint unsigned time_now,
    input int write,
    input int unsigned addr,
    input int unsigned wdata,
    input int unsigned strb,
    input int unsigned prdata,
    input int pslverr
  );
  import "DPI-C" function int unsigned cie_dpi_ar(
    input longint unsigned time_now,
    input int unsigned id,
    input longint unsigned addr,
    input int unsigned len,
    input int unsigned size,
    input int unsigned burst,
    input int lock
  );
  import "DPI-C" function int unsigned cie_dpi_aw(
    input longint unsigned time_now,
    input int unsigned id,
    input longint unsigned addr,
    input int unsigned len,
    input int unsigned size,
    input int unsigned burst,
    input int lock
  );
  import "DPI-C" function int unsigned cie_dpi_w(
    input longint unsigned time_now,
    input bit [DATA_W-1:0] data,
    input longint unsigned strb,
    input int last
  );
  import "DPI-C" function int unsigned cie_dpi_r(
    input longint unsigned time_now,
    input int unsigned id,
    input bit [DATA_W-1:0] data,
    input int unsigned resp,
    input int last
  );
  import "DPI-C" function int unsigned cie_dpi_b(
    input longint unsigned time_now,
    input int unsigned id,
    input int unsigned resp
  );
  import "DPI-C" function int unsigned cie_dpi_mem_ar(
    input longint unsigned time_now,
    input int unsigned id,
    input longint unsigned addr,
    input int unsigned len,
    input int unsigned size,
    input int unsigned burst,
    input int unsigned lock,
    input int unsigned cache,
    input int unsigned prot
  );
  import "DPI-C" function int unsigned cie_dpi_mem_r(
    input longint unsigned time_now,
    input int unsigned id,
    input bit [DATA_W-1:0] data,
    input int unsigned resp,
    input int last
  );
  import "DPI-C" function int unsigned cie_dpi_mem_aw(
    input longint unsigned time_now,
    input int unsigned id,
    input longint unsigned addr,
    input int unsigned len,
    input int unsigned size,
    input int unsigned burst,
    input int unsigned lock,
    input int unsigned cache,
    input int unsigned prot
  );
  import "DPI-C" function int unsigned cie_dpi_mem_w(
    input longint unsigned time_now,
    input bit [DATA_W-1:0] data,
    input longint unsigned strb,
    input int last
  );
  import "DPI-C" function int unsigned cie_dpi_mem_b(
    input longint unsigned time_now,
    input int unsigned id,
    input int unsigned resp
  );
  import "DPI-C" function void cie_dpi_apb_setup();
  import "DPI-C" function void cie_dpi_counter_tick();
  import "DPI-C" function void cie_dpi_entropy(input int raw_bit);
  import "DPI-C" function int unsigned cie_dpi_final(input longint unsigned time_now);
  import "DPI-C" function longint unsigned cie_dpi_response_count();
  import "DPI-C" function int unsigned cie_dpi_outstanding();
  import "DPI-C" function void cie_dpi_tree_epoch(input bit [95:0] epoch);

  // The internal reset ends at the second edge with rst_ni high, and a request held from the
  // first cycle is accepted at the third edge (both together when AR and AW are held, AW
  // ordered first).
  localparam int unsigned ResetCycles = 2;
  localparam int unsigned ResetAcceptCycles = 3;

  // These start from a known value even when the simulation randomizes initial state.
  /* verilator lint_off PROCASSINIT */
  int unsigned errors_q = 0;
  longint unsigned observed_time = '1;
  logic reset_seen_q = 1'b0;
  int unsigned rbeats_q = 0;
  int unsigned mem_wbeats_q = 0;
  /* verilator lint_on PROCASSINIT */
  int unsigned response_count_q;
  int unsigned cycles_since_reset_q;
  logic ar_reset_wait_q;
  logic aw_reset_wait_q;

  logic llc_r_stall_q;
  logic llc_b_stall_q;
  logic mem_ar_stall_q;
  logic mem_aw_stall_q;
  logic mem_w_stall_q;
  logic [AXI_ID_W+DATA_W+2:0] llc_r_held_q;
  logic [AXI_ID_W+1:0] llc_b_held_q;
  logic [MEM_ID_W+ADDR_W+20:0] mem_ar_held_q;
  logic [MEM_ID_W+ADDR_W+20:0] mem_aw_held_q;
  logic [DATA_W+STRB_W:0] mem_w_held_q;

  assign error_count_o = errors_q;

  // Tree epoch, taken from the metadata engine's port because no register shows it. The port
  // holds byte 4 of the activation block in its top bits, like a block, so its bytes are
  // reversed for the model, which takes byte 4 + j of the activation block as byte j.
  localparam bit [APB_ADDR_W-1:0] StatusAddr = 12'h014;
  localparam int unsigned StatusTreeReady = 0;
  localparam int unsigned StatusTreeInitBusy = 5;
`ifdef CIE_TB_HAS_MDE
  localparam bit EpochProbe = 1'b1;
  wire [95:0] tree_epoch = cie_tb.u_dut.u_mde.mde_ks_epoch_o;
`else
  localparam bit EpochProbe = 1'b0;
  wire [95:0] tree_epoch = '0;
`endif
  /* verilator lint_off PROCASSINIT */
  int unsigned epochs_given_q = 0;
  /* verilator lint_on PROCASSINIT */

  // cache, protection and interrupt are not checked here
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_inputs = ^{
    llc_ime_awcache_i,
    llc_ime_awprot_i,
    llc_ime_arcache_i,
    llc_ime_arprot_i,
    apb_ime_pprot_i
  };
  /* verilator lint_on UNUSEDSIGNAL */
  assign resp_count_o = response_count_q;
  assign rbeat_count_o = rbeats_q;
  assign mem_wbeat_count_o = mem_wbeats_q;

  // handshakes
  wire llc_aw_fire = llc_ime_awvalid_i && ime_llc_awready_o;
  wire llc_w_fire = llc_ime_wvalid_i && ime_llc_wready_o;
  wire llc_b_fire = ime_llc_bvalid_o && llc_ime_bready_i;
  wire llc_ar_fire = llc_ime_arvalid_i && ime_llc_arready_o;
  wire llc_r_fire = ime_llc_rvalid_o && llc_ime_rready_i;
  wire mem_aw_fire = ime_mem_awvalid_o && mem_ime_awready_i;
  wire mem_w_fire = ime_mem_wvalid_o && mem_ime_wready_i;
  wire mem_b_fire = mem_ime_bvalid_i && ime_mem_bready_o;
  wire mem_ar_fire = ime_mem_arvalid_o && mem_ime_arready_i;
  wire mem_r_fire = mem_ime_rvalid_i && ime_mem_rready_o;
  wire apb_fire = apb_ime_psel_i && apb_ime_penable_i && ime_apb_pready_o;

  // payloads that must hold while a valid waits
  wire [AXI_ID_W+DATA_W+2:0] llc_r_payload = {
    ime_llc_rid_o, ime_llc_rdata_o, ime_llc_rresp_o, ime_llc_rlast_o
  };
  wire [AXI_ID_W+1:0] llc_b_payload = {ime_llc_bid_o, ime_llc_bresp_o};
  wire [MEM_ID_W+ADDR_W+20:0] mem_ar_payload = {
    ime_mem_arid_o,
    ime_mem_araddr_o,
    ime_mem_arlen_o,
    ime_mem_arsize_o,
    ime_mem_arburst_o,
    ime_mem_arlock_o,
    ime_mem_arcache_o,
    ime_mem_arprot_o
  };
  wire [MEM_ID_W+ADDR_W+20:0] mem_aw_payload = {
    ime_mem_awid_o,
    ime_mem_awaddr_o,
    ime_mem_awlen_o,
    ime_mem_awsize_o,
    ime_mem_awburst_o,
    ime_mem_awlock_o,
    ime_mem_awcache_o,
    ime_mem_awprot_o
  };
  wire [DATA_W+STRB_W:0] mem_w_payload = {ime_mem_wdata_o, ime_mem_wstrb_o, ime_mem_wlast_o};

  function automatic longint unsigned now();
    return longint'($time);
  endfunction

  function automatic void fail(string channel, int unsigned id, addr_t addr, string what,
                               string expected, string actual);
    $display("cie_scoreboard: ERROR t=%0d %s id=0x%02h addr=0x%010h %s expected=%s actual=%s",
             now(), channel, id, addr, what, expected, actual);
    errors_q++;
  endfunction

  // Check that the engine has answered everything. A call made at a rising edge observes the
  // handshakes of that edge first, because the calling process can run before this module's.
  function automatic void final_check();
    if (clk_i && rst_ni && observed_time != now()) begin
      observe();
    end
    errors_q += cie_dpi_final(now());
    $display("cie_scoreboard: %0d responses checked, %0d errors, %0d tree epochs taken",
             cie_dpi_response_count(), errors_q, epochs_given_q);
  endfunction

  function automatic int unsigned outstanding();
    return cie_dpi_outstanding();
  endfunction

  initial begin
    cie_dpi_init(DATA_W, AXI_ID_W, TRACKERS, KEY_IDS, REGIONS, PAGES_LOG2, TREE_LEVELS, MASK_ORDER,
                 AES_LANES, WALK_SLOTS);
  end

  // drop everything in flight
  always @(negedge rst_ni) begin
    cie_dpi_reset(now());
  end

  // A raw bit stuck long enough can raise a health alarm, which the model must allow for
  always @(posedge clk_i) begin
    cie_dpi_entropy(int'(trng_ime_bit_i));
  end

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      cycles_since_reset_q <= 0;
      ar_reset_wait_q <= 1'b0;
      aw_reset_wait_q <= 1'b0;
      llc_r_stall_q <= 1'b0;
      llc_b_stall_q <= 1'b0;
      mem_ar_stall_q <= 1'b0;
      mem_aw_stall_q <= 1'b0;
      mem_w_stall_q <= 1'b0;
      reset_seen_q <= 1'b1;

      // Skip the first edge of a reset held from time zero, when no reset edge has reached the
      // asynchronous flops yet.
      if (reset_seen_q) begin
        check_reset_outputs();
      end
    end else begin
      if (cycles_since_reset_q < ResetCycles) begin
        check_reset_outputs();
      end
      check_first_accept();
      check_stable();
      if (observed_time != now()) begin
        observe();
      end
      response_count_q <= 32'(cie_dpi_response_count());
      cycles_since_reset_q <= cycles_since_reset_q + 1;
      llc_r_stall_q <= ime_llc_rvalid_o && !llc_ime_rready_i;
      llc_b_stall_q <= ime_llc_bvalid_o && !llc_ime_bready_i;
      mem_ar_stall_q <= ime_mem_arvalid_o && !mem_ime_arready_i;
      mem_aw_stall_q <= ime_mem_awvalid_o && !mem_ime_awready_i;
      mem_w_stall_q <= ime_mem_wvalid_o && !mem_ime_wready_i;
      llc_r_held_q <= llc_r_payload;
      llc_b_held_q <= llc_b_payload;
      mem_ar_held_q <= mem_ar_payload;
      mem_aw_held_q <= mem_aw_payload;
      mem_w_held_q <= mem_w_payload;
    end
  end

  task automatic check_reset_outputs();
    logic [11:0] handshake_outputs;

    handshake_outputs = {
      ime_llc_awready_o,
      ime_llc_wready_o,
      ime_llc_bvalid_o,
      ime_llc_arready_o,
      ime_llc_rvalid_o,
      ime_mem_awvalid_o,
      ime_mem_wvalid_o,
      ime_mem_bready_o,
      ime_mem_arvalid_o,
      ime_mem_rready_o,
      ime_apb_pready_o,
      ime_irq_o
    };
    if (handshake_outputs != '0) begin
      fail("reset", 0, 0,
           "ready or valid high in reset {awready wready bvalid arready rvalid mem_awvalid mem_wvalid mem_bready mem_arvalid mem_rready pready irq}",
           "0", $sformatf("%b", handshake_outputs));
    end
  endtask

  // requests presented in the first cycle after reset
  task automatic check_first_accept();
    int unsigned cycle = cycles_since_reset_q + 1;
    int unsigned ar_deadline = ResetAcceptCycles;
    int unsigned aw_deadline = ResetAcceptCycles;
    logic ar_wait = (cycle == 1) ? llc_ime_arvalid_i : (ar_reset_wait_q && llc_ime_arvalid_i);
    logic aw_wait = (cycle == 1) ? llc_ime_awvalid_i : (aw_reset_wait_q && llc_ime_awvalid_i);

    if (ar_wait && !llc_ar_fire && cycle == ar_deadline) begin
      fail("AR", int'(llc_ime_arid_i), llc_ime_araddr_i, "not accepted after reset, cycles",
           $sformatf("%0d", ar_deadline), "more");
    end
    if (aw_wait && !llc_aw_fire && cycle == aw_deadline) begin
      fail("AW", int'(llc_ime_awid_i), llc_ime_awaddr_i, "not accepted after reset, cycles",
           $sformatf("%0d", aw_deadline), "more");
    end
    ar_reset_wait_q <= ar_wait && !llc_ar_fire && cycle < ar_deadline;
    aw_reset_wait_q <= aw_wait && !llc_aw_fire && cycle < aw_deadline;
  endtask

  // AXI valid and payload held until accepted
  task automatic check_stable();
    if (llc_r_stall_q && (!ime_llc_rvalid_o || llc_r_payload != llc_r_held_q)) begin
      fail("R", int'(ime_llc_rid_o), 0, "changed while waiting for RREADY", $sformatf(
           "%h", llc_r_held_q), $sformatf("%h", llc_r_payload));
    end
    if (llc_b_stall_q && (!ime_llc_bvalid_o || llc_b_payload != llc_b_held_q)) begin
      fail("B", int'(ime_llc_bid_o), 0, "changed while waiting for BREADY", $sformatf(
           "%h", llc_b_held_q), $sformatf("%h", llc_b_payload));
    end
    if (mem_ar_stall_q && (!ime_mem_arvalid_o || mem_ar_payload != mem_ar_held_q)) begin
      fail("memory AR", int'(ime_mem_arid_o), ime_mem_araddr_o, "changed while waiting for ARREADY",
           $sformatf("%h", mem_ar_held_q), $sformatf("%h", mem_ar_payload));
    end
    if (mem_aw_stall_q && (!ime_mem_awvalid_o || mem_aw_payload != mem_aw_held_q)) begin
      fail("memory AW", int'(ime_mem_awid_o), ime_mem_awaddr_o, "changed while waiting for AWREADY",
           $sformatf("%h", mem_aw_held_q), $sformatf("%h", mem_aw_payload));
    end
    if (mem_w_stall_q && (!ime_mem_wvalid_o || mem_w_payload != mem_w_held_q)) begin
      fail("memory W", 0, 0, "changed while waiting for WREADY", $sformatf("%h", mem_w_held_q),
           $sformatf("%h", mem_w_payload));
    end
  endtask

  // Requests go first and register writes last, so that a request accepted in the
  // same cycle as a register write is looked up with the old register value.
  function automatic void observe();
    longint unsigned t = now();

    observed_time = t;

    // A counter read shows the runs answered two cycles or more before its setup cycle,
    // because the register file counts a run in the cycle after its response.
    if (apb_ime_psel_i && !apb_ime_penable_i) begin
      cie_dpi_apb_setup();
    end
    cie_dpi_counter_tick();

    // pass an AW and AR of one cycle in that order
    if (llc_aw_fire) begin
      errors_q += cie_dpi_aw(
          t,
          int'(llc_ime_awid_i),
          longint'(llc_ime_awaddr_i),
          int'(llc_ime_awlen_i),
          int'(llc_ime_awsize_i),
          int'(llc_ime_awburst_i),
          int'(llc_ime_awlock_i)
      );
    end
    if (llc_ar_fire) begin
      errors_q += cie_dpi_ar(
          t,
          int'(llc_ime_arid_i),
          longint'(llc_ime_araddr_i),
          int'(llc_ime_arlen_i),
          int'(llc_ime_arsize_i),
          int'(llc_ime_arburst_i),
          int'(llc_ime_arlock_i)
      );
    end
    if (llc_w_fire) begin
      errors_q += cie_dpi_w(t, llc_ime_wdata_i, longint'(llc_ime_wstrb_i), int'(llc_ime_wlast_i));
    end

    if (mem_ar_fire) begin
      errors_q += cie_dpi_mem_ar(
          t,
          int'(ime_mem_arid_o),
          longint'(ime_mem_araddr_o),
          int'(ime_mem_arlen_o),
          int'(ime_mem_arsize_o),
          int'(ime_mem_arburst_o),
          int'(ime_mem_arlock_o),
          int'(ime_mem_arcache_o),
          int'(ime_mem_arprot_o)
      );
    end
    if (mem_aw_fire) begin
      errors_q += cie_dpi_mem_aw(
          t,
          int'(ime_mem_awid_o),
          longint'(ime_mem_awaddr_o),
          int'(ime_mem_awlen_o),
          int'(ime_mem_awsize_o),
          int'(ime_mem_awburst_o),
          int'(ime_mem_awlock_o),
          int'(ime_mem_awcache_o),
          int'(ime_mem_awprot_o)
      );
    end
    if (mem_w_fire) begin
      errors_q += cie_dpi_mem_w(
          t, ime_mem_wdata_o, longint'(ime_mem_wstrb_o), int'(ime_mem_wlast_o)
      );
      mem_wbeats_q++;
    end
    if (mem_r_fire) begin
      errors_q += cie_dpi_mem_r(t, int'(mem_ime_rid_i), mem_ime_rdata_i, int'(mem_ime_rresp_i),
                                int'(mem_ime_rlast_i));
    end
    if (mem_b_fire) begin
      errors_q += cie_dpi_mem_b(t, int'(mem_ime_bid_i), int'(mem_ime_bresp_i));
    end

    if (llc_r_fire) begin
      errors_q += cie_dpi_r(
          t, int'(ime_llc_rid_o), ime_llc_rdata_o, int'(ime_llc_rresp_o), int'(ime_llc_rlast_o)
      );
      rbeats_q++;
    end
    if (llc_b_fire) begin
      errors_q += cie_dpi_b(t, int'(ime_llc_bid_o), int'(ime_llc_bresp_o));
    end

    if (apb_fire) begin
      errors_q += cie_dpi_apb(
          t,
          int'(apb_ime_pwrite_i),
          int'(apb_ime_paddr_i),
          int'(apb_ime_pwdata_i),
          int'(apb_ime_pstrb_i),
          int'(ime_apb_prdata_o),
          int'(ime_apb_pslverr_o)
      );
      hand_over_epoch();
    end
  endfunction

  // Give the model the epoch once a STATUS read shows the tree initialized and idle
  function automatic void hand_over_epoch();
    if (apb_ime_pwrite_i || ime_apb_pslverr_o || apb_ime_paddr_i != StatusAddr) return;
    if (!ime_apb_prdata_o[StatusTreeReady] || ime_apb_prdata_o[StatusTreeInitBusy]) return;
    if (!EpochProbe) return;
    cie_dpi_tree_epoch({<<8{tree_epoch}});
    epochs_given_q++;
  endfunction

  // Line trace

  // Print every handshake that touches one line, named with +TRACE_LINE=<line address in hex>,
  // for reading a failure cycle by cycle. W beats of the LLC port carry no ID, so a write is
  // shown with its strobes beat by beat in AW order.
  /* verilator lint_off PROCASSINIT */
  bit trace_on = 1'b0;
  line_addr_t trace_line = '0;
  /* verilator lint_on PROCASSINIT */
  axi_id_t trace_w_ids[$];
  bit trace_w_hits[$];
  int unsigned trace_llc_ids[int unsigned];
  bit trace_mem_ids[int unsigned];

  initial begin
    automatic longint unsigned value;
    if ($value$plusargs("TRACE_LINE=%h", value)) begin
      trace_on   = 1'b1;
      trace_line = line_addr_t'(value >> 6);
    end
  end

  function automatic bit trace_burst_hits(addr_t address, logic [7:0] len, logic [2:0] size,
                                          logic [1:0] burst);
    longint unsigned bytes = (longint'(len) + 1) << size;
    longint unsigned low = longint'(address);
    longint unsigned line_low = longint'(trace_line) << 6;
    if (burst == AXI_BURST_WRAP) low = low & ~(bytes - 1);
    return line_low < low + bytes && line_low + 64 > low;
  endfunction

  wire trace_aw_hit = trace_on && trace_burst_hits(
      llc_ime_awaddr_i, llc_ime_awlen_i, llc_ime_awsize_i, llc_ime_awburst_i
  );
  wire trace_ar_hit = trace_on && trace_burst_hits(
      llc_ime_araddr_i, llc_ime_arlen_i, llc_ime_arsize_i, llc_ime_arburst_i
  );

  function automatic longint unsigned trace_cycle();
    return cie_tb_pkg::now_cycle();
  endfunction

  always @(posedge clk_i) begin
    if (trace_on && rst_ni) begin
      if (llc_aw_fire) begin
        trace_w_ids.push_back(llc_ime_awid_i);
        trace_w_hits.push_back(trace_aw_hit);
        if (trace_aw_hit) begin
          trace_llc_ids[int'(llc_ime_awid_i)]++;
          $display("trace cycle %0d: LLC AW id=0x%02h addr=0x%010h len=%0d size=%0d burst=%0d",
                   trace_cycle(), llc_ime_awid_i, llc_ime_awaddr_i, llc_ime_awlen_i,
                   llc_ime_awsize_i, llc_ime_awburst_i);
        end
      end
      if (llc_ar_fire && trace_ar_hit) begin
        trace_llc_ids[int'(llc_ime_arid_i)]++;
        $display("trace cycle %0d: LLC AR id=0x%02h addr=0x%010h len=%0d size=%0d burst=%0d",
                 trace_cycle(), llc_ime_arid_i, llc_ime_araddr_i, llc_ime_arlen_i,
                 llc_ime_arsize_i, llc_ime_arburst_i);
      end
      if (llc_w_fire && trace_w_ids.size() > 0) begin
        if (trace_w_hits[0]) begin
          $display("trace cycle %0d: LLC W  id=0x%02h strb=%h last=%0d", trace_cycle(),
                   trace_w_ids[0], llc_ime_wstrb_i, llc_ime_wlast_i);
        end
        if (llc_ime_wlast_i) begin
          void'(trace_w_ids.pop_front());
          void'(trace_w_hits.pop_front());
        end
      end
      if (llc_b_fire && trace_llc_ids.exists(int'(ime_llc_bid_o))) begin
        $display("trace cycle %0d: LLC B  id=0x%02h resp=%0d", trace_cycle(), ime_llc_bid_o,
                 ime_llc_bresp_o);
      end
      if (llc_r_fire && ime_llc_rlast_o && trace_llc_ids.exists(int'(ime_llc_rid_o))) begin
        $display("trace cycle %0d: LLC R  id=0x%02h resp=%0d last", trace_cycle(), ime_llc_rid_o,
                 ime_llc_rresp_o);
      end
      if (mem_aw_fire && line_addr_t'(ime_mem_awaddr_o >> 6) == trace_line) begin
        trace_mem_ids[int'(ime_mem_awid_o)] = 1'b1;
        $display("trace cycle %0d: memory AW id=0x%02h", trace_cycle(), ime_mem_awid_o);
      end
      if (mem_ar_fire && line_addr_t'(ime_mem_araddr_o >> 6) == trace_line) begin
        trace_mem_ids[int'(ime_mem_arid_o)] = 1'b1;
        $display("trace cycle %0d: memory AR id=0x%02h", trace_cycle(), ime_mem_arid_o);
      end
      if (mem_b_fire && trace_mem_ids.exists(int'(mem_ime_bid_i))) begin
        $display("trace cycle %0d: memory B  id=0x%02h resp=%0d", trace_cycle(), mem_ime_bid_i,
                 mem_ime_bresp_i);
      end
      if (apb_fire && apb_ime_pwrite_i) begin
        $display("trace cycle %0d: APB write 0x%03h = 0x%08h", trace_cycle(), apb_ime_paddr_i,
                 apb_ime_pwdata_i);
      end
    end
  end

endmodule
