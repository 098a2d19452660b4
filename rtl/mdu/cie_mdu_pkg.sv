// Masked derivation unit types and field arithmetic

package cie_mdu_pkg;

  localparam int unsigned SHARES = cie_pkg::SHARES;
  localparam int unsigned SHARE_PAIRS = SHARES * (SHARES - 1) / 2;
  localparam int unsigned MAX_BLOCKS = 4;
  localparam int unsigned BLOCK_IDX_W = 2;
  localparam int unsigned BLOCK_BYTES = 16;
  localparam int unsigned BYTE_IDX_W = 4;
  localparam int unsigned WORD_BYTES = 4;
  localparam int unsigned ROUNDS = 14;
  localparam int unsigned ROUND_W = 4;

  // register stages of the masked S-box
  localparam int unsigned SBOX_LATENCY = 4;

  // Each DOM-dep multiplier of width n takes n bits per share to blind its
  // dependent operand and n bits per share pair to reshare the cross terms.
  localparam int unsigned SBOX_FIELD_BITS = 18;
  localparam int unsigned SBOX_RAND_W = SBOX_FIELD_BITS * (SHARES + SHARE_PAIRS);

  // key share refresh, one slice of every share per cycle
  localparam int unsigned KEY_W = 256;
  localparam int unsigned REFRESH_SLICE_W = 64;
  localparam int unsigned REFRESH_STEPS = KEY_W / REFRESH_SLICE_W;
  localparam int unsigned REFRESH_RAND_W = REFRESH_SLICE_W * (SHARES - 1);

  typedef logic [7:0] byte_t;
  typedef logic [31:0] word_t;
  typedef logic [127:0] block_t;
  typedef logic [KEY_W-1:0] key_t;
  typedef logic [BLOCK_IDX_W-1:0] block_idx_t;
  typedef logic [BYTE_IDX_W-1:0] byte_idx_t;
  typedef logic [ROUND_W-1:0] round_t;

  // Rows of the change from the AES field to GF(((2^2)^2)^2) and of the way
  // back merged with the S-box affine map, output bit 7 first. The tower uses
  // w^2 = w + 1, y^2 = y + NU and z^2 = z + LAMBDA.
  localparam logic [7:0][7:0] TOWER_MAP = {8'ha0, 8'hde, 8'h0c, 8'h70, 8'h68, 8'h9c, 8'h34, 8'h03};
  localparam logic [7:0][7:0] TOWER_UNMAP_AFFINE = {
    8'h2c, 8'h30, 8'h74, 8'hbf, 8'h9b, 8'ha9, 8'h35, 8'h5b
  };
  localparam byte_t AFFINE_CONSTANT = 8'h63;
  localparam logic [1:0] NU = 2'd2;
  localparam logic [3:0] LAMBDA = 4'd8;

  function automatic byte_t apply_rows(logic [7:0][7:0] rows, byte_t value);
    byte_t result;
    for (int unsigned i = 0; i < 8; i++) begin
      result[i] = ^(rows[i] & value);
    end
    return result;
  endfunction

  // GF(2^2)
  function automatic logic [1:0] gf4_mul(logic [1:0] a, logic [1:0] b);
    logic high;
    high = a[1] & b[1];
    return {high ^ (a[1] & b[0]) ^ (a[0] & b[1]), high ^ (a[0] & b[0])};
  endfunction

  function automatic logic [1:0] gf4_square(logic [1:0] a);
    return {a[1], a[1] ^ a[0]};
  endfunction

  // GF((2^2)^2)
  function automatic logic [3:0] gf16_mul(logic [3:0] a, logic [3:0] b);
    logic [1:0] high;
    high = gf4_mul(a[3:2], b[3:2]);
    return {
      high ^ gf4_mul(a[3:2], b[1:0]) ^ gf4_mul(a[1:0], b[3:2]),
      gf4_mul(high, NU) ^ gf4_mul(a[1:0], b[1:0])
    };
  endfunction

  function automatic logic [3:0] gf16_square(logic [3:0] a);
    logic [1:0] high;
    high = gf4_square(a[3:2]);
    return {high, gf4_mul(high, NU) ^ gf4_square(a[1:0])};
  endfunction

  // MixColumns of one column, row 0 in the top byte
  function automatic byte_t xtime(byte_t value);
    return {value[6:0], 1'b0} ^ (value[7] ? 8'h1b : 8'h00);
  endfunction

  function automatic word_t mix_column(word_t column);
    byte_t a[4];
    word_t result;
    for (int unsigned row = 0; row < 4; row++) begin
      a[row] = column[31-8*row-:8];
    end
    for (int unsigned row = 0; row < 4; row++) begin
      result[31-8*row-:8] = xtime(a[row] ^ a[(row+1)%4]) ^ a[(row+1)%4] ^ a[(row+2)%4] ^
          a[(row+3)%4];
    end
    return result;
  endfunction

  // byte j of a block sits in row j % 4 and column j / 4
  function automatic block_t shift_rows(block_t state);
    block_t result;
    for (int unsigned column = 0; column < 4; column++) begin
      for (int unsigned row = 0; row < 4; row++) begin
        result[127-8*(4*column+row)-:8] = state[127-8*(4*((column+row)%4)+row)-:8];
      end
    end
    return result;
  endfunction

  function automatic block_t mix_columns(block_t state);
    block_t result;
    for (int unsigned column = 0; column < 4; column++) begin
      result[127-32*column-:32] = mix_column(state[127-32*column-:32]);
    end
    return result;
  endfunction

  function automatic byte_t round_constant(round_t key_round);
    byte_t value;
    value = 8'h01;
    for (int unsigned i = 2; i <= ROUNDS; i += 2) begin
      if (32'(key_round) > i) begin
        value = xtime(value);
      end
    end
    return value;
  endfunction

endpackage
