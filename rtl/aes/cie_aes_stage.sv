// AES pipeline stage of two rounds

module cie_aes_stage
  import cie_aes_pkg::*;
#(
    parameter int unsigned STAGE = 1,
    parameter int unsigned LANES = 1,
    parameter int unsigned TAG_W = 1,
    parameter bit DECRYPT_EN = 1'b1,
    localparam bit LAST = (STAGE == AES_STAGES)
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   valid_i,
    input  logic                   decrypt_i,
    input  aes_key_t               window_i,
    input  aes_block_t [LANES-1:0] state_i,
    input  aes_block_t [LANES-1:0] whiten_i,
    input  logic       [TAG_W-1:0] tag_i,
    output logic                   valid_o,
    output logic                   decrypt_o,
    output aes_key_t               window_o,
    output aes_block_t [LANES-1:0] state_o,
    output logic       [TAG_W-1:0] tag_o
);

  aes_block_t first_key;
  aes_block_t second_key;
  aes_key_t window_d;
  aes_block_t [LANES-1:0] middle;
  aes_block_t [LANES-1:0] state_d;

  // expand round keys
  cie_aes_key_step #(
      .STAGE(STAGE),
      .DECRYPT_EN(DECRYPT_EN)
  ) u_key_step (
      .decrypt_i(decrypt_i),
      .window_i(window_i),
      .first_key_o(first_key),
      .second_key_o(second_key),
      .window_o(window_d)
  );

  // Fold the whitening operand into the second round key so that the output
  // XOR adds no level behind the last round.
  for (genvar lane = 0; lane < LANES; lane++) begin : gen_lane
    cie_aes_round #(
        .DECRYPT_EN(DECRYPT_EN),
        .LAST(1'b0)
    ) u_first_round (
        .decrypt_i(decrypt_i),
        .state_i(state_i[lane]),
        .round_key_i(first_key),
        .state_o(middle[lane])
    );

    cie_aes_round #(
        .DECRYPT_EN(DECRYPT_EN),
        .LAST(LAST)
    ) u_second_round (
        .decrypt_i(decrypt_i),
        .state_i(middle[lane]),
        .round_key_i(second_key ^ whiten_i[lane]),
        .state_o(state_d[lane])
    );
  end

  // capture stage valid
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o   <= 1'b0;
      decrypt_o <= 1'b0;
    end else begin
      valid_o <= valid_i;
      if (valid_i) begin
        decrypt_o <= decrypt_i;
      end
    end
  end

  // capture stage data
  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      window_o <= window_d;
      state_o <= state_d;
      tag_o <= tag_i;
    end
  end

endmodule
