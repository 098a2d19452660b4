// Region and key-ID lookup

module cie_region_lookup
  import cie_pkg::*;
(
  input  logic                   clk_i,
  input  logic                   rst_ni,

  // line requests from the front end
  input  logic                   fe_lkp_req_valid_i,
  input  line_req_t              fe_lkp_req_i,

  // settings from the register file
  input  region_t [REGIONS-1:0]  regs_lkp_region_i,
  input  lookup_cfg_t            regs_lkp_cfg_i,

  // attributed requests to the tracker, LOOKUP_STAGES cycles later
  output logic                   lkp_trk_req_valid_o,
  output trk_req_t               lkp_trk_req_o
);

endmodule
