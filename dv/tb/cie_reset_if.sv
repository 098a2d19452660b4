// Clock and reset for testbench models

interface cie_reset_if (
    input logic clk
);

  logic rst_n;

endinterface
