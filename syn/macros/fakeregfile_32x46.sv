// Register-file macro model, 32 words of 46 bits

module fakeregfile_32x46 (
    input logic rclk,
    input logic wclk,

    input logic        wen_in,
    input logic [ 4:0] waddr_in,
    input logic [45:0] wdata_in,
    input logic [45:0] wmask_in,

    input  logic        ren_in,
    input  logic [ 4:0] raddr_in,
    output logic [45:0] rdata_out
);

  logic [45:0] mem_q[32];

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
