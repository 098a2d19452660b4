// Memory port

module cie_mem_port
  import cie_pkg::*;
(
  input  logic                   clk_i,
  input  logic                   rst_ni,

  // requests from the tracker
  input  logic                   trk_mem_req_valid_i,
  input  mem_req_t               trk_mem_req_i,
  output logic                   mem_trk_req_ready_o,
  input  logic                   trk_mem_wbeat_valid_i,
  input  mem_wbeat_t             trk_mem_wbeat_i,
  output logic                   mem_trk_wbeat_ready_o,
  output logic                   mem_trk_rbeat_valid_o,
  output mem_rbeat_t             mem_trk_rbeat_o,
  output logic                   mem_trk_bresp_valid_o,
  output mem_bresp_t             mem_trk_bresp_o,

  // memory write address
  output logic                   ime_mem_awvalid_o,
  input  logic                   mem_ime_awready_i,
  output mem_id_t                ime_mem_awid_o,
  output addr_t                  ime_mem_awaddr_o,
  output logic [7:0]             ime_mem_awlen_o,
  output logic [2:0]             ime_mem_awsize_o,
  output logic [1:0]             ime_mem_awburst_o,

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

  // memory read data
  input  logic                   mem_ime_rvalid_i,
  output logic                   ime_mem_rready_o,
  input  mem_id_t                mem_ime_rid_i,
  input  data_t                  mem_ime_rdata_i,
  input  logic [1:0]             mem_ime_rresp_i,
  input  logic                   mem_ime_rlast_i
);

endmodule
