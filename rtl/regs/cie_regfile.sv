// APB register file

module cie_regfile
  import cie_pkg::*;
(
  input  logic                   clk_i,
  input  logic                   rst_ni,

  // APB4 slave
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

  // lookup settings
  output region_t [REGIONS-1:0]  regs_lkp_region_o,
  output lookup_cfg_t            regs_lkp_cfg_o,

  // interrupt
  output logic                   ime_irq_o
);

endmodule
