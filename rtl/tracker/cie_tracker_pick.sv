// Registered round-robin pick over tracker entries

module cie_tracker_pick
  import cie_pkg::*;
  import cie_tracker_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // requests from entry flops, and the consumer taking the held grant
    input trk_vec_t req_i,
    input logic     take_i,

    // grant held in flops, valid while its entry still requests
    output logic     valid_o,
    output trk_vec_t grant_o,
    output trk_idx_t grant_idx_o
);

  logic valid_q;
  trk_vec_t grant_q;
  trk_idx_t grant_idx_q;
  trk_vec_t above_q;
  trk_vec_t open;
  trk_vec_t masked;
  trk_vec_t pick;
  logic load;

  // Drop a held grant whose entry no longer requests. The entry of a grant
  // taken now still requests in this cycle, so it is kept out of the pick.
  assign valid_o = valid_q && ((req_i & grant_q) != '0);
  assign open = valid_q ? (req_i & ~grant_q) : req_i;
  assign load = !valid_o || take_i;

  // prefer requests above the last grant
  assign masked = open & above_q;
  assign pick = (masked != '0) ? first_one(masked) : first_one(open);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      above_q <= '0;
    end else if (load) begin
      valid_q <= (open != '0);
      if (open != '0) begin
        above_q <= above_one(pick);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      grant_q <= pick;
      grant_idx_q <= encode(pick);
    end
  end

  assign grant_o = grant_q;
  assign grant_idx_o = grant_idx_q;

endmodule
