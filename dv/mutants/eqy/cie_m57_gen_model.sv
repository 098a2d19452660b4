// Generation moves seen by the page-key cache

module cie_m57_gen_model
  import cie_pkg::*;
#(
    parameter int unsigned SLOT_SPAN = 2 ** SLOT_W
) (
    input  logic [SLOT_SPAN-1:0] unused_i,
    input  logic [SLOT_SPAN-1:0] kill_xts_i,
    input  logic                 tree_init_i,
    output logic [SLOT_SPAN-1:0] moved_o
);

  // move a slot on its zeroize broadcast and every slot after a tree initialization
  always_comb begin
    for (int unsigned s = 0; s < SLOT_SPAN; s++) begin
      moved_o[s] = kill_xts_i[s] || (tree_init_i && s < SLOTS);
    end
  end

endmodule
