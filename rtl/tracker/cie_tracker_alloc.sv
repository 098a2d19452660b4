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
  trk_vec_t above_q;
  logic offer_valid_q;
  trk_idx_t offer_idx_q;
  trk_vec_t offer_vec_q;

  trk_vec_t busy_hold;
  trk_vec_t busy_take;
  trk_vec_t above_take;
  trk_vec_t free_hold;
  trk_vec_t free_take;
  trk_vec_t next_hold;
  trk_vec_t next_take;

  // every entry is free out of reset, so offer entry 0 in the first cycle
  assign trk_fe_alloc_ready_o = rst_ni && offer_valid_q;
  assign trk_fe_alloc_idx_o = offer_idx_q;
  assign reserve_o = fe_trk_alloc_valid_i && trk_fe_alloc_ready_o;

  // Prepare the next offer both without and with this cycle's reservation,
  // so the front end's request only selects between them at the flops.
  assign busy_hold = busy_q & ~entry_free_i;
  assign busy_take = busy_hold | offer_vec_q;
  assign above_take = ~(offer_vec_q | (offer_vec_q - trk_vec_t'(1)));
  assign free_hold = ~busy_hold;
  assign free_take = ~busy_take;

  // Entries are handed out in rotating index order, so that the round-robin
  // schedulers, which also rotate by index, serve lines roughly by age.
  assign next_hold = ((free_hold & above_q) != '0) ? first_one(
      free_hold & above_q
  ) : first_one(
      free_hold
  );
  assign next_take = ((free_take & above_take) != '0) ? first_one(
      free_take & above_take
  ) : first_one(
      free_take
  );

  // offer the next free entry
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      above_q <= '0;
      offer_valid_q <= 1'b1;
      offer_idx_q <= '0;
      offer_vec_q <= trk_vec_t'(1);
    end else if (reserve_o) begin
      busy_q <= busy_take;
      above_q <= above_take;
      offer_valid_q <= (free_take != '0);
      offer_idx_q <= encode(next_take);
      offer_vec_q <= next_take;
    end else begin
      busy_q <= busy_hold;
      offer_valid_q <= (free_hold != '0);
      offer_idx_q <= encode(next_hold);
      offer_vec_q <= next_hold;
    end
  end

endmodule
