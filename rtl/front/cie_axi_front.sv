// AXI front end

module cie_axi_front
  import cie_pkg::*;
  import cie_axi_front_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // LLC write address
    input  logic          llc_ime_awvalid_i,
    output logic          ime_llc_awready_o,
    input  axi_id_t       llc_ime_awid_i,
    input  addr_t         llc_ime_awaddr_i,
    input  logic    [7:0] llc_ime_awlen_i,
    input  logic    [2:0] llc_ime_awsize_i,
    input  logic    [1:0] llc_ime_awburst_i,

    // LLC write data
    input  logic  llc_ime_wvalid_i,
    output logic  ime_llc_wready_o,
    input  data_t llc_ime_wdata_i,
    input  strb_t llc_ime_wstrb_i,
    input  logic  llc_ime_wlast_i,

    // LLC write response
    output logic          ime_llc_bvalid_o,
    input  logic          llc_ime_bready_i,
    output axi_id_t       ime_llc_bid_o,
    output logic    [1:0] ime_llc_bresp_o,

    // LLC read address
    input  logic          llc_ime_arvalid_i,
    output logic          ime_llc_arready_o,
    input  axi_id_t       llc_ime_arid_i,
    input  addr_t         llc_ime_araddr_i,
    input  logic    [7:0] llc_ime_arlen_i,
    input  logic    [2:0] llc_ime_arsize_i,
    input  logic    [1:0] llc_ime_arburst_i,

    // LLC read data
    output logic          ime_llc_rvalid_o,
    input  logic          llc_ime_rready_i,
    output axi_id_t       ime_llc_rid_o,
    output data_t         ime_llc_rdata_o,
    output logic    [1:0] ime_llc_rresp_o,
    output logic          ime_llc_rlast_o,

    // tracker entry reservation
    input  logic     trk_fe_alloc_ready_i,
    input  trk_idx_t trk_fe_alloc_idx_i,
    output logic     fe_trk_alloc_valid_o,

    // line requests into the region lookup
    output logic      fe_lkp_req_valid_o,
    output line_req_t fe_lkp_req_o,

    // write data into tracker entries
    output logic       fe_trk_wbeat_valid_o,
    output trk_wbeat_t fe_trk_wbeat_o,

    // read data and write completions from the tracker
    input  logic       trk_fe_rbeat_valid_i,
    input  trk_rbeat_t trk_fe_rbeat_i,
    output logic       fe_trk_rbeat_ready_o,
    output logic       fe_trk_rrun_done_o,
    input  logic       trk_fe_bline_valid_i,
    input  trk_bline_t trk_fe_bline_i,
    output logic       fe_trk_bline_ready_o
);

  write_run_t split_wdata_run;
  logic split_wdata_run_valid;
  logic wdata_split_run_ready;

  // Exclusive and cache attributes do not reach this unit, and WLAST is not needed because run
  // lengths come from AWLEN. The bound checker compares WLAST with AWLEN.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_wlast;
  assign unused_wlast = llc_ime_wlast_i;
  /* verilator lint_on UNUSEDSIGNAL */

  // address acceptance and line splitting
  cie_axi_front_split u_split (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .llc_ime_awvalid_i      (llc_ime_awvalid_i),
      .ime_llc_awready_o      (ime_llc_awready_o),
      .llc_ime_awid_i         (llc_ime_awid_i),
      .llc_ime_awaddr_i       (llc_ime_awaddr_i),
      .llc_ime_awlen_i        (llc_ime_awlen_i),
      .llc_ime_awsize_i       (llc_ime_awsize_i),
      .llc_ime_awburst_i      (llc_ime_awburst_i),
      .llc_ime_arvalid_i      (llc_ime_arvalid_i),
      .ime_llc_arready_o      (ime_llc_arready_o),
      .llc_ime_arid_i         (llc_ime_arid_i),
      .llc_ime_araddr_i       (llc_ime_araddr_i),
      .llc_ime_arlen_i        (llc_ime_arlen_i),
      .llc_ime_arsize_i       (llc_ime_arsize_i),
      .llc_ime_arburst_i      (llc_ime_arburst_i),
      .trk_fe_alloc_ready_i   (trk_fe_alloc_ready_i),
      .trk_fe_alloc_idx_i     (trk_fe_alloc_idx_i),
      .fe_trk_alloc_valid_o   (fe_trk_alloc_valid_o),
      .fe_lkp_req_valid_o     (fe_lkp_req_valid_o),
      .fe_lkp_req_o           (fe_lkp_req_o),
      .wdata_split_run_ready_i(wdata_split_run_ready),
      .split_wdata_run_valid_o(split_wdata_run_valid),
      .split_wdata_run_o      (split_wdata_run)
  );

  // write data
  cie_axi_front_wdata u_wdata (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .split_wdata_run_valid_i(split_wdata_run_valid),
      .wdata_split_run_ready_o(wdata_split_run_ready),
      .split_wdata_run_i      (split_wdata_run),
      .llc_ime_wvalid_i       (llc_ime_wvalid_i),
      .ime_llc_wready_o       (ime_llc_wready_o),
      .llc_ime_wdata_i        (llc_ime_wdata_i),
      .llc_ime_wstrb_i        (llc_ime_wstrb_i),
      .fe_trk_wbeat_valid_o   (fe_trk_wbeat_valid_o),
      .fe_trk_wbeat_o         (fe_trk_wbeat_o)
  );

  // read data
  cie_axi_front_rdata u_rdata (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .trk_fe_rbeat_valid_i(trk_fe_rbeat_valid_i),
      .trk_fe_rbeat_i      (trk_fe_rbeat_i),
      .fe_trk_rbeat_ready_o(fe_trk_rbeat_ready_o),
      .ime_llc_rvalid_o    (ime_llc_rvalid_o),
      .llc_ime_rready_i    (llc_ime_rready_i),
      .ime_llc_rid_o       (ime_llc_rid_o),
      .ime_llc_rdata_o     (ime_llc_rdata_o),
      .ime_llc_rresp_o     (ime_llc_rresp_o),
      .ime_llc_rlast_o     (ime_llc_rlast_o),
      .fe_trk_rrun_done_o  (fe_trk_rrun_done_o)
  );

  // write responses
  cie_axi_front_bresp u_bresp (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .trk_fe_bline_valid_i(trk_fe_bline_valid_i),
      .trk_fe_bline_i      (trk_fe_bline_i),
      .fe_trk_bline_ready_o(fe_trk_bline_ready_o),
      .ime_llc_bvalid_o    (ime_llc_bvalid_o),
      .llc_ime_bready_i    (llc_ime_bready_i),
      .ime_llc_bid_o       (ime_llc_bid_o),
      .ime_llc_bresp_o     (ime_llc_bresp_o)
  );

endmodule
