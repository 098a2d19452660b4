// GHASH multiplier with data and side ports

module cie_ghash
  import cie_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // line tags, never refused
    input logic       trk_ghash_valid_i,
    input ghash_req_t trk_ghash_req_i,

    // metadata tags and H powers, in cycles without a line op
    input  logic       side_ghash_valid_i,
    output logic       ghash_side_ready_o,
    input  ghash_req_t side_ghash_req_i,

    // result of either port
    output logic          ghash_client_valid_o,
    output ghash_result_t ghash_client_result_o
);

  localparam int unsigned BLOCK_W = 128;
  localparam int unsigned PRODUCT_W = 2 * BLOCK_W - 1;
  localparam int unsigned ROWS = GHASH_MULTS * BLOCK_W;
  localparam int unsigned HIGH_W = PRODUCT_W - BLOCK_W;
  localparam int unsigned FOLD_W = HIGH_W + 7;

  typedef logic [BLOCK_W-1:0] poly_t;
  typedef logic [PRODUCT_W-1:0] product_t;

  // check the stated latency against the two register stages
  if (GHASH_LATENCY != 2) begin : gen_latency_check
    $error("GHASH_LATENCY must be 2");
  end

  // Reverse the bit order into a polynomial with x^i in bit i. GCM puts the
  // x^0 coefficient in the first bit of byte 0, which a pipeline block holds
  // in bit 127.
  function automatic poly_t reflect(poly_t value);
    poly_t reflected;
    for (int unsigned degree = 0; degree < BLOCK_W; degree++) begin
      reflected[degree] = value[BLOCK_W-1-degree];
    end
    return reflected;
  endfunction

  logic grant_running_q;
  logic side_grant;
  logic issue_valid;
  ghash_req_t issue_req;
  product_t product_d;

  logic product_valid_q;
  logic product_side_q;
  logic [GHASH_TAG_W-1:0] product_tag_q;
  product_t product_q;

  logic [HIGH_W-1:0] product_high;
  logic [FOLD_W-1:0] first_fold;
  logic [FOLD_W-BLOCK_W-1:0] spill;
  poly_t second_fold;
  block_t hash_d;

  logic hash_valid_q;
  logic hash_side_q;
  logic [GHASH_TAG_W-1:0] hash_tag_q;
  block_t hash_q;

  // grant nothing to the side port until the cycle after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_running_q <= 1'b0;
    end else begin
      grant_running_q <= 1'b1;
    end
  end

  assign ghash_side_ready_o = grant_running_q && !trk_ghash_valid_i;
  assign side_grant = side_ghash_valid_i && ghash_side_ready_o;

  // issue mux, the data port wins
  assign issue_valid = trk_ghash_valid_i || side_grant;
  assign issue_req = trk_ghash_valid_i ? trk_ghash_req_i : side_ghash_req_i;

  // Sum every partial product in one balanced XOR tree, halving the row
  // count per level. The addend has degree below 128, so it joins the sum
  // unreduced.
  always_comb begin
    product_t rows[ROWS];
    poly_t block_poly;
    poly_t power_poly;

    for (int unsigned mult = 0; mult < GHASH_MULTS; mult++) begin
      block_poly = reflect(issue_req.pair[mult].block);
      power_poly = reflect(issue_req.pair[mult].power);
      for (int unsigned degree = 0; degree < BLOCK_W; degree++) begin
        rows[mult*BLOCK_W+degree] = {PRODUCT_W{power_poly[degree]}}
            & (PRODUCT_W'(block_poly) << degree);
      end
    end

    for (int unsigned width = ROWS >> 1; width > 0; width = width >> 1) begin
      for (int unsigned node = 0; node < width; node++) begin
        rows[node] = rows[2*node] ^ rows[2*node+1];
      end
    end

    product_d = rows[0] ^ PRODUCT_W'(reflect(issue_req.addend));
  end

  // stage 1 valid and port
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_valid_q <= 1'b0;
      product_side_q  <= 1'b0;
    end else begin
      product_valid_q <= issue_valid;
      if (issue_valid) begin
        product_side_q <= !trk_ghash_valid_i;
      end
    end
  end

  // stage 1 unreduced sum
  always_ff @(posedge clk_i) begin
    if (issue_valid) begin
      product_tag_q <= issue_req.tag;
      product_q <= product_d;
    end
  end

  // Fold degrees 128 and up with x^128 = x^7 + x^2 + x + 1. The first fold
  // reaches degree 133, so its top six bits are folded once more.
  assign product_high = product_q[PRODUCT_W-1:BLOCK_W];

  always_comb begin
    first_fold = (FOLD_W'(product_high) ^ (FOLD_W'(product_high) << 1))
        ^ ((FOLD_W'(product_high) << 2) ^ (FOLD_W'(product_high) << 7));
    spill = first_fold[FOLD_W-1:BLOCK_W];
    second_fold = (BLOCK_W'(spill) ^ (BLOCK_W'(spill) << 1))
        ^ ((BLOCK_W'(spill) << 2) ^ (BLOCK_W'(spill) << 7));
    hash_d = reflect((product_q[BLOCK_W-1:0] ^ first_fold[BLOCK_W-1:0]) ^ second_fold);
  end

  // stage 2 valid and port
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hash_valid_q <= 1'b0;
      hash_side_q  <= 1'b0;
    end else begin
      hash_valid_q <= product_valid_q;
      if (product_valid_q) begin
        hash_side_q <= product_side_q;
      end
    end
  end

  // stage 2 reduced hash
  always_ff @(posedge clk_i) begin
    if (product_valid_q) begin
      hash_tag_q <= product_tag_q;
      hash_q <= hash_d;
    end
  end

  // drive the result
  assign ghash_client_valid_o  = hash_valid_q;
  assign ghash_client_result_o = '{side: hash_side_q, hash: hash_q, tag: hash_tag_q};

endmodule
