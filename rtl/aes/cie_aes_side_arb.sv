// AES side lane arbiter

module cie_aes_side_arb
  import cie_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // tracker tweaks, always granted
    input  logic                         trk_side_valid_i,
    input  key256_t                      trk_side_key_i,
    input  block_t                       trk_side_data_i,
    input  logic    [AES_SIDE_TAG_W-1:0] trk_side_tag_i,
    output logic                         side_trk_valid_o,
    output block_t                       side_trk_data_o,
    output logic    [AES_SIDE_TAG_W-1:0] side_trk_tag_o,

    // page-key cache ops in free cycles: key expansions and single blocks
    input  logic                         pkc_aes_side_valid_i,
    output logic                         aes_pkc_side_ready_o,
    input  key256_t                      pkc_aes_side_key_i,
    input  block_t                       pkc_aes_side_data_i,
    input  logic                         pkc_aes_side_final_key_i,
    input  logic    [AES_SIDE_TAG_W-1:0] pkc_aes_side_tag_i,
    output logic                         aes_pkc_side_valid_o,
    output block_t                       aes_pkc_side_data_o,
    output logic    [AES_SIDE_TAG_W-1:0] aes_pkc_side_tag_o,
    output key256_t                      aes_pkc_side_final_pair_o,

    // pipeline side lane, one more tag bit for the client
    output logic                       arb_aes_side_valid_o,
    output key256_t                    arb_aes_side_key_o,
    output block_t                     arb_aes_side_data_o,
    output logic                       arb_aes_side_final_key_o,
    output logic    [AES_SIDE_TAG_W:0] arb_aes_side_tag_o,
    input  logic                       aes_arb_side_valid_i,
    input  block_t                     aes_arb_side_data_i,
    input  logic    [AES_SIDE_TAG_W:0] aes_arb_side_tag_i,
    input  logic                       aes_arb_side_final_key_valid_i,
    input  key256_t                    aes_arb_side_final_key_i
);

  localparam logic CLIENT_TRACKER = 1'b0;
  localparam logic CLIENT_PKC = 1'b1;

  logic grant_running_q;
  logic pkc_grant;
  logic result_pkc;

  // grant nothing to the cache until the cycle after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_running_q <= 1'b0;
    end else begin
      grant_running_q <= 1'b1;
    end
  end

  assign aes_pkc_side_ready_o = grant_running_q && !trk_side_valid_i;
  assign pkc_grant = pkc_aes_side_valid_i && aes_pkc_side_ready_o;

  // issue mux, the tracker wins
  assign arb_aes_side_valid_o = trk_side_valid_i || pkc_grant;
  assign arb_aes_side_key_o = trk_side_valid_i ? trk_side_key_i : pkc_aes_side_key_i;
  assign arb_aes_side_data_o = trk_side_valid_i ? trk_side_data_i : pkc_aes_side_data_i;
  assign arb_aes_side_final_key_o = !trk_side_valid_i && pkc_aes_side_final_key_i;
  assign arb_aes_side_tag_o = trk_side_valid_i ? {CLIENT_TRACKER, trk_side_tag_i}
                                               : {CLIENT_PKC, pkc_aes_side_tag_i};

  // route results by the client bit
  assign result_pkc = aes_arb_side_tag_i[AES_SIDE_TAG_W] == CLIENT_PKC;

  assign side_trk_valid_o = aes_arb_side_valid_i && !result_pkc;
  assign side_trk_data_o = aes_arb_side_data_i;
  assign side_trk_tag_o = aes_arb_side_tag_i[AES_SIDE_TAG_W-1:0];

  assign aes_pkc_side_valid_o = aes_arb_side_valid_i && result_pkc;
  assign aes_pkc_side_data_o = aes_arb_side_data_i;
  assign aes_pkc_side_tag_o = aes_arb_side_tag_i[AES_SIDE_TAG_W-1:0];
  assign aes_pkc_side_final_pair_o = aes_arb_side_final_key_i;

endmodule
