// AES pipeline stand-in

module cie_formal_aes
  import cie_pkg::*;
#(
    parameter int unsigned TAG_W = 8,
    parameter int unsigned SIDE_TAG_W = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // fixed results
    input block_t data_value_i,
    input block_t side_value_i,

    // data lane
    input  logic                   trk_aes_valid_i,
    input  logic   [    TAG_W-1:0] trk_aes_tag_i,
    output logic                   aes_trk_post_valid_o,
    output logic   [    TAG_W-1:0] aes_trk_post_tag_o,
    output logic                   aes_trk_valid_o,
    output block_t [AES_LANES-1:0] aes_trk_data_o,
    output logic   [    TAG_W-1:0] aes_trk_tag_o,

    // side lane
    input  logic                    side_valid_i,
    input  logic                    side_final_key_i,
    input  logic   [SIDE_TAG_W-1:0] side_tag_i,
    output logic                    side_valid_o,
    output block_t                  side_data_o,
    output logic   [SIDE_TAG_W-1:0] side_tag_o,
    output logic                    side_final_key_valid_o
);

  localparam int unsigned LATENCY = cie_aes_pkg::AES_LATENCY;

  logic [LATENCY-1:0] data_valid_q;
  logic [LATENCY-1:0][TAG_W-1:0] data_tag_q;
  logic [LATENCY-1:0] side_valid_q;
  logic [LATENCY-1:0] side_final_q;
  logic [LATENCY-1:0][SIDE_TAG_W-1:0] side_tag_q;

  // shift ops through a fixed latency
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_valid_q <= '0;
      side_valid_q <= '0;
      side_final_q <= '0;
    end else begin
      data_valid_q <= {data_valid_q[LATENCY-2:0], trk_aes_valid_i};
      side_valid_q <= {side_valid_q[LATENCY-2:0], side_valid_i};
      side_final_q <= {side_final_q[LATENCY-2:0], side_valid_i && side_final_key_i};
    end
  end

  always_ff @(posedge clk_i) begin
    data_tag_q <= {data_tag_q[LATENCY-2:0], trk_aes_tag_i};
    side_tag_q <= {side_tag_q[LATENCY-2:0], side_tag_i};
  end

  assign aes_trk_post_valid_o = data_valid_q[LATENCY-2];
  assign aes_trk_post_tag_o = data_tag_q[LATENCY-2];
  assign aes_trk_valid_o = data_valid_q[LATENCY-1];
  assign aes_trk_tag_o = data_tag_q[LATENCY-1];
  assign aes_trk_data_o = {AES_LANES{data_value_i}};

  assign side_valid_o = side_valid_q[LATENCY-1];
  assign side_tag_o = side_tag_q[LATENCY-1];
  assign side_data_o = side_value_i;
  assign side_final_key_valid_o = side_final_q[LATENCY-1];

endmodule
