// Tracker free list

module cie_tracker_alloc
  import cie_pkg::*;
  import cie_tracker_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    output logic     trk_fe_alloc_ready_o,
    output trk_idx_t trk_fe_alloc_idx_o,
    input  logic     fe_trk_alloc_valid_i,

    input  trk_vec_t entry_free_i,
    output logic     reserve_o
);

  trk_vec_t busy_q;
  trk_vec_t busy_d;
  trk_vec_t above_q;
  trk_vec_t above_d;
  trk_vec_t free_d;
  trk_vec_t free_above;
  logic offer_valid_q;
  trk_idx_t offer_idx_q;

  // every entry is free out of reset, so offer entry 0 in the first cycle
  assign trk_fe_alloc_ready_o = rst_ni && offer_valid_q;
  assign trk_fe_alloc_idx_o = offer_idx_q;
  assign reserve_o = fe_trk_alloc_valid_i && trk_fe_alloc_ready_o;

  // take the reserved entry, return freed ones
  always_comb begin
    busy_d  = busy_q & ~entry_free_i;
    above_d = above_q;
    if (reserve_o) begin
      busy_d  = busy_d | decode(offer_idx_q);
      above_d = ~(decode(offer_idx_q) | (decode(offer_idx_q) - trk_vec_t'(1)));
    end
  end

  // Entries are handed out in rotating index order, so that the round-robin
  // schedulers, which also rotate by index, serve lines roughly by age.
  assign free_d = ~busy_d;
  assign free_above = free_d & above_d;

  // offer the next free entry
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      above_q <= '0;
      offer_valid_q <= 1'b1;
      offer_idx_q <= '0;
    end else begin
      busy_q <= busy_d;
      above_q <= above_d;
      offer_valid_q <= (free_d != '0);
      offer_idx_q <= encode((free_above != '0) ? first_one(free_above) : first_one(free_d));
    end
  end

endmodule
