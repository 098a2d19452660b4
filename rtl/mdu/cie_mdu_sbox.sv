// Masked AES S-box in the tower field

module cie_mdu_sbox
  import cie_mdu_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    enable_i,
    input  byte_t [     SHARES-1:0] data_i,
    input  logic  [SBOX_RAND_W-1:0] rand_i,
    output byte_t [     SHARES-1:0] data_o
);

  localparam int unsigned RAND2_W = 2 * (SHARES + SHARE_PAIRS);
  localparam int unsigned RAND4_W = 4 * (SHARES + SHARE_PAIRS);

  // randomness slices, one per multiplier
  localparam int unsigned NORM_RAND_LO = 0;
  localparam int unsigned FOLD_RAND_LO = NORM_RAND_LO + RAND4_W;
  localparam int unsigned INV_HIGH_RAND_LO = FOLD_RAND_LO + RAND2_W;
  localparam int unsigned INV_LOW_RAND_LO = INV_HIGH_RAND_LO + RAND2_W;
  localparam int unsigned OUT_HIGH_RAND_LO = INV_LOW_RAND_LO + RAND2_W;
  localparam int unsigned OUT_LOW_RAND_LO = OUT_HIGH_RAND_LO + RAND4_W;

  typedef logic [SHARES-1:0][1:0] gf4_shares_t;
  typedef logic [SHARES-1:0][3:0] gf16_shares_t;

  byte_t [SHARES-1:0] tower;
  gf16_shares_t high_s1;
  gf16_shares_t low_s1;
  gf16_shares_t high_q1;
  gf16_shares_t low_q1;
  gf16_shares_t high_q2;
  gf16_shares_t low_q2;
  gf16_shares_t high_q3;
  gf16_shares_t sum_q3;
  gf16_shares_t cross_s2;
  gf16_shares_t norm_s2;
  gf16_shares_t norm_q2;
  gf4_shares_t norm_high_s2;
  gf4_shares_t norm_low_s2;
  gf4_shares_t norm_high_q2;
  gf4_shares_t norm_sum_q2;
  gf4_shares_t fold_s3;
  gf4_shares_t fold_inverse_s3;
  gf4_shares_t inverse_high_s4;
  gf4_shares_t inverse_low_s4;
  gf16_shares_t inverse_s4;
  gf16_shares_t out_high_s5;
  gf16_shares_t out_low_s5;

  // map into the tower field and split, share by share
  always_comb begin
    for (int unsigned i = 0; i < SHARES; i++) begin
      tower[i]   = apply_rows(TOWER_MAP, data_i[i]);
      high_s1[i] = tower[i][7:4];
      low_s1[i]  = tower[i][3:0];
    end
  end

  // stage 1: high times low
  cie_mdu_dom_mul #(
      .WIDTH(4)
  ) u_norm_mul (
      .clk_i    (clk_i),
      .enable_i (enable_i),
      .x_i      (high_s1),
      .y_i      (low_s1),
      .rand_i   (rand_i[NORM_RAND_LO+:RAND4_W]),
      .product_o(cross_s2)
  );

  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      high_q1 <= high_s1;
      low_q1  <= low_s1;
    end
  end

  // stage 2: norm in GF(2^4), then its halves multiplied
  always_comb begin
    for (int unsigned i = 0; i < SHARES; i++) begin
      norm_s2[i] = cross_s2[i] ^ gf16_mul(gf16_square(high_q1[i]), LAMBDA) ^ gf16_square(low_q1[i]);
      norm_high_s2[i] = norm_s2[i][3:2];
      norm_low_s2[i] = norm_s2[i][1:0];
    end
  end

  cie_mdu_dom_mul #(
      .WIDTH(2)
  ) u_fold_mul (
      .clk_i    (clk_i),
      .enable_i (enable_i),
      .x_i      (norm_high_s2),
      .y_i      (norm_low_s2),
      .rand_i   (rand_i[FOLD_RAND_LO+:RAND2_W]),
      .product_o(fold_s3)
  );

  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      high_q2 <= high_q1;
      low_q2  <= low_q1;
      norm_q2 <= norm_s2;
    end
  end

  // stage 3: invert in GF(2^2) by squaring, then the GF(2^4) inverse halves
  always_comb begin
    for (int unsigned i = 0; i < SHARES; i++) begin
      norm_high_q2[i] = norm_q2[i][3:2];
      norm_sum_q2[i] = norm_q2[i][3:2] ^ norm_q2[i][1:0];
      fold_inverse_s3[i] = gf4_square(
          fold_s3[i] ^ gf4_mul(gf4_square(norm_q2[i][3:2]), NU) ^ gf4_square(norm_q2[i][1:0]));
    end
  end

  cie_mdu_dom_mul #(
      .WIDTH(2)
  ) u_inverse_high_mul (
      .clk_i    (clk_i),
      .enable_i (enable_i),
      .x_i      (norm_high_q2),
      .y_i      (fold_inverse_s3),
      .rand_i   (rand_i[INV_HIGH_RAND_LO+:RAND2_W]),
      .product_o(inverse_high_s4)
  );

  cie_mdu_dom_mul #(
      .WIDTH(2)
  ) u_inverse_low_mul (
      .clk_i    (clk_i),
      .enable_i (enable_i),
      .x_i      (norm_sum_q2),
      .y_i      (fold_inverse_s3),
      .rand_i   (rand_i[INV_LOW_RAND_LO+:RAND2_W]),
      .product_o(inverse_low_s4)
  );

  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      high_q3 <= high_q2;
      for (int unsigned i = 0; i < SHARES; i++) begin
        sum_q3[i] <= high_q2[i] ^ low_q2[i];
      end
    end
  end

  // stage 4: the GF(2^8) inverse halves
  always_comb begin
    for (int unsigned i = 0; i < SHARES; i++) begin
      inverse_s4[i] = {inverse_high_s4[i], inverse_low_s4[i]};
    end
  end

  cie_mdu_dom_mul #(
      .WIDTH(4)
  ) u_out_high_mul (
      .clk_i    (clk_i),
      .enable_i (enable_i),
      .x_i      (high_q3),
      .y_i      (inverse_s4),
      .rand_i   (rand_i[OUT_HIGH_RAND_LO+:RAND4_W]),
      .product_o(out_high_s5)
  );

  cie_mdu_dom_mul #(
      .WIDTH(4)
  ) u_out_low_mul (
      .clk_i    (clk_i),
      .enable_i (enable_i),
      .x_i      (sum_q3),
      .y_i      (inverse_s4),
      .rand_i   (rand_i[OUT_LOW_RAND_LO+:RAND4_W]),
      .product_o(out_low_s5)
  );

  // map back with the affine step, constant on share 0 only
  always_comb begin
    for (int unsigned i = 0; i < SHARES; i++) begin
      data_o[i] = apply_rows(TOWER_UNMAP_AFFINE, {out_high_s5[i], out_low_s5[i]});
    end
    data_o[0] ^= AFFINE_CONSTANT;
  end

endmodule
