// Bit synchronizer

module cie_sync #(
    parameter int unsigned STAGES = 2,
    parameter logic RESET_VALUE = 1'b0
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic async_i,
    output logic sync_o
);

  logic [STAGES-1:0] stage_q;

  // shift the input through the flop chain
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= {STAGES{RESET_VALUE}};
    end else begin
      stage_q <= {stage_q[STAGES-2:0], async_i};
    end
  end

  assign sync_o = stage_q[STAGES-1];

endmodule
