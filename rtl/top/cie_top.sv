// Caen-IME top level

module cie_top
  import cie_pkg::*;
(
  input  logic                   clk_i,
  input  logic                   rst_ni,

  // LLC write address
  input  logic                   llc_ime_awvalid_i,
  output logic                   ime_llc_awready_o,
  input  axi_id_t                llc_ime_awid_i,
  input  addr_t                  llc_ime_awaddr_i,
  input  logic [7:0]             llc_ime_awlen_i,
  input  logic [2:0]             llc_ime_awsize_i,
  input  logic [1:0]             llc_ime_awburst_i,
  input  logic                   llc_ime_awlock_i,
  input  logic [3:0]             llc_ime_awcache_i,
  input  logic [2:0]             llc_ime_awprot_i,

  // LLC write data
  input  logic                   llc_ime_wvalid_i,
  output logic                   ime_llc_wready_o,
  input  data_t                  llc_ime_wdata_i,
  input  strb_t                  llc_ime_wstrb_i,
  input  logic                   llc_ime_wlast_i,

  // LLC write response
  output logic                   ime_llc_bvalid_o,
  input  logic                   llc_ime_bready_i,
  output axi_id_t                ime_llc_bid_o,
  output logic [1:0]             ime_llc_bresp_o,

  // LLC read address
  input  logic                   llc_ime_arvalid_i,
  output logic                   ime_llc_arready_o,
  input  axi_id_t                llc_ime_arid_i,
  input  addr_t                  llc_ime_araddr_i,
  input  logic [7:0]             llc_ime_arlen_i,
  input  logic [2:0]             llc_ime_arsize_i,
  input  logic [1:0]             llc_ime_arburst_i,
  input  logic                   llc_ime_arlock_i,
  input  logic [3:0]             llc_ime_arcache_i,
  input  logic [2:0]             llc_ime_arprot_i,

  // LLC read data
  output logic                   ime_llc_rvalid_o,
  input  logic                   llc_ime_rready_i,
  output axi_id_t                ime_llc_rid_o,
  output data_t                  ime_llc_rdata_o,
  output logic [1:0]             ime_llc_rresp_o,
  output logic                   ime_llc_rlast_o,

  // memory write address
  output logic                   ime_mem_awvalid_o,
  input  logic                   mem_ime_awready_i,
  output mem_id_t                ime_mem_awid_o,
  output addr_t                  ime_mem_awaddr_o,
  output logic [7:0]             ime_mem_awlen_o,
  output logic [2:0]             ime_mem_awsize_o,
  output logic [1:0]             ime_mem_awburst_o,
  output logic                   ime_mem_awlock_o,
  output logic [3:0]             ime_mem_awcache_o,
  output logic [2:0]             ime_mem_awprot_o,

  // memory write data
  output logic                   ime_mem_wvalid_o,
  input  logic                   mem_ime_wready_i,
  output data_t                  ime_mem_wdata_o,
  output strb_t                  ime_mem_wstrb_o,
  output logic                   ime_mem_wlast_o,

  // memory write response
  input  logic                   mem_ime_bvalid_i,
  output logic                   ime_mem_bready_o,
  input  mem_id_t                mem_ime_bid_i,
  input  logic [1:0]             mem_ime_bresp_i,

  // memory read address
  output logic                   ime_mem_arvalid_o,
  input  logic                   mem_ime_arready_i,
  output mem_id_t                ime_mem_arid_o,
  output addr_t                  ime_mem_araddr_o,
  output logic [7:0]             ime_mem_arlen_o,
  output logic [2:0]             ime_mem_arsize_o,
  output logic [1:0]             ime_mem_arburst_o,
  output logic                   ime_mem_arlock_o,
  output logic [3:0]             ime_mem_arcache_o,
  output logic [2:0]             ime_mem_arprot_o,

  // memory read data
  input  logic                   mem_ime_rvalid_i,
  output logic                   ime_mem_rready_o,
  input  mem_id_t                mem_ime_rid_i,
  input  data_t                  mem_ime_rdata_i,
  input  logic [1:0]             mem_ime_rresp_i,
  input  logic                   mem_ime_rlast_i,

  // APB4 control port
  input  logic                   apb_ime_psel_i,
  input  logic                   apb_ime_penable_i,
  input  logic                   apb_ime_pwrite_i,
  input  logic [APB_ADDR_W-1:0]  apb_ime_paddr_i,
  input  logic [APB_DATA_W-1:0]  apb_ime_pwdata_i,
  input  logic [3:0]             apb_ime_pstrb_i,
  input  logic [2:0]             apb_ime_pprot_i,
  output logic                   ime_apb_pready_o,
  output logic [APB_DATA_W-1:0]  ime_apb_prdata_o,
  output logic                   ime_apb_pslverr_o,

  // interrupt and raw entropy
  output logic                   ime_irq_o,
  input  logic                   trng_ime_bit_i
);

  logic rst_n;

  logic trk_fe_alloc_ready;
  trk_idx_t trk_fe_alloc_idx;
  logic fe_trk_alloc_valid;
  logic fe_lkp_req_valid;
  line_req_t fe_lkp_req;
  logic fe_trk_wbeat_valid;
  trk_wbeat_t fe_trk_wbeat;
  logic trk_fe_rbeat_valid;
  trk_rbeat_t trk_fe_rbeat;
  logic fe_trk_rbeat_ready;
  logic trk_fe_bline_valid;
  trk_bline_t trk_fe_bline;
  logic fe_trk_bline_ready;

  region_t [REGIONS-1:0] regs_lkp_region;
  lookup_cfg_t regs_lkp_cfg;
  logic lkp_trk_req_valid;
  trk_req_t lkp_trk_req;

  logic trk_mem_req_valid;
  mem_req_t trk_mem_req;
  logic mem_trk_req_ready;
  logic trk_mem_wbeat_valid;
  mem_wbeat_t trk_mem_wbeat;
  logic mem_trk_wbeat_ready;
  logic mem_trk_rbeat_valid;
  mem_rbeat_t mem_trk_rbeat;
  logic mem_trk_bresp_valid;
  mem_bresp_t mem_trk_bresp;

  // synchronize reset release
  cie_reset_sync u_reset_sync (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .rst_sync_no(rst_n)
  );

  // AXI front end
  cie_axi_front u_axi_front (
    .clk_i               (clk_i),
    .rst_ni              (rst_n),
    .llc_ime_awvalid_i   (llc_ime_awvalid_i),
    .ime_llc_awready_o   (ime_llc_awready_o),
    .llc_ime_awid_i      (llc_ime_awid_i),
    .llc_ime_awaddr_i    (llc_ime_awaddr_i),
    .llc_ime_awlen_i     (llc_ime_awlen_i),
    .llc_ime_awsize_i    (llc_ime_awsize_i),
    .llc_ime_awburst_i   (llc_ime_awburst_i),
    .llc_ime_wvalid_i    (llc_ime_wvalid_i),
    .ime_llc_wready_o    (ime_llc_wready_o),
    .llc_ime_wdata_i     (llc_ime_wdata_i),
    .llc_ime_wstrb_i     (llc_ime_wstrb_i),
    .llc_ime_wlast_i     (llc_ime_wlast_i),
    .ime_llc_bvalid_o    (ime_llc_bvalid_o),
    .llc_ime_bready_i    (llc_ime_bready_i),
    .ime_llc_bid_o       (ime_llc_bid_o),
    .ime_llc_bresp_o     (ime_llc_bresp_o),
    .llc_ime_arvalid_i   (llc_ime_arvalid_i),
    .ime_llc_arready_o   (ime_llc_arready_o),
    .llc_ime_arid_i      (llc_ime_arid_i),
    .llc_ime_araddr_i    (llc_ime_araddr_i),
    .llc_ime_arlen_i     (llc_ime_arlen_i),
    .llc_ime_arsize_i    (llc_ime_arsize_i),
    .llc_ime_arburst_i   (llc_ime_arburst_i),
    .ime_llc_rvalid_o    (ime_llc_rvalid_o),
    .llc_ime_rready_i    (llc_ime_rready_i),
    .ime_llc_rid_o       (ime_llc_rid_o),
    .ime_llc_rdata_o     (ime_llc_rdata_o),
    .ime_llc_rresp_o     (ime_llc_rresp_o),
    .ime_llc_rlast_o     (ime_llc_rlast_o),
    .trk_fe_alloc_ready_i(trk_fe_alloc_ready),
    .trk_fe_alloc_idx_i  (trk_fe_alloc_idx),
    .fe_trk_alloc_valid_o(fe_trk_alloc_valid),
    .fe_lkp_req_valid_o  (fe_lkp_req_valid),
    .fe_lkp_req_o        (fe_lkp_req),
    .fe_trk_wbeat_valid_o(fe_trk_wbeat_valid),
    .fe_trk_wbeat_o      (fe_trk_wbeat),
    .trk_fe_rbeat_valid_i(trk_fe_rbeat_valid),
    .trk_fe_rbeat_i      (trk_fe_rbeat),
    .fe_trk_rbeat_ready_o(fe_trk_rbeat_ready),
    .trk_fe_bline_valid_i(trk_fe_bline_valid),
    .trk_fe_bline_i      (trk_fe_bline),
    .fe_trk_bline_ready_o(fe_trk_bline_ready)
  );

  // region lookup
  cie_region_lookup u_region_lookup (
    .clk_i              (clk_i),
    .rst_ni             (rst_n),
    .fe_lkp_req_valid_i (fe_lkp_req_valid),
    .fe_lkp_req_i       (fe_lkp_req),
    .regs_lkp_region_i  (regs_lkp_region),
    .regs_lkp_cfg_i     (regs_lkp_cfg),
    .lkp_trk_req_valid_o(lkp_trk_req_valid),
    .lkp_trk_req_o      (lkp_trk_req)
  );

  // APB register file
  cie_regfile u_regfile (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .apb_ime_psel_i    (apb_ime_psel_i),
    .apb_ime_penable_i (apb_ime_penable_i),
    .apb_ime_pwrite_i  (apb_ime_pwrite_i),
    .apb_ime_paddr_i   (apb_ime_paddr_i),
    .apb_ime_pwdata_i  (apb_ime_pwdata_i),
    .apb_ime_pstrb_i   (apb_ime_pstrb_i),
    .apb_ime_pprot_i   (apb_ime_pprot_i),
    .ime_apb_pready_o  (ime_apb_pready_o),
    .ime_apb_prdata_o  (ime_apb_prdata_o),
    .ime_apb_pslverr_o (ime_apb_pslverr_o),
    .regs_lkp_region_o (regs_lkp_region),
    .regs_lkp_cfg_o    (regs_lkp_cfg),
    .ime_irq_o         (ime_irq_o)
  );

  // transaction tracker
  cie_tracker u_tracker (
    .clk_i                (clk_i),
    .rst_ni               (rst_n),
    .trk_fe_alloc_ready_o (trk_fe_alloc_ready),
    .trk_fe_alloc_idx_o   (trk_fe_alloc_idx),
    .fe_trk_alloc_valid_i (fe_trk_alloc_valid),
    .lkp_trk_req_valid_i  (lkp_trk_req_valid),
    .lkp_trk_req_i        (lkp_trk_req),
    .fe_trk_wbeat_valid_i (fe_trk_wbeat_valid),
    .fe_trk_wbeat_i       (fe_trk_wbeat),
    .trk_fe_rbeat_valid_o (trk_fe_rbeat_valid),
    .trk_fe_rbeat_o       (trk_fe_rbeat),
    .fe_trk_rbeat_ready_i (fe_trk_rbeat_ready),
    .trk_fe_bline_valid_o (trk_fe_bline_valid),
    .trk_fe_bline_o       (trk_fe_bline),
    .fe_trk_bline_ready_i (fe_trk_bline_ready),
    .trk_mem_req_valid_o  (trk_mem_req_valid),
    .trk_mem_req_o        (trk_mem_req),
    .mem_trk_req_ready_i  (mem_trk_req_ready),
    .trk_mem_wbeat_valid_o(trk_mem_wbeat_valid),
    .trk_mem_wbeat_o      (trk_mem_wbeat),
    .mem_trk_wbeat_ready_i(mem_trk_wbeat_ready),
    .mem_trk_rbeat_valid_i(mem_trk_rbeat_valid),
    .mem_trk_rbeat_i      (mem_trk_rbeat),
    .mem_trk_bresp_valid_i(mem_trk_bresp_valid),
    .mem_trk_bresp_i      (mem_trk_bresp)
  );

  // memory port
  cie_mem_port u_mem_port (
    .clk_i                (clk_i),
    .rst_ni               (rst_n),
    .trk_mem_req_valid_i  (trk_mem_req_valid),
    .trk_mem_req_i        (trk_mem_req),
    .mem_trk_req_ready_o  (mem_trk_req_ready),
    .trk_mem_wbeat_valid_i(trk_mem_wbeat_valid),
    .trk_mem_wbeat_i      (trk_mem_wbeat),
    .mem_trk_wbeat_ready_o(mem_trk_wbeat_ready),
    .mem_trk_rbeat_valid_o(mem_trk_rbeat_valid),
    .mem_trk_rbeat_o      (mem_trk_rbeat),
    .mem_trk_bresp_valid_o(mem_trk_bresp_valid),
    .mem_trk_bresp_o      (mem_trk_bresp),
    .ime_mem_awvalid_o    (ime_mem_awvalid_o),
    .mem_ime_awready_i    (mem_ime_awready_i),
    .ime_mem_awid_o       (ime_mem_awid_o),
    .ime_mem_awaddr_o     (ime_mem_awaddr_o),
    .ime_mem_awlen_o      (ime_mem_awlen_o),
    .ime_mem_awsize_o     (ime_mem_awsize_o),
    .ime_mem_awburst_o    (ime_mem_awburst_o),
    .ime_mem_wvalid_o     (ime_mem_wvalid_o),
    .mem_ime_wready_i     (mem_ime_wready_i),
    .ime_mem_wdata_o      (ime_mem_wdata_o),
    .ime_mem_wstrb_o      (ime_mem_wstrb_o),
    .ime_mem_wlast_o      (ime_mem_wlast_o),
    .mem_ime_bvalid_i     (mem_ime_bvalid_i),
    .ime_mem_bready_o     (ime_mem_bready_o),
    .mem_ime_bid_i        (mem_ime_bid_i),
    .mem_ime_bresp_i      (mem_ime_bresp_i),
    .ime_mem_arvalid_o    (ime_mem_arvalid_o),
    .mem_ime_arready_i    (mem_ime_arready_i),
    .ime_mem_arid_o       (ime_mem_arid_o),
    .ime_mem_araddr_o     (ime_mem_araddr_o),
    .ime_mem_arlen_o      (ime_mem_arlen_o),
    .ime_mem_arsize_o     (ime_mem_arsize_o),
    .ime_mem_arburst_o    (ime_mem_arburst_o),
    .mem_ime_rvalid_i     (mem_ime_rvalid_i),
    .ime_mem_rready_o     (ime_mem_rready_o),
    .mem_ime_rid_i        (mem_ime_rid_i),
    .mem_ime_rdata_i      (mem_ime_rdata_i),
    .mem_ime_rresp_i      (mem_ime_rresp_i),
    .mem_ime_rlast_i      (mem_ime_rlast_i)
  );

  // memory attributes, fixed: normal non-exclusive, data, secure
  assign ime_mem_awlock_o = 1'b0;
  assign ime_mem_awcache_o = 4'b0011;
  assign ime_mem_awprot_o = 3'b000;
  assign ime_mem_arlock_o = 1'b0;
  assign ime_mem_arcache_o = 4'b0011;
  assign ime_mem_arprot_o = 3'b000;

endmodule
