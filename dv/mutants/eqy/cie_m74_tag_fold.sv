// Keystream bit of a returned re-encryption tag

module cie_m74_tag_fold
  import cie_pkg::*;
  import cie_tracker_pkg::*;
(
    input  logic [AES_TAG_W-1:0] returned_i,
    output logic [AES_TAG_W-1:0] folded_o
);

  lane_tag_t tag;

  // set ks wherever reenc is set
  always_comb begin
    tag = lane_tag_t'(returned_i[$bits(lane_tag_t)-1:0]);
    tag.ks = tag.ks || tag.reenc;
    folded_o = returned_i;
    folded_o[$bits(lane_tag_t)-1:0] = tag;
  end

endmodule
