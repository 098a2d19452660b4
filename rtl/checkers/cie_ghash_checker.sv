// GHASH unit checker

module cie_ghash_checker
  import cie_pkg::*;
(
    input logic          clk_i,
    input logic          rst_ni,
    input logic          trk_ghash_valid_i,
    input ghash_req_t    trk_ghash_req_i,
    input logic          side_ghash_valid_i,
    input logic          ghash_side_ready_o,
    input ghash_req_t    side_ghash_req_i,
    input logic          ghash_client_valid_o,
    input ghash_result_t ghash_client_result_o
);

  // Simulation starts flops at random values and an asynchronous reset held from
  // time zero takes effect only at the first edge, so reset checks start one edge in.
  bit reset_held_q = 1'b0;

  always @(posedge clk_i) begin
    reset_held_q <= !rst_ni;
  end

  logic side_grant;
  logic issue_valid;
  logic [GHASH_TAG_W-1:0] issue_tag;

  assign side_grant  = side_ghash_valid_i && ghash_side_ready_o;
  assign issue_valid = trk_ghash_valid_i || side_grant;
  assign issue_tag   = trk_ghash_valid_i ? trk_ghash_req_i.tag : side_ghash_req_i.tag;

  // Sample the reset as data to check the outputs during reset. The checker
  // has no flops, so the mixed use of rst_ni is waived here.
  /* verilator lint_off SYNCASYNCNET */
  assert property (@(posedge clk_i) !rst_ni && reset_held_q |-> !ghash_client_valid_o
      && !ghash_side_ready_o)
  else $error("result valid or side ready in reset");
  /* verilator lint_on SYNCASYNCNET */

  // check the grant rule
  assert property (@(posedge clk_i) disable iff (!rst_ni) trk_ghash_valid_i |-> !ghash_side_ready_o)
  else $error("side port ready while the data port is valid");

  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) && !trk_ghash_valid_i |-> ghash_side_ready_o)
  else $error("side port refused in an idle cycle");

  // check side requests are held until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      side_ghash_valid_i && !ghash_side_ready_o |=> side_ghash_valid_i
      && $stable(
      side_ghash_req_i
  ))
  else $error("side request dropped or changed while waiting");

  // check requests carry no X
  assert property (@(posedge clk_i) disable iff (!rst_ni) trk_ghash_valid_i |-> !$isunknown(
      trk_ghash_req_i
  ))
  else $error("X on a data port request");

  assert property (@(posedge clk_i) disable iff (!rst_ni) side_ghash_valid_i |-> !$isunknown(
      side_ghash_req_i
  ))
  else $error("X on a side port request");

  // check latency, tag and port of every result
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_valid |-> ##GHASH_LATENCY ghash_client_valid_o
      && ghash_client_result_o.tag == $past(
      issue_tag, GHASH_LATENCY
  ) && ghash_client_result_o.side == $past(
      !trk_ghash_valid_i, GHASH_LATENCY
  ))
  else $error("result missing, late or with a wrong tag or port");

  assert property (@(posedge clk_i) disable iff (!rst_ni) ghash_client_valid_o |-> $past(
      issue_valid, GHASH_LATENCY
  ))
  else $error("result without a request");

  assert property (@(posedge clk_i) disable iff (!rst_ni) ghash_client_valid_o |-> !$isunknown(
      ghash_client_result_o
  ))
  else $error("X on a valid result");

endmodule

bind cie_ghash cie_ghash_checker u_ghash_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .trk_ghash_valid_i(trk_ghash_valid_i),
    .trk_ghash_req_i(trk_ghash_req_i),
    .side_ghash_valid_i(side_ghash_valid_i),
    .ghash_side_ready_o(ghash_side_ready_o),
    .side_ghash_req_i(side_ghash_req_i),
    .ghash_client_valid_o(ghash_client_valid_o),
    .ghash_client_result_o(ghash_client_result_o)
);
