// AES side lane arbiter checker

// verilator lint_off SYNCASYNCNET
// The checker samples the reset synchronously to disable its properties.

module cie_aes_side_arb_checker
  import cie_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    trk_side_valid_i,
    input logic                    side_trk_valid_o,
    input logic                    pkc_aes_side_valid_i,
    input logic                    aes_pkc_side_ready_o,
    input logic                    pkc_aes_side_final_key_i,
    input logic                    aes_pkc_side_valid_o,
    input logic                    aes_arb_side_final_key_valid_i,
    input logic                    arb_aes_side_valid_o,
    input logic                    arb_aes_side_final_key_o,
    input logic [AES_SIDE_TAG_W:0] arb_aes_side_tag_o
);

  localparam int unsigned LATENCY = cie_aes_pkg::AES_LATENCY;

  // Simulation starts flops at random values and an asynchronous reset held from
  // time zero takes effect only at the first edge, so reset checks start one edge in.
  bit reset_held_q = 1'b0;

  logic pkc_grant;
  logic [LATENCY-1:0] trk_issue_q;
  logic [LATENCY-1:0] pkc_issue_q;
  logic [LATENCY-1:0] pkc_final_q;

  always @(posedge clk_i) begin
    reset_held_q <= !rst_ni;
  end

  assign pkc_grant = pkc_aes_side_valid_i && aes_pkc_side_ready_o;

  // client of each op in the pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trk_issue_q <= '0;
      pkc_issue_q <= '0;
      pkc_final_q <= '0;
    end else begin
      trk_issue_q <= {trk_issue_q[LATENCY-2:0], trk_side_valid_i};
      pkc_issue_q <= {pkc_issue_q[LATENCY-2:0], pkc_grant};
      pkc_final_q <= {pkc_final_q[LATENCY-2:0], pkc_grant && pkc_aes_side_final_key_i};
    end
  end

  // quiet in reset
  assert property (@(posedge clk_i) reset_held_q && !rst_ni |-> !aes_pkc_side_ready_o)
  else $error("cache granted the side lane in reset");

  // the tracker is never refused and always wins
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      trk_side_valid_i |-> arb_aes_side_valid_o && !arb_aes_side_tag_o[AES_SIDE_TAG_W]
      && !arb_aes_side_final_key_o && !aes_pkc_side_ready_o)
  else $error("tracker side op not issued as its own");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pkc_grant |-> arb_aes_side_valid_o && arb_aes_side_tag_o[AES_SIDE_TAG_W]
      && arb_aes_side_final_key_o == pkc_aes_side_final_key_i)
  else $error("cache side op not issued with its client bit and final-key flag");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      arb_aes_side_valid_o |-> trk_side_valid_i || pkc_grant)
  else $error("side op issued without a client");

  // results go back to the client that issued them
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      side_trk_valid_o == trk_issue_q[LATENCY-1])
  else $error("tracker side result not matching its issue");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aes_pkc_side_valid_o == pkc_issue_q[LATENCY-1])
  else $error("cache side result not matching its issue");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aes_arb_side_final_key_valid_i == pkc_final_q[LATENCY-1])
  else $error("final round key pair not matching a cache key expansion");

endmodule

bind cie_aes_side_arb cie_aes_side_arb_checker u_aes_side_arb_checker (
    .clk_i                         (clk_i),
    .rst_ni                        (rst_ni),
    .trk_side_valid_i              (trk_side_valid_i),
    .side_trk_valid_o              (side_trk_valid_o),
    .pkc_aes_side_valid_i          (pkc_aes_side_valid_i),
    .aes_pkc_side_ready_o          (aes_pkc_side_ready_o),
    .pkc_aes_side_final_key_i      (pkc_aes_side_final_key_i),
    .aes_pkc_side_valid_o          (aes_pkc_side_valid_o),
    .aes_arb_side_final_key_valid_i(aes_arb_side_final_key_valid_i),
    .arb_aes_side_valid_o          (arb_aes_side_valid_o),
    .arb_aes_side_final_key_o      (arb_aes_side_final_key_o),
    .arb_aes_side_tag_o            (arb_aes_side_tag_o)
);
