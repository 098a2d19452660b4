// Round-robin arbiter over tracker entries

module cie_tracker_arbiter
  import cie_pkg::*;
  import cie_tracker_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  trk_vec_t req_i,
    input  logic     enable_i,
    output trk_vec_t grant_o,
    output logic     grant_valid_o
);

  trk_vec_t above_q;
  trk_vec_t masked;
  trk_vec_t pick;

  // prefer requests above the last grant
  assign masked = req_i & above_q;
  assign pick = (masked != '0) ? first_one(masked) : first_one(req_i);

  assign grant_valid_o = enable_i && (req_i != '0);
  assign grant_o = enable_i ? pick : '0;

  // move the priority past the winner
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      above_q <= '0;
    end else if (grant_valid_o) begin
      above_q <= above_one(pick);
    end
  end

endmodule
