// Transaction tracker

module cie_tracker
  import cie_pkg::*;
(
  input  logic                   clk_i,
  input  logic                   rst_ni,

  // entry reservation for the front end
  output logic                   trk_fe_alloc_ready_o,
  output trk_idx_t               trk_fe_alloc_idx_o,
  input  logic                   fe_trk_alloc_valid_i,

  // attributed line requests
  input  logic                   lkp_trk_req_valid_i,
  input  trk_req_t               lkp_trk_req_i,

  // write data from the front end
  input  logic                   fe_trk_wbeat_valid_i,
  input  trk_wbeat_t             fe_trk_wbeat_i,

  // read data and write completions to the front end
  output logic                   trk_fe_rbeat_valid_o,
  output trk_rbeat_t             trk_fe_rbeat_o,
  input  logic                   fe_trk_rbeat_ready_i,
  output logic                   trk_fe_bline_valid_o,
  output trk_bline_t             trk_fe_bline_o,
  input  logic                   fe_trk_bline_ready_i,

  // memory port
  output logic                   trk_mem_req_valid_o,
  output mem_req_t               trk_mem_req_o,
  input  logic                   mem_trk_req_ready_i,
  output logic                   trk_mem_wbeat_valid_o,
  output mem_wbeat_t             trk_mem_wbeat_o,
  input  logic                   mem_trk_wbeat_ready_i,
  input  logic                   mem_trk_rbeat_valid_i,
  input  mem_rbeat_t             mem_trk_rbeat_i,
  input  logic                   mem_trk_bresp_valid_i,
  input  mem_bresp_t             mem_trk_bresp_i
);

endmodule
