// Caen-IME top-level testbench

`timescale 1ns / 1ps

module cie_tb;

  import cie_pkg::*;
  import cie_tb_pkg::*;

  logic                         clk_i;
  logic                         rst_ni;
  logic                         trng_ime_bit_i;
  int unsigned                  error_count_o;
  int unsigned                  resp_count_o;
  int unsigned                  rbeat_count_o;
  int unsigned                  mem_wbeat_count_o;

  // LLC port
  logic                         llc_ime_awvalid_i;
  logic                         ime_llc_awready_o;
  axi_id_t                      llc_ime_awid_i;
  addr_t                        llc_ime_awaddr_i;
  logic        [           7:0] llc_ime_awlen_i;
  logic        [           2:0] llc_ime_awsize_i;
  logic        [           1:0] llc_ime_awburst_i;
  logic                         llc_ime_awlock_i;
  logic        [           3:0] llc_ime_awcache_i;
  logic        [           2:0] llc_ime_awprot_i;
  logic                         llc_ime_wvalid_i;
  logic                         ime_llc_wready_o;
  data_t                        llc_ime_wdata_i;
  strb_t                        llc_ime_wstrb_i;
  logic                         llc_ime_wlast_i;
  logic                         ime_llc_bvalid_o;
  logic                         llc_ime_bready_i;
  axi_id_t                      ime_llc_bid_o;
  logic        [           1:0] ime_llc_bresp_o;
  logic                         llc_ime_arvalid_i;
  logic                         ime_llc_arready_o;
  axi_id_t                      llc_ime_arid_i;
  addr_t                        llc_ime_araddr_i;
  logic        [           7:0] llc_ime_arlen_i;
  logic        [           2:0] llc_ime_arsize_i;
  logic        [           1:0] llc_ime_arburst_i;
  logic                         llc_ime_arlock_i;
  logic        [           3:0] llc_ime_arcache_i;
  logic        [           2:0] llc_ime_arprot_i;
  logic                         ime_llc_rvalid_o;
  logic                         llc_ime_rready_i;
  axi_id_t                      ime_llc_rid_o;
  data_t                        ime_llc_rdata_o;
  logic        [           1:0] ime_llc_rresp_o;
  logic                         ime_llc_rlast_o;

  // memory port
  logic                         ime_mem_awvalid_o;
  logic                         mem_ime_awready_i;
  mem_id_t                      ime_mem_awid_o;
  addr_t                        ime_mem_awaddr_o;
  logic        [           7:0] ime_mem_awlen_o;
  logic        [           2:0] ime_mem_awsize_o;
  logic        [           1:0] ime_mem_awburst_o;
  logic                         ime_mem_awlock_o;
  logic        [           3:0] ime_mem_awcache_o;
  logic        [           2:0] ime_mem_awprot_o;
  logic                         ime_mem_wvalid_o;
  logic                         mem_ime_wready_i;
  data_t                        ime_mem_wdata_o;
  strb_t                        ime_mem_wstrb_o;
  logic                         ime_mem_wlast_o;
  logic                         mem_ime_bvalid_i;
  logic                         ime_mem_bready_o;
  mem_id_t                      mem_ime_bid_i;
  logic        [           1:0] mem_ime_bresp_i;
  logic                         ime_mem_arvalid_o;
  logic                         mem_ime_arready_i;
  mem_id_t                      ime_mem_arid_o;
  addr_t                        ime_mem_araddr_o;
  logic        [           7:0] ime_mem_arlen_o;
  logic        [           2:0] ime_mem_arsize_o;
  logic        [           1:0] ime_mem_arburst_o;
  logic                         ime_mem_arlock_o;
  logic        [           3:0] ime_mem_arcache_o;
  logic        [           2:0] ime_mem_arprot_o;
  logic                         mem_ime_rvalid_i;
  logic                         ime_mem_rready_o;
  mem_id_t                      mem_ime_rid_i;
  data_t                        mem_ime_rdata_i;
  logic        [           1:0] mem_ime_rresp_i;
  logic                         mem_ime_rlast_i;

  // APB port
  logic                         apb_ime_psel_i;
  logic                         apb_ime_penable_i;
  logic                         apb_ime_pwrite_i;
  logic        [APB_ADDR_W-1:0] apb_ime_paddr_i;
  logic        [APB_DATA_W-1:0] apb_ime_pwdata_i;
  logic        [           3:0] apb_ime_pstrb_i;
  logic        [           2:0] apb_ime_pprot_i;
  logic                         ime_apb_pready_o;
  logic        [APB_DATA_W-1:0] ime_apb_prdata_o;
  logic                         ime_apb_pslverr_o;

  // interrupt
  logic                         ime_irq_o;

  cie_reset_if sys (.clk(clk_i));
  cie_axi_if #(
      .ID_W(AXI_ID_W)
  ) llc_bus (
      .clk  (clk_i),
      .rst_n(rst_ni)
  );
  cie_axi_if #(
      .ID_W(MEM_ID_W)
  ) mem_bus (
      .clk  (clk_i),
      .rst_n(rst_ni)
  );
  cie_apb_if apb_bus (
      .clk  (clk_i),
      .rst_n(rst_ni)
  );

  assign rst_ni = sys.rst_n;

  // LLC port
  assign llc_ime_awvalid_i = llc_bus.awvalid;
  assign llc_bus.awready = ime_llc_awready_o;
  assign llc_ime_awid_i = llc_bus.awid;
  assign llc_ime_awaddr_i = llc_bus.awaddr;
  assign llc_ime_awlen_i = llc_bus.awlen;
  assign llc_ime_awsize_i = llc_bus.awsize;
  assign llc_ime_awburst_i = llc_bus.awburst;
  assign llc_ime_awlock_i = llc_bus.awlock;
  assign llc_ime_awcache_i = llc_bus.awcache;
  assign llc_ime_awprot_i = llc_bus.awprot;
  assign llc_ime_wvalid_i = llc_bus.wvalid;
  assign llc_bus.wready = ime_llc_wready_o;
  assign llc_ime_wdata_i = llc_bus.wdata;
  assign llc_ime_wstrb_i = llc_bus.wstrb;
  assign llc_ime_wlast_i = llc_bus.wlast;
  assign llc_bus.bvalid = ime_llc_bvalid_o;
  assign llc_ime_bready_i = llc_bus.bready;
  assign llc_bus.bid = ime_llc_bid_o;
  assign llc_bus.bresp = ime_llc_bresp_o;
  assign llc_ime_arvalid_i = llc_bus.arvalid;
  assign llc_bus.arready = ime_llc_arready_o;
  assign llc_ime_arid_i = llc_bus.arid;
  assign llc_ime_araddr_i = llc_bus.araddr;
  assign llc_ime_arlen_i = llc_bus.arlen;
  assign llc_ime_arsize_i = llc_bus.arsize;
  assign llc_ime_arburst_i = llc_bus.arburst;
  assign llc_ime_arlock_i = llc_bus.arlock;
  assign llc_ime_arcache_i = llc_bus.arcache;
  assign llc_ime_arprot_i = llc_bus.arprot;
  assign llc_bus.rvalid = ime_llc_rvalid_o;
  assign llc_ime_rready_i = llc_bus.rready;
  assign llc_bus.rid = ime_llc_rid_o;
  assign llc_bus.rdata = ime_llc_rdata_o;
  assign llc_bus.rresp = ime_llc_rresp_o;
  assign llc_bus.rlast = ime_llc_rlast_o;

  // memory port
  assign mem_bus.awvalid = ime_mem_awvalid_o;
  assign mem_ime_awready_i = mem_bus.awready;
  assign mem_bus.awid = ime_mem_awid_o;
  assign mem_bus.awaddr = ime_mem_awaddr_o;
  assign mem_bus.awlen = ime_mem_awlen_o;
  assign mem_bus.awsize = ime_mem_awsize_o;
  assign mem_bus.awburst = ime_mem_awburst_o;
  assign mem_bus.awlock = ime_mem_awlock_o;
  assign mem_bus.awcache = ime_mem_awcache_o;
  assign mem_bus.awprot = ime_mem_awprot_o;
  assign mem_bus.wvalid = ime_mem_wvalid_o;
  assign mem_ime_wready_i = mem_bus.wready;
  assign mem_bus.wdata = ime_mem_wdata_o;
  assign mem_bus.wstrb = ime_mem_wstrb_o;
  assign mem_bus.wlast = ime_mem_wlast_o;
  assign mem_ime_bvalid_i = mem_bus.bvalid;
  assign mem_bus.bready = ime_mem_bready_o;
  assign mem_ime_bid_i = mem_bus.bid;
  assign mem_ime_bresp_i = mem_bus.bresp;
  assign mem_bus.arvalid = ime_mem_arvalid_o;
  assign mem_ime_arready_i = mem_bus.arready;
  assign mem_bus.arid = ime_mem_arid_o;
  assign mem_bus.araddr = ime_mem_araddr_o;
  assign mem_bus.arlen = ime_mem_arlen_o;
  assign mem_bus.arsize = ime_mem_arsize_o;
  assign mem_bus.arburst = ime_mem_arburst_o;
  assign mem_bus.arlock = ime_mem_arlock_o;
  assign mem_bus.arcache = ime_mem_arcache_o;
  assign mem_bus.arprot = ime_mem_arprot_o;
  assign mem_ime_rvalid_i = mem_bus.rvalid;
  assign mem_bus.rready = ime_mem_rready_o;
  assign mem_ime_rid_i = mem_bus.rid;
  assign mem_ime_rdata_i = mem_bus.rdata;
  assign mem_ime_rresp_i = mem_bus.rresp;
  assign mem_ime_rlast_i = mem_bus.rlast;

  // APB port
  assign apb_ime_psel_i = apb_bus.psel;
  assign apb_ime_penable_i = apb_bus.penable;
  assign apb_ime_pwrite_i = apb_bus.pwrite;
  assign apb_ime_paddr_i = apb_bus.paddr;
  assign apb_ime_pwdata_i = apb_bus.pwdata;
  assign apb_ime_pstrb_i = apb_bus.pstrb;
  assign apb_ime_pprot_i = apb_bus.pprot;
  assign apb_bus.pready = ime_apb_pready_o;
  assign apb_bus.prdata = ime_apb_prdata_o;
  assign apb_bus.pslverr = ime_apb_pslverr_o;

  cie_top u_dut (.*);

  cie_scoreboard u_scoreboard (.*);

  // 450 MHz clock
  initial clk_i = 1'b0;
  always #(CLOCK_PERIOD_NS / 2.0) clk_i = ~clk_i;

  // Raw entropy bit, a fresh fair coin every cycle
  always @(posedge clk_i) begin
    trng_ime_bit_i <= cie_entropy::stuck ? cie_entropy::stuck_value : 1'($urandom());
  end

  // Scoreboard totals for the tests
  always @(posedge clk_i) begin
    cie_scoreboard_totals::responses = resp_count_o;
    cie_scoreboard_totals::rbeats = rbeat_count_o;
    cie_scoreboard_totals::mem_wbeats = mem_wbeat_count_o;
  end

  // Interrupt level for the tests
  always @(posedge clk_i) begin
    cie_irq_line::level = ime_irq_o;
  end

  // Derivation unit activity for the measurements
  always @(posedge clk_i) begin
    if (u_dut.u_mdu.mdu_busy_o) cie_mdu_activity::busy_cycles++;
    if (u_dut.u_mdu.ks_mdu_req_valid_i && u_dut.u_mdu.mdu_ks_req_ready_o) begin
      cie_mdu_activity::jobs++;
    end
    if (u_dut.u_mdu.mdu_pkc_key_valid_o) cie_mdu_activity::session_keys++;
    if ((ime_llc_rvalid_o && llc_ime_rready_i && ime_llc_rlast_o)
        || (ime_llc_bvalid_o && llc_ime_bready_i)) begin
      cie_mdu_activity::busy_at_response = cie_mdu_activity::busy_cycles;
      cie_mdu_activity::jobs_at_response = cie_mdu_activity::jobs;
      cie_mdu_activity::keys_at_response = cie_mdu_activity::session_keys;
    end
  end

  // Nothing handshakes while the engine is in reset
  logic [10:0] reset_handshakes;
  assign reset_handshakes = {
    ime_llc_awready_o,
    ime_llc_wready_o,
    ime_llc_arready_o,
    ime_llc_bvalid_o,
    ime_llc_rvalid_o,
    ime_mem_awvalid_o,
    ime_mem_wvalid_o,
    ime_mem_arvalid_o,
    ime_mem_rready_o,
    ime_mem_bready_o,
    ime_apb_pready_o
  };

  // Skip the first edge of the run. A random initial value can leave an internal reset
  // net low already, so its flops see no falling edge and clear only at this edge,
  // while silicon flops are held by the reset level.
  always @(posedge clk_i) begin
    if (!rst_ni && now_cycle() > 0) begin
      cie_report::check(!ime_irq_o, "interrupt high in reset");
      cie_report::check(reset_handshakes == '0, $sformatf(
                        "ready or valid high in reset: %b (LLC awready wready arready bvalid rvalid, memory awvalid wvalid arvalid rready bready, pready)",
                        reset_handshakes
                        ));
    end
  end

  // Run the test named on the command line
  initial begin
    cie_env env;
    cie_tests tests;
    string test_name;
    string seed_name;
    int unsigned seed;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "bypass_smoke";
    if (!$value$plusargs("SEED_NAME=%s", seed_name)) seed_name = "default";
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
    env = new(sys, llc_bus, mem_bus, apb_bus);
    env.test_name = test_name;
    env.seed_name = seed_name;
    env.start();
    tests = new(env);
    fork
      tests.run(test_name);
    join_none
    while (!env.done) @(posedge clk_i);
    u_scoreboard.final_check();
    @(posedge clk_i);
    cie_report::info($sformatf("scoreboard saw %0d responses", resp_count_o));
    env.report(error_count_o);
    $finish;
  end

endmodule
