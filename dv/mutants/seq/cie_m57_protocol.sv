// Key store protocol at the page-key cache

module cie_m57_protocol
  import cie_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input gen_t  [SLOTS-1:0] ks_pkc_gen_i,
    input logic              ks_zeroize_valid_i,
    input slot_t             ks_zeroize_slot_i,
    input logic              mde_tree_init_i
);

  gen_t [SLOTS-1:0] gen_last_q;
  logic             tree_init_last_q;

  // keep the last cycle's generations and tree initialization
  always_ff @(posedge clk_i) begin
    gen_last_q <= ks_pkc_gen_i;
    tree_init_last_q <= mde_tree_init_i;
  end

  // hold the key store to its generation protocol
  always_comb begin
    if (!rst_ni) begin
      assume (ks_pkc_gen_i == '0);
      assume (!ks_zeroize_valid_i);
      assume (!mde_tree_init_i);
    end else begin
      assume (!ks_zeroize_valid_i || ks_zeroize_slot_i < slot_t'(SLOTS));
      for (int unsigned s = 0; s < SLOTS; s++) begin
        assume (ks_pkc_gen_i[s] == gen_last_q[s] + gen_t'(ks_zeroize_valid_i
            && ks_zeroize_slot_i == slot_t'(s) || tree_init_last_q));
      end
    end
  end

endmodule

bind cie_pkc cie_m57_protocol u_m57_protocol (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .ks_pkc_gen_i      (ks_pkc_gen_i),
    .ks_zeroize_valid_i(ks_zeroize_valid_i),
    .ks_zeroize_slot_i (ks_zeroize_slot_i),
    .mde_tree_init_i   (mde_tree_init_i)
);
