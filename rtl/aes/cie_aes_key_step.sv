// AES-256 key path of one stage

module cie_aes_key_step
  import cie_aes_pkg::*;
#(
    parameter int unsigned STAGE = 1,
    parameter bit DECRYPT_EN = 1'b1,
    localparam bit LAST = (STAGE == AES_STAGES)
) (
    input  logic       decrypt_i,
    input  aes_key_t   window_i,
    output aes_block_t first_key_o,
    output aes_block_t second_key_o,
    output aes_key_t   window_o
);

  localparam aes_column_matrix_t DECRYPT_MATRIX = column_matrix(COLUMN_DECRYPT_MIDDLE);

  logic decrypt;
  aes_word_t window[8];
  aes_word_t first_select;
  aes_word_t second_select;
  aes_word_t first_sub;
  aes_word_t second_sub;
  aes_word_t forward_upper[4];
  aes_word_t forward_lower[4];
  aes_word_t inverse[8];
  aes_block_t forward_high;
  aes_block_t inverse_high;
  aes_block_t inverse_low;

  assign decrypt = DECRYPT_EN && decrypt_i;

  // split the window into words
  always_comb begin
    for (int unsigned i = 0; i < 8; i++) begin
      window[i] = key_word(window_i, i);
    end
  end

  // Both directions share two SubWord steps. Encryption chains them through
  // word 3 of the new window, decryption runs them side by side.
  assign first_select = decrypt ? rot_word(window[3]) : rot_word(window[7]);
  assign first_sub = sub_word(first_select);
  assign second_select = decrypt ? (window[7] ^ window[6]) : forward_upper[3];
  assign second_sub = sub_word(second_select);

  // Encryption enters stage s with round keys 2s-2 and 2s-1 and leaves with
  // 2s and 2s+1.
  always_comb begin
    forward_upper[0] = window[0] ^ first_sub ^ round_constant(STAGE);
    for (int unsigned i = 1; i < 4; i++) begin
      forward_upper[i] = window[i] ^ forward_upper[i-1];
    end
  end

  always_comb begin
    forward_lower[0] = window[4] ^ second_sub;
    for (int unsigned i = 1; i < 4; i++) begin
      forward_lower[i] = window[i+4] ^ forward_lower[i-1];
    end
  end

  // Decryption enters stage s with round keys 15-2s and 16-2s and leaves with
  // 13-2s and 14-2s.
  always_comb begin
    inverse[4] = window[4] ^ first_sub ^ round_constant(AES_STAGES + 1 - STAGE);
    for (int unsigned i = 5; i < 8; i++) begin
      inverse[i] = window[i] ^ window[i-1];
    end
    inverse[0] = window[0] ^ second_sub;
    for (int unsigned i = 1; i < 4; i++) begin
      inverse[i] = window[i] ^ window[i-1];
    end
  end

  // gather new round keys
  assign forward_high = {forward_upper[0], forward_upper[1], forward_upper[2], forward_upper[3]};
  assign inverse_high = {inverse[0], inverse[1], inverse[2], inverse[3]};
  assign inverse_low  = {inverse[4], inverse[5], inverse[6], inverse[7]};

  // Middle decryption keys take the same linear layer as the rounds. The
  // last stage of encryption passes on round keys 13 and 14, which the side
  // lane can return as a decryption key.
  always_comb begin
    if (decrypt) begin
      first_key_o = apply_block_matrix(DECRYPT_MATRIX, window_i[AES_KEY_W-1-:AES_BLOCK_W]) ^
          DECRYPT_KEY_OFFSET;
      second_key_o = LAST ? inverse_low :
          apply_block_matrix(DECRYPT_MATRIX, inverse_low) ^ DECRYPT_KEY_OFFSET;
      window_o = {inverse_high, inverse_low};
    end else begin
      first_key_o  = window_i[AES_BLOCK_W-1:0] ^ ENCRYPT_KEY_OFFSET;
      second_key_o = forward_high ^ ENCRYPT_KEY_OFFSET;
      if (LAST) begin
        window_o = {window_i[AES_BLOCK_W-1:0], forward_high};
      end else begin
        window_o = {
          forward_high, forward_lower[0], forward_lower[1], forward_lower[2], forward_lower[3]
        };
      end
    end
  end

endmodule
