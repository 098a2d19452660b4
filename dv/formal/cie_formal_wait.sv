// Wait counter for fairness assumptions

module cie_formal_wait #(
    parameter int unsigned LIMIT = 4
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic waiting_i,
    input  logic served_i,
    output logic due_o
);

  localparam int unsigned COUNT_W = (LIMIT > 0) ? $clog2(LIMIT + 1) : 1;

  logic [COUNT_W-1:0] count_q;

  // count cycles spent waiting without service
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (!waiting_i || served_i) begin
      count_q <= '0;
    end else if (count_q != COUNT_W'(LIMIT)) begin
      count_q <= count_q + COUNT_W'(1);
    end
  end

  assign due_o = waiting_i && (count_q == COUNT_W'(LIMIT));

endmodule
