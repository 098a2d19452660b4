// DOM-dep multiplier in GF(2^2) or GF((2^2)^2)

module cie_mdu_dom_mul
  import cie_mdu_pkg::*;
#(
    parameter  int unsigned WIDTH  = 4,
    localparam int unsigned RAND_W = WIDTH * (SHARES + SHARE_PAIRS)
) (
    input  logic                         clk_i,
    input  logic                         enable_i,
    input  logic [SHARES-1:0][WIDTH-1:0] x_i,
    input  logic [SHARES-1:0][WIDTH-1:0] y_i,
    input  logic [RAND_W-1:0]            rand_i,
    output logic [SHARES-1:0][WIDTH-1:0] product_o
);

  logic [SHARES-1:0][WIDTH-1:0] blind;
  logic [SHARE_PAIRS-1:0][WIDTH-1:0] reshare;
  logic [SHARES-1:0][WIDTH-1:0] blinded_d;
  logic [SHARES-1:0][SHARES-1:0][WIDTH-1:0] term_d;
  logic [SHARES-1:0][WIDTH-1:0] x_q;
  logic [SHARES-1:0][WIDTH-1:0] blinded_q;
  logic [SHARES-1:0][SHARES-1:0][WIDTH-1:0] term_q;
  logic [WIDTH-1:0] opened;

  assign blind   = rand_i[SHARES*WIDTH-1:0];
  assign reshare = rand_i[RAND_W-1:SHARES*WIDTH];

  function automatic logic [WIDTH-1:0] field_mul(logic [WIDTH-1:0] a, logic [WIDTH-1:0] b);
    if (WIDTH == 4) begin
      return WIDTH'(gf16_mul(4'(a), 4'(b)));
    end
    return WIDTH'(gf4_mul(2'(a), 2'(b)));
  endfunction

  // blind y and reshare the cross-domain products of x and the blind
  always_comb begin
    int unsigned pair;
    pair = 0;
    for (int unsigned i = 0; i < SHARES; i++) begin
      blinded_d[i] = y_i[i] ^ blind[i];
      term_d[i][i] = field_mul(x_i[i], blind[i]);
    end
    for (int unsigned i = 0; i < SHARES; i++) begin
      for (int unsigned j = i + 1; j < SHARES; j++) begin
        term_d[i][j] = field_mul(x_i[i], blind[j]) ^ reshare[pair];
        term_d[j][i] = field_mul(x_i[j], blind[i]) ^ reshare[pair];
        pair++;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      x_q <= x_i;
      blinded_q <= blinded_d;
      term_q <= term_d;
    end
  end

  // The blinded operand y + z is uniform and independent of y, so it is
  // opened, but only from registered shares to keep glitches within it.
  always_comb begin
    opened = '0;
    for (int unsigned i = 0; i < SHARES; i++) begin
      opened ^= blinded_q[i];
    end
  end

  // x_i * (y + z) cancels x_i * z against the domain's own terms
  always_comb begin
    for (int unsigned i = 0; i < SHARES; i++) begin
      product_o[i] = field_mul(x_q[i], opened);
      for (int unsigned j = 0; j < SHARES; j++) begin
        product_o[i] ^= term_q[i][j];
      end
    end
  end

endmodule
