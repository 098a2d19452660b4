// One-port SRAM macro model, 256 words of 128 bits

module fakeram_256x128 (
    input logic clk,

    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [127:0] wd_in,
    output logic [127:0] rd_out
);

  logic [127:0] mem_q[256];

  // one access per cycle, read data held until the next read
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem_q[addr_in] <= wd_in;
      end else begin
        rd_out <= mem_q[addr_in];
      end
    end
  end

endmodule
