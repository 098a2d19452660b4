// Register-file macro model, 128 words of 64 bits

module fakeregfile_128x64 (
    input logic rclk,
    input logic wclk,

    input logic        wen_in,
    input logic [ 6:0] waddr_in,
    input logic [63:0] wdata_in,
    input logic [63:0] wmask_in,

    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out
);

  logic [63:0] mem_q[128];

  // write the unmasked bits
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem_q[waddr_in] <= (wdata_in & wmask_in) | (mem_q[waddr_in] & ~wmask_in);
    end
  end

  // read, old data on a same-address write, held until the next read
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem_q[raddr_in];
    end
  end

endmodule
