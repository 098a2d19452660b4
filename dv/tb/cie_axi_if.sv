// AXI4 bus for testbench models

interface cie_axi_if
  import cie_pkg::*;
#(
    parameter int unsigned ID_W = 8
) (
    input logic clk,
    input logic rst_n
);

  logic             awvalid;
  logic             awready;
  logic  [ID_W-1:0] awid;
  addr_t            awaddr;
  logic  [     7:0] awlen;
  logic  [     2:0] awsize;
  logic  [     1:0] awburst;
  logic             awlock;
  logic  [     3:0] awcache;
  logic  [     2:0] awprot;

  logic             wvalid;
  logic             wready;
  data_t            wdata;
  strb_t            wstrb;
  logic             wlast;

  logic             bvalid;
  logic             bready;
  logic  [ID_W-1:0] bid;
  logic  [     1:0] bresp;

  logic             arvalid;
  logic             arready;
  logic  [ID_W-1:0] arid;
  addr_t            araddr;
  logic  [     7:0] arlen;
  logic  [     2:0] arsize;
  logic  [     1:0] arburst;
  logic             arlock;
  logic  [     3:0] arcache;
  logic  [     2:0] arprot;

  logic             rvalid;
  logic             rready;
  logic  [ID_W-1:0] rid;
  data_t            rdata;
  logic  [     1:0] rresp;
  logic             rlast;

endinterface
