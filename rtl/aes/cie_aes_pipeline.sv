// AES-256 pipeline with data lanes and side lane

module cie_aes_pipeline
  import cie_aes_pkg::*;
#(
    parameter int unsigned LANES = cie_pkg::AES_LANES,
    parameter int unsigned TAG_W = 8,
    parameter int unsigned SIDE_TAG_W = 8,
    parameter int unsigned POST_LEAD = 1
) (
    input logic clk_i,
    input logic rst_ni,

    // data lane issue
    input logic                   trk_aes_valid_i,
    input logic                   trk_aes_decrypt_i,
    input aes_key_t               trk_aes_key_i,
    input aes_block_t [LANES-1:0] trk_aes_data_i,
    input aes_block_t [LANES-1:0] trk_aes_pre_xor_i,
    input logic       [TAG_W-1:0] trk_aes_tag_i,

    // data lane post-whitening read
    output logic                   aes_trk_post_valid_o,
    output logic       [TAG_W-1:0] aes_trk_post_tag_o,
    input  aes_block_t [LANES-1:0] trk_aes_post_xor_i,

    // data lane result
    output logic                   aes_trk_valid_o,
    output aes_block_t [LANES-1:0] aes_trk_data_o,
    output logic       [TAG_W-1:0] aes_trk_tag_o,

    // side lane issue
    input logic                        trk_aes_side_valid_i,
    input aes_key_t                    trk_aes_side_key_i,
    input aes_block_t                  trk_aes_side_data_i,
    input logic                        trk_aes_side_final_key_i,
    input logic       [SIDE_TAG_W-1:0] trk_aes_side_tag_i,

    // side lane result
    output logic                        aes_trk_side_valid_o,
    output aes_block_t                  aes_trk_side_data_o,
    output logic       [SIDE_TAG_W-1:0] aes_trk_side_tag_o,
    output logic                        aes_trk_side_final_key_valid_o,
    output aes_key_t                    aes_trk_side_final_key_o
);

  localparam int unsigned POST_INDEX = AES_STAGES - 1 - POST_LEAD;
  localparam int unsigned SIDE_META_W = SIDE_TAG_W + 1;

  // check the post-whitening lead
  if (POST_LEAD >= AES_STAGES) begin : gen_post_lead_check
    $error("POST_LEAD must be below AES_STAGES");
  end

  // register 0 is the issue register, register s the output of stage s
  logic                         data_valid_q     [AES_LATENCY];
  logic                         data_decrypt_q   [AES_LATENCY];
  aes_key_t                     data_window_q    [AES_LATENCY];
  aes_block_t [      LANES-1:0] data_state_q     [AES_LATENCY];
  logic       [      TAG_W-1:0] data_tag_q       [AES_LATENCY];
  aes_block_t [      LANES-1:0] data_whiten      [ AES_STAGES];

  logic                         side_valid_q     [AES_LATENCY];
  aes_key_t                     side_window_q    [AES_LATENCY];
  aes_block_t                   side_state_q     [AES_LATENCY];
  logic       [SIDE_META_W-1:0] side_meta_q      [AES_LATENCY];

  aes_block_t                   data_initial_key;
  aes_block_t [      LANES-1:0] data_whitened;
  aes_block_t [      LANES-1:0] data_state_d;
  aes_block_t                   side_state_d;

  // Pick the first round key from the op key. A decrypt op carries round
  // keys 13 and 14, so its first key is the low half.
  assign data_initial_key = trk_aes_decrypt_i ? trk_aes_key_i[AES_BLOCK_W-1:0]
                                              : trk_aes_key_i[AES_KEY_W-1-:AES_BLOCK_W];

  // Pre-whiten and add the first round key. Decryption state then moves into
  // the field-inverse domain, with the inverse affine map of the first round
  // already applied.
  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      data_whitened[lane] = trk_aes_data_i[lane] ^ trk_aes_pre_xor_i[lane] ^ data_initial_key;
      if (trk_aes_decrypt_i) begin
        data_state_d[lane] = affine_inverse_block(data_whitened[lane]) ^ DECRYPT_KEY_OFFSET;
      end else begin
        data_state_d[lane] = data_whitened[lane];
      end
    end
  end

  assign side_state_d = trk_aes_side_data_i ^ trk_aes_side_key_i[AES_KEY_W-1-:AES_BLOCK_W];

  // capture issue valid
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_valid_q[0]   <= 1'b0;
      data_decrypt_q[0] <= 1'b0;
      side_valid_q[0]   <= 1'b0;
    end else begin
      data_valid_q[0] <= trk_aes_valid_i;
      side_valid_q[0] <= trk_aes_side_valid_i;
      if (trk_aes_valid_i) begin
        data_decrypt_q[0] <= trk_aes_decrypt_i;
      end
    end
  end

  // capture issue data
  always_ff @(posedge clk_i) begin
    if (trk_aes_valid_i) begin
      data_window_q[0] <= trk_aes_key_i;
      data_state_q[0] <= data_state_d;
      data_tag_q[0] <= trk_aes_tag_i;
    end
    if (trk_aes_side_valid_i) begin
      side_window_q[0] <= trk_aes_side_key_i;
      side_state_q[0]  <= side_state_d;
      side_meta_q[0]   <= {trk_aes_side_final_key_i, trk_aes_side_tag_i};
    end
  end

  // chain round stages
  for (genvar stage = 1; stage <= AES_STAGES; stage++) begin : gen_stage
    assign data_whiten[stage-1] = (stage == AES_STAGES) ? trk_aes_post_xor_i : '0;

    cie_aes_stage #(
        .STAGE(stage),
        .LANES(LANES),
        .TAG_W(TAG_W),
        .DECRYPT_EN(1'b1)
    ) u_data_stage (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .valid_i(data_valid_q[stage-1]),
        .decrypt_i(data_decrypt_q[stage-1]),
        .window_i(data_window_q[stage-1]),
        .state_i(data_state_q[stage-1]),
        .whiten_i(data_whiten[stage-1]),
        .tag_i(data_tag_q[stage-1]),
        .valid_o(data_valid_q[stage]),
        .decrypt_o(data_decrypt_q[stage]),
        .window_o(data_window_q[stage]),
        .state_o(data_state_q[stage]),
        .tag_o(data_tag_q[stage])
    );

    cie_aes_stage #(
        .STAGE(stage),
        .LANES(1),
        .TAG_W(SIDE_META_W),
        .DECRYPT_EN(1'b0)
    ) u_side_stage (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .valid_i(side_valid_q[stage-1]),
        .decrypt_i(1'b0),
        .window_i(side_window_q[stage-1]),
        .state_i(side_state_q[stage-1]),
        .whiten_i('0),
        .tag_i(side_meta_q[stage-1]),
        .valid_o(side_valid_q[stage]),
        // the side lane only encrypts, so its direction bit is left open
        /* verilator lint_off PINCONNECTEMPTY */
        .decrypt_o(),
        /* verilator lint_on PINCONNECTEMPTY */
        .window_o(side_window_q[stage]),
        .state_o(side_state_q[stage]),
        .tag_o(side_meta_q[stage])
    );
  end

  // request post-whitening ahead of the last stage
  assign aes_trk_post_valid_o = data_valid_q[POST_INDEX];
  assign aes_trk_post_tag_o = data_tag_q[POST_INDEX];

  // drive data lane result
  assign aes_trk_valid_o = data_valid_q[AES_STAGES];
  assign aes_trk_data_o = data_state_q[AES_STAGES];
  assign aes_trk_tag_o = data_tag_q[AES_STAGES];

  // drive side lane result
  assign aes_trk_side_valid_o = side_valid_q[AES_STAGES];
  assign aes_trk_side_data_o = side_state_q[AES_STAGES];
  assign aes_trk_side_tag_o = side_meta_q[AES_STAGES][SIDE_TAG_W-1:0];
  assign aes_trk_side_final_key_valid_o = side_valid_q[AES_STAGES]
      && side_meta_q[AES_STAGES][SIDE_TAG_W];
  assign aes_trk_side_final_key_o = side_window_q[AES_STAGES];

endmodule
