// AES round on a shared inverse table

module cie_aes_round
  import cie_aes_pkg::*;
#(
    parameter bit DECRYPT_EN = 1'b1,
    parameter bit LAST = 1'b0
) (
    input  logic       decrypt_i,
    input  aes_block_t state_i,
    input  aes_block_t round_key_i,
    output aes_block_t state_o
);

  localparam aes_column_matrix_t ENCRYPT_MATRIX = column_matrix(
      LAST ? COLUMN_ENCRYPT_LAST : COLUMN_ENCRYPT_MIDDLE
  );
  localparam aes_column_matrix_t DECRYPT_MATRIX = column_matrix(COLUMN_DECRYPT_MIDDLE);

  aes_block_t inverted;
  aes_block_t shifted;
  aes_block_t inv_shifted;
  aes_block_t encrypt_mixed;
  aes_block_t decrypt_mixed;

  // invert each byte
  always_comb begin
    for (int unsigned i = 0; i < 16; i++) begin
      inverted[AES_BLOCK_W-1-8*i-:8] = field_inverse(block_byte(state_i, i));
    end
  end

  // shift rows both ways
  always_comb begin
    for (int unsigned i = 0; i < 16; i++) begin
      shifted[AES_BLOCK_W-1-8*i-:8] = block_byte(inverted, shift_rows_source(i));
      inv_shifted[AES_BLOCK_W-1-8*i-:8] = block_byte(inverted, inv_shift_rows_source(i));
    end
  end

  // Mix columns through the flattened linear layer. The last decryption
  // round has none, and its state leaves the field-inverse domain here.
  assign encrypt_mixed = apply_block_matrix(ENCRYPT_MATRIX, shifted);
  assign decrypt_mixed = LAST ? inv_shifted : apply_block_matrix(DECRYPT_MATRIX, inv_shifted);

  // add the round key
  assign state_o = ((DECRYPT_EN && decrypt_i) ? decrypt_mixed : encrypt_mixed) ^ round_key_i;

endmodule
