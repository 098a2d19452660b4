// AES pipeline checker

module cie_aes_checker
  import cie_aes_pkg::*;
#(
    parameter int unsigned TAG_W = 8,
    parameter int unsigned SIDE_TAG_W = 8,
    parameter int unsigned POST_LEAD = 1
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  trk_aes_valid_i,
    input logic [     TAG_W-1:0] trk_aes_tag_i,
    input logic                  aes_trk_post_valid_o,
    input logic [     TAG_W-1:0] aes_trk_post_tag_o,
    input logic                  aes_trk_valid_o,
    input logic [     TAG_W-1:0] aes_trk_tag_o,
    input logic                  trk_aes_side_valid_i,
    input logic                  trk_aes_side_final_key_i,
    input logic [SIDE_TAG_W-1:0] trk_aes_side_tag_i,
    input logic                  aes_trk_side_valid_o,
    input logic [SIDE_TAG_W-1:0] aes_trk_side_tag_o,
    input logic                  aes_trk_side_final_key_valid_o
);

  // Simulation starts flops at random values and an asynchronous reset held from
  // time zero takes effect only at the first edge, so reset checks start one edge in.
  bit reset_held_q = 1'b0;

  always @(posedge clk_i) begin
    reset_held_q <= !rst_ni;
  end

  localparam int unsigned POST_DELAY = AES_LATENCY - 1 - POST_LEAD;

  // Sample the reset as data to check the outputs during reset. The checker
  // has no flops, so the mixed use of rst_ni is waived here.
  /* verilator lint_off SYNCASYNCNET */
  assert property (@(posedge clk_i) !rst_ni && reset_held_q |-> !aes_trk_valid_o && !aes_trk_post_valid_o)
  else $error("data lane valid high in reset");

  assert property (@(posedge clk_i) !rst_ni && reset_held_q |-> !aes_trk_side_valid_o
      && !aes_trk_side_final_key_valid_o)
  else $error("side lane valid high in reset");
  /* verilator lint_on SYNCASYNCNET */

  // check data lane latency and tag
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      trk_aes_valid_i |-> ##AES_LATENCY aes_trk_valid_o
      && aes_trk_tag_o == $past(
      trk_aes_tag_i, AES_LATENCY
  ))
  else $error("data lane result missing, late or with a wrong tag");

  assert property (@(posedge clk_i) disable iff (!rst_ni) aes_trk_valid_o |-> $past(
      trk_aes_valid_i, AES_LATENCY
  ))
  else $error("data lane result without an issue");

  // check the post-whitening read
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      trk_aes_valid_i |-> ##POST_DELAY aes_trk_post_valid_o
      && aes_trk_post_tag_o == $past(
      trk_aes_tag_i, POST_DELAY
  ))
  else $error("post-whitening read missing or with a wrong tag");

  assert property (@(posedge clk_i) disable iff (!rst_ni) aes_trk_post_valid_o |-> $past(
      trk_aes_valid_i, POST_DELAY
  ))
  else $error("post-whitening read without an issue");

  // check side lane latency, tag and flag
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      trk_aes_side_valid_i |-> ##AES_LATENCY aes_trk_side_valid_o
      && aes_trk_side_tag_o == $past(
      trk_aes_side_tag_i, AES_LATENCY
  ) && aes_trk_side_final_key_valid_o == $past(
      trk_aes_side_final_key_i, AES_LATENCY
  ))
  else $error("side lane result missing, late or with a wrong tag");

  assert property (@(posedge clk_i) disable iff (!rst_ni) aes_trk_side_valid_o |-> $past(
      trk_aes_side_valid_i, AES_LATENCY
  ))
  else $error("side lane result without an issue");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aes_trk_side_final_key_valid_o |-> aes_trk_side_valid_o)
  else $error("final key without a side lane result");

endmodule

bind cie_aes_pipeline cie_aes_checker #(
    .TAG_W(TAG_W),
    .SIDE_TAG_W(SIDE_TAG_W),
    .POST_LEAD(POST_LEAD)
) u_aes_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .trk_aes_valid_i(trk_aes_valid_i),
    .trk_aes_tag_i(trk_aes_tag_i),
    .aes_trk_post_valid_o(aes_trk_post_valid_o),
    .aes_trk_post_tag_o(aes_trk_post_tag_o),
    .aes_trk_valid_o(aes_trk_valid_o),
    .aes_trk_tag_o(aes_trk_tag_o),
    .trk_aes_side_valid_i(trk_aes_side_valid_i),
    .trk_aes_side_final_key_i(trk_aes_side_final_key_i),
    .trk_aes_side_tag_i(trk_aes_side_tag_i),
    .aes_trk_side_valid_o(aes_trk_side_valid_o),
    .aes_trk_side_tag_o(aes_trk_side_tag_o),
    .aes_trk_side_final_key_valid_o(aes_trk_side_final_key_valid_o)
);
